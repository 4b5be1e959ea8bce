/* Linyi-NoC register map as seen from APB (byte offsets) */

#ifndef LNY_REGS_H
#define LNY_REGS_H

#include <stdint.h>

/* A word address w sits at APB byte offset 4 * w. */
#define LNY_REG(word) ((uint32_t)(word) * 4u)

/* Mesh ports */
#define LNY_PORT_N 0u
#define LNY_PORT_E 1u
#define LNY_PORT_S 2u
#define LNY_PORT_W 3u
#define LNY_PORT_L 4u

/* Global block */
#define LNY_IDCODE         LNY_REG(0x0000)
#define LNY_TILE_XY        LNY_REG(0x0001)
#define LNY_MESH_MAX       LNY_REG(0x0002)
#define LNY_SCRATCH        LNY_REG(0x0003)
#define LNY_IRQ_STATUS     LNY_REG(0x0004)
#define LNY_IRQ_ENABLE     LNY_REG(0x0005)
#define LNY_BUS_TIMEOUTS   LNY_REG(0x0006)
#define LNY_LOG_STATUS     LNY_REG(0x0008)
#define LNY_LOG_CLEAR      LNY_REG(0x0009)
#define LNY_TAP_STATUS     LNY_REG(0x000A)
#define LNY_TAP_STATUS_FAULT 0x1u
#define LNY_LOG_STAMP(s)     LNY_REG(0x0040 + 4u * (s))
#define LNY_LOG_INFO(s)      LNY_REG(0x0041 + 4u * (s))
#define LNY_LOG_HEAD_LOW(s)  LNY_REG(0x0042 + 4u * (s))
#define LNY_LOG_HEAD_HIGH(s) LNY_REG(0x0043 + 4u * (s))
#define LNY_LOG_ENTRIES    16u
/* LOG_INFO fields. The stamp is the low 32 bits of the time base at the
 * entry's first event, and repeats of its reason and port add to REPEATS. */
#define LNY_LOG_INFO_REASON(info)   ((info) & 0xFu)
#define LNY_LOG_INFO_PORT(info)     (((info) >> 4) & 0x7u)
#define LNY_LOG_INFO_VC(info)       (((info) >> 8) & 0x7u)
#define LNY_LOG_INFO_SEQUENCE(info) (((info) >> 16) & 0xFFu)
#define LNY_LOG_INFO_REPEATS(info)  (((info) >> 24) & 0x7Fu)
#define LNY_LOG_INFO_VALID          (1u << 31)
/* LOG_INFO reason codes */
#define LNY_LOG_REASON_LINK_DOWN      1u
#define LNY_LOG_REASON_RETRAIN        2u
#define LNY_LOG_REASON_CRC_ERROR      3u
#define LNY_LOG_REASON_REWIND         4u
#define LNY_LOG_REASON_TURN_DENIED    5u
#define LNY_LOG_REASON_DEAD_OUTPUT    6u
#define LNY_LOG_REASON_EMPTY_SET      7u
#define LNY_LOG_REASON_RELEASED_BANK  8u
#define LNY_LOG_REASON_POISONED_REQ   9u
#define LNY_LOG_REASON_TIMEOUT        10u
#define LNY_LOG_REASON_DEMOTION       11u
#define LNY_LOG_REASON_TRAIN_FAIL     12u
#define LNY_LOG_REASON_STALE_REQUEST  13u
#define LNY_LOG_REASON_STALE_RESPONSE 14u

/* Link block, 64 words per mesh port */
#define LNY_LINK(port, word) LNY_REG(0x0100 + 64u * (port) + (word))
#define LNY_LINK_CONTROL(p)      LNY_LINK(p, 0x00)
#define LNY_LINK_LATENCY(p)      LNY_LINK(p, 0x01)
#define LNY_LINK_RETRY_LIMIT(p)  LNY_LINK(p, 0x02)
#define LNY_LINK_STATUS(p)       LNY_LINK(p, 0x03)
#define LNY_LINK_ROUND_TRIP(p)   LNY_LINK(p, 0x04)
#define LNY_LINK_PHASE(p)        LNY_LINK(p, 0x05)
#define LNY_LINK_CLOCK_OFFSET(p) LNY_LINK(p, 0x06)
#define LNY_LINK_REMAP(p, group) LNY_LINK(p, 0x07 + (group))
#define LNY_LINK_CRC_ERRORS(p)   LNY_LINK(p, 0x10)
#define LNY_LINK_REWINDS(p)      LNY_LINK(p, 0x11)
#define LNY_LINK_RETRAINS(p)     LNY_LINK(p, 0x12)

/* Switch block */
/* Flits reserved per VC, at least 1 except on the scheduled VC */
#define LNY_RESERVE(vc)       LNY_REG(0x0200 + (vc))
/* Turn masks of table bank 0 or 1; a live bank refuses writes */
#define LNY_TURN_MASK_REQ(bank) LNY_REG((bank) ? 0x020Eu : 0x0208u)
#define LNY_TURN_MASK_RSP(bank) LNY_REG((bank) ? 0x020Fu : 0x0209u)
#define LNY_DEAD_MASK         LNY_REG(0x020A)
#define LNY_AGE_LIMIT         LNY_REG(0x020B)
#define LNY_PORT_STATUS       LNY_REG(0x020C)
#define LNY_SHARED_SIZE       LNY_REG(0x020D)
/* Cycles an adaptive head waits for an adaptive VC before the escape VC */
#define LNY_ESCAPE_WAIT       LNY_REG(0x0210)

/* Routing tables: table 0 to 3 hold the neighbour's on side N, E, S, W,
 * table 4 the router's own. rect_count is 32 (large) or 8 (small). */
#define LNY_TABLE_WORD(rect_count, bank, table, entry, word) \
  LNY_REG(0x1000 + (((bank) * 5u + (table)) * (rect_count) + (entry)) * 2u + (word))
#define LNY_RECT_WORD0(x_lo, x_hi, y_lo, y_hi) \
  ((uint32_t)(x_lo) | ((uint32_t)(x_hi) << 8) | ((uint32_t)(y_lo) << 16) | ((uint32_t)(y_hi) << 24))
#define LNY_RECT_WORD1(port_set, primary) \
  ((uint32_t)(port_set) | ((uint32_t)(primary) << 8) | (1u << 31))

/* Network interface block */
#define LNY_NI_TIMEOUT        LNY_REG(0x0300)
#define LNY_NI_SETTLE         LNY_REG(0x0301)
#define LNY_NI_INJECT_SHARED  LNY_REG(0x0302)
#define LNY_NI_TAGS           LNY_REG(0x0303)
#define LNY_NI_HOLD           LNY_REG(0x0304)
#define LNY_NI_TIMEOUTS       LNY_REG(0x0305)
#define LNY_NI_ERRORS_IN      LNY_REG(0x0306)
#define LNY_NI_ERRORS_OUT     LNY_REG(0x0307)
#define LNY_NI_CONTROL        LNY_REG(0x0308)
#define LNY_NI_STALE_REQUESTS LNY_REG(0x0309)
#define LNY_NI_STALE_RESPONSES LNY_REG(0x030A)
#define LNY_NI_CONTROL_QUIET  (1u << 0)
#define LNY_NI_HOLD_QUIET     (1u << 4)
#define LNY_NI_HOLD_START     (1u << 5)
#define LNY_NI_HOLD_PARKED    (1u << 6)

/* Time base block */
#define LNY_TIME_ROOT        LNY_REG(0x0400)
#define LNY_TIME_CUT         LNY_REG(0x0401)
#define LNY_TIME_LO          LNY_REG(0x0402)
#define LNY_TIME_HI          LNY_REG(0x0403)
#define LNY_TIME_LOAD_LO     LNY_REG(0x0404)
#define LNY_TIME_LOAD_HI     LNY_REG(0x0405)
#define LNY_TIME_COMMAND     LNY_REG(0x0406)
#define LNY_TIME_STATUS      LNY_REG(0x0407)
#define LNY_TIME_PHASE       LNY_REG(0x0408)
#define LNY_TIME_EPOCH       LNY_REG(0x0409)
#define LNY_COMMIT_LO        LNY_REG(0x040A)
#define LNY_COMMIT_HI        LNY_REG(0x040B)
#define LNY_COMMIT_ARM       LNY_REG(0x040C)
#define LNY_COMMIT_DRAIN     LNY_REG(0x040D)
#define LNY_TIME_HEADS       LNY_REG(0x040E)
#define LNY_TIME_SYNCS       LNY_REG(0x040F)
#define LNY_TIME_COMMAND_FLOOD  0x1u
#define LNY_TIME_COMMAND_LOAD   0x2u
#define LNY_TIME_COMMAND_DISARM 0x4u
#define LNY_TIME_STATUS_VALID   0x1u
#define LNY_COMMIT_LEAD         64u

/* Counter block. Flit counters wrap, event counters saturate. Mesh flits
 * are counted when the link sends them for the first time. */
#define LNY_CLASS_REQ   0u
#define LNY_CLASS_RSP   1u
#define LNY_CLASS_SCHED 2u
#define LNY_COUNT_FLITS(port, cls)  LNY_REG(0x0800 + 4u * (port) + (cls))
#define LNY_COUNT_CRC_ERRORS(p)     LNY_REG(0x0820 + (p))
#define LNY_COUNT_REWINDS(p)        LNY_REG(0x0824 + (p))
#define LNY_COUNT_RETRAINS(p)       LNY_REG(0x0828 + (p))
#define LNY_COUNT_DROPS             LNY_REG(0x082C)
#define LNY_COUNT_TIMEOUTS          LNY_REG(0x082D)
#define LNY_COUNT_DEMOTIONS         LNY_REG(0x082E)
#define LNY_COUNT_CLEAR             LNY_REG(0x0830)

/* TAP instructions and the CFGACC register, for JTAG bring-up software.
 * The 48 shifted bits carry odd parity. */
#define LNY_IR_BITS        5u
#define LNY_IR_IDCODE      0x01u
#define LNY_IR_CFGACC      0x08u
#define LNY_IR_BYPASS      0x1Fu
#define LNY_CFGACC_BITS    48u
#define LNY_CFGACC_WORD(read, word, data) \
  ((uint64_t)(uint32_t)(data) | ((uint64_t)((word) & 0x3FFFu) << 32) | ((uint64_t)((read) & 1u) << 46))
#define LNY_CFGACC_PARITY_BIT 47u
#define LNY_CFGACC_ACK(captured)  ((uint32_t)((captured) & 0x7u))
#define LNY_CFGACC_DATA(captured) ((uint32_t)((captured) >> 3))
#define LNY_CFGACC_ACK_OK    0x1u
#define LNY_CFGACC_ACK_WAIT  0x2u
#define LNY_CFGACC_ACK_FAULT 0x4u

#endif
