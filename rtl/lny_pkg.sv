// Linyi-NoC shared configuration, flit, header, sideband and bus types

package lny_pkg;

  // Build configuration
  typedef struct packed {
    int coord_bits;
    int data_bits;
    int sideband_bits;
    int wire_count;
    int adaptive_vcs;
    int vc_count;
    int buffer_flits;
    int reserved_flits;
    int rect_count;
    int slot_entries;
    int replay_flits;
    int pad_max;
    int axi_id_bits;
    int axi_addr_bits;
    int tile_offset_bits;
    int read_tags;
    int write_tags;
    int rob_beats;
    int max_burst;
  } lny_cfg_t;

  localparam lny_cfg_t LNY_LARGE = '{
      coord_bits: 7,
      data_bits: 256,
      sideband_bits: 32,
      wire_count: 298,
      adaptive_vcs: 2,
      vc_count: 7,
      buffer_flits: 64,
      reserved_flits: 2,
      rect_count: 32,
      slot_entries: 128,
      replay_flits: 32,
      pad_max: 14,
      axi_id_bits: 8,
      axi_addr_bits: 40,
      tile_offset_bits: 24,
      read_tags: 64,
      write_tags: 64,
      rob_beats: 1024,
      max_burst: 16
  };

  localparam lny_cfg_t LNY_SMALL = '{
      coord_bits: 5,
      data_bits: 128,
      sideband_bits: 32,
      wire_count: 166,
      adaptive_vcs: 1,
      vc_count: 5,
      buffer_flits: 32,
      reserved_flits: 2,
      rect_count: 8,
      slot_entries: 32,
      replay_flits: 32,
      pad_max: 14,
      axi_id_bits: 8,
      axi_addr_bits: 40,
      tile_offset_bits: 24,
      read_tags: 64,
      write_tags: 64,
      rob_beats: 1024,
      max_burst: 16
  };

`ifdef LNY_BUILD_SMALL
  localparam lny_cfg_t CFG = LNY_SMALL;
`else
  localparam lny_cfg_t CFG = LNY_LARGE;
`endif

  // Derived widths
  localparam int CoordBits = CFG.coord_bits;
  localparam int DataBits = CFG.data_bits;
  localparam int StrbBits = DataBits / 8;
  localparam int SidebandBits = CFG.sideband_bits;
  localparam int WordBits = DataBits + SidebandBits;
  localparam int WireCount = CFG.wire_count;
  localparam int SpareGroup = 64;
  localparam int SparesPerGrp = 2;
  localparam int WireGroups = DataBits / SpareGroup + 1;
  localparam int VcCount = CFG.vc_count;
  localparam int VcBits = 3;
  localparam int AdaptiveVcs = CFG.adaptive_vcs;
  localparam int BufferFlits = CFG.buffer_flits;
  localparam int BufferBits = $clog2(CFG.buffer_flits);
  localparam int OccBits = $clog2(CFG.buffer_flits + 1);
  localparam int RectCount = CFG.rect_count;
  localparam int RectBits = $clog2(CFG.rect_count);
  localparam int SlotEntries = CFG.slot_entries;
  localparam int SlotBits = $clog2(CFG.slot_entries);
  localparam int ReplayFlits = CFG.replay_flits;
  localparam int SeqBits = 6;
  localparam int PadMax = CFG.pad_max;
  localparam int LatencyMin = 4;
  localparam int LatencyMax = 16;
  localparam int PhaseBits = 6;
  localparam int IdBits = CFG.axi_id_bits;
  localparam int AddrBits = CFG.axi_addr_bits;
  localparam int OffsetBits = CFG.tile_offset_bits;
  localparam int ReadTags = CFG.read_tags;
  localparam int WriteTags = CFG.write_tags;
  localparam int TagBits = 6;
  localparam int GenBits = 8;
  localparam int LenBits = 4;
  localparam int RobBeats = CFG.rob_beats;
  localparam int MaxBurst = CFG.max_burst;
  localparam int BeatsPerStrbFlit = DataBits / StrbBits;
  localparam int TimeBits = 64;
  localparam int IssueBits = 32;
  localparam int RegAddrBits = 14;
  localparam int RegDataBits = 32;
  localparam int ApbAddrBits = RegAddrBits + 2;

  // Ports
  localparam int PortCount = 5;
  localparam int MeshPorts = 4;
  typedef enum logic [2:0] {
    PORT_N = 3'd0,
    PORT_E = 3'd1,
    PORT_S = 3'd2,
    PORT_W = 3'd3,
    PORT_L = 3'd4
  } port_e;
  typedef logic [PortCount-1:0] port_set_t;

  // Coordinates: x grows to the east, y grows to the south
  typedef logic [CoordBits-1:0] coord_t;
  typedef struct packed {
    coord_t y;
    coord_t x;
  } tile_xy_t;

  // Virtual channels. Large: 0 req A0, 1 req A1, 2 req escape,
  // 3 rsp A0, 4 rsp A1, 5 rsp escape, 6 scheduled. Small drops the A1s.
  typedef logic [VcBits-1:0] vc_t;
  localparam vc_t VcNone = 3'd7;
  localparam int VcsPerClass = AdaptiveVcs + 1;
  localparam vc_t VcReqEscape = vc_t'(AdaptiveVcs);
  localparam vc_t VcRspBase = vc_t'(VcsPerClass);
  localparam vc_t VcRspEscape = vc_t'(VcsPerClass + AdaptiveVcs);
  localparam vc_t VcSched = vc_t'(2 * VcsPerClass);

  typedef enum logic {
    CLASS_REQ = 1'b0,
    CLASS_RSP = 1'b1
  } msg_class_e;

  function automatic vc_t vc_adaptive(msg_class_e cls, int index);
    return vc_t'((cls == CLASS_RSP ? VcsPerClass : 0) + index);
  endfunction

  function automatic vc_t vc_escape(msg_class_e cls);
    return cls == CLASS_RSP ? VcRspEscape : VcReqEscape;
  endfunction

  function automatic msg_class_e vc_class(vc_t vc);
    return (vc >= VcRspBase && vc != VcSched) ? CLASS_RSP : CLASS_REQ;
  endfunction

  function automatic logic vc_is_escape(vc_t vc);
    return vc == VcReqEscape || vc == VcRspEscape;
  endfunction

  function automatic logic vc_is_sched(vc_t vc);
    return vc == VcSched;
  endfunction

  // Packet kinds
  typedef enum logic [3:0] {
    KIND_READ_REQ   = 4'd0,
    KIND_WRITE_REQ  = 4'd1,
    KIND_ATOMIC_REQ = 4'd2,
    KIND_READ_RSP   = 4'd8,
    KIND_WRITE_RSP  = 4'd9,
    KIND_ERROR_RSP  = 4'd10,
    KIND_SCHED      = 4'd15
  } kind_e;

  function automatic msg_class_e kind_class(kind_e kind);
    return kind[3] ? CLASS_RSP : CLASS_REQ;
  endfunction

  // Atomic opcodes, carried on AWUSER
  typedef enum logic [1:0] {
    ATOMIC_NONE      = 2'd0,
    ATOMIC_FETCH_ADD = 2'd1,
    ATOMIC_CAS       = 2'd2
  } atomic_e;

  // AXI response codes
  typedef enum logic [1:0] {
    RESP_OKAY   = 2'd0,
    RESP_EXOKAY = 2'd1,
    RESP_SLVERR = 2'd2,
    RESP_DECERR = 2'd3
  } axi_resp_e;

  // Lookahead route for the next router
  typedef struct packed {
    port_set_t port_set;
    port_e     primary;
  } route_t;

  // Header fields shared by every head flit, placed in the low bits
  typedef struct packed {
    logic     epoch;
    kind_e    kind;
    tile_xy_t src;
    tile_xy_t dst;
    route_t   route;
  } head_base_t;

  // Requests carry the byte offset only, since the destination is in the
  // base fields, and that leaves room for the issue time in a 128-bit head
  typedef logic [IssueBits-1:0] issue_t;

  typedef struct packed {
    issue_t                stamp;
    logic [OffsetBits-1:0] addr;
    axi_resp_e             resp;
    atomic_e             atomic_op;
    logic                  strobed;
    logic [LenBits-1:0]    len;
    logic [GenBits-1:0]    gen;
    logic [TagBits-1:0]    tag;
    logic [IdBits-1:0]     id;
    logic                  poison;
    logic                  ordered;
    head_base_t            base;
  } head_t;

  // Issue time a is before issue time b. Stamps wrap, so the difference is
  // taken as signed, and the sign comes from a compare in groups of eight
  // instead of a subtract.
  function automatic logic issued_before(issue_t a, issue_t b);
    localparam int Group = 8;
    localparam int Groups = (IssueBits - 1 + Group - 1) / Group;
    logic [Groups*Group-1:0] low_a;
    logic [Groups*Group-1:0] low_b;
    logic below;
    low_a = (Groups * Group)'(a[IssueBits-2:0]);
    low_b = (Groups * Group)'(b[IssueBits-2:0]);
    below = 1'b0;
    for (int group = 0; group < Groups; group++) begin
      below = (low_a[group*Group+:Group] < low_b[group*Group+:Group]) ||
          ((low_a[group*Group+:Group] == low_b[group*Group+:Group]) && below);
    end
    return a[IssueBits-1] ^ b[IssueBits-1] ^ below;
  endfunction

  localparam int HeadBits = $bits(head_t);
  localparam int HeadBaseBits = $bits(head_base_t);
  localparam int SchedPayloadBits = DataBits - HeadBaseBits;

  typedef struct packed {
    logic [SchedPayloadBits-1:0] payload;
    head_base_t                  base;
  } sched_head_t;

  // Scheduled stream ports of the tile core
  typedef struct packed {
    logic [TimeBits-1:0]         launch_time;
    tile_xy_t                    dst;
    logic [SchedPayloadBits-1:0] payload;
  } sched_tx_t;

  typedef struct packed {
    logic                        late;
    logic                        epoch;
    tile_xy_t                    src;
    logic [SchedPayloadBits-1:0] payload;
  } sched_rx_t;

  typedef logic [DataBits-1:0] data_t;
  typedef logic [StrbBits-1:0] strb_t;

  function automatic data_t pack_head(head_t head);
    return data_t'(head);
  endfunction

  function automatic head_t unpack_head(data_t data);
    return head_t'(data[HeadBits-1:0]);
  endfunction

  // Router flit. A poisoned tail is head and tail set inside an open
  // packet on a best-effort VC.
  typedef struct packed {
    vc_t   vc;
    logic  head;
    logic  tail;
    data_t data;
  } flit_t;

  typedef struct packed {
    logic valid;
    vc_t  vc;
  } credit_t;

  typedef logic [OccBits-1:0] occupancy_t;
  typedef occupancy_t [VcCount-1:0] vc_occupancy_t;

  // Link sideband, 32 bits, covered by the CRC with the data
  typedef struct packed {
    logic [15:0]        crc;
    logic [SeqBits-1:0] seq;
    vc_t                vc;
    logic               head;
    logic               tail;
    vc_t                credit;
    logic               ack;
    logic               ctrl;
  } sideband_t;

  typedef struct packed {
    sideband_t sideband;
    data_t     data;
  } link_word_t;

  typedef logic [WireCount-1:0] link_wires_t;

  // CRC-16/CCITT: polynomial 0x1021, initial value 0xFFFF
  localparam logic [15:0] CrcPoly = 16'h1021;
  localparam logic [15:0] CrcInit = 16'hFFFF;

  // Link control messages, carried in the data field with ctrl set
  typedef enum logic [3:0] {
    CTRL_IDLE          = 4'd0,
    CTRL_TRAIN_PATTERN = 4'd1,
    CTRL_TRAIN_MAP     = 4'd2,
    CTRL_TRAIN_RTT     = 4'd3,
    CTRL_TRAIN_PHASE   = 4'd4,
    CTRL_TRAIN_DONE    = 4'd5,
    CTRL_RELOAD        = 4'd6,
    CTRL_SYNC          = 4'd7
  } ctrl_kind_e;

  // Training message: one 32-bit copy, replicated across the data wires
  typedef struct packed {
    logic [PhaseBits-1:0] phase;
    logic [7:0]           value;
    logic [13:0]          check;
    ctrl_kind_e           kind;
  } train_msg_t;

  // Sync word. Phase and cut are in 1/256 cycle.
  localparam int PhaseFineBits = 16;
  localparam int GenerationBits = 8;
  localparam int HopBits = 8;
  localparam int QueryBits = 4;

  typedef struct packed {
    logic [TimeBits-1:0]             time_value;
    logic signed [PhaseFineBits-1:0] phase;
    logic [PhaseFineBits-1:0]        cut;
    logic [GenerationBits-1:0]       generation;
    logic [HopBits-1:0]              hops;
    logic [QueryBits-1:0]            query;
    logic [QueryBits-1:0]            echo;
    logic                            echo_valid;
    logic [2:0]                      reserved;
    ctrl_kind_e                      kind;
  } sync_msg_t;

  // Time base
  localparam int CommitLead = 64;
  localparam int PadStepBits = $clog2(CFG.pad_max + 1) + 1;
  typedef logic signed [15:0] clock_offset_t;
  typedef logic signed [PadStepBits-1:0] pad_step_t;
  localparam int HeadCountBits = 10;

  typedef struct packed {
    vc_occupancy_t occupancy;
    ctrl_kind_e    kind;
  } reload_msg_t;

  // Register bus: valid and fields held until ready, which is a pulse
  typedef logic [RegAddrBits-1:0] reg_addr_t;
  typedef logic [RegDataBits-1:0] reg_data_t;

  typedef struct packed {
    logic      valid;
    logic      write;
    reg_addr_t addr;
    reg_data_t wdata;
  } reg_req_t;

  typedef struct packed {
    logic      ready;
    logic      error;
    reg_data_t rdata;
  } reg_rsp_t;

  // Error log and counter events
  typedef enum logic [3:0] {
    EVENT_NONE          = 4'd0,
    EVENT_LINK_DOWN     = 4'd1,
    EVENT_RETRAIN       = 4'd2,
    EVENT_CRC_ERROR     = 4'd3,
    EVENT_REWIND        = 4'd4,
    EVENT_TURN_DENIED   = 4'd5,
    EVENT_DEAD_OUTPUT   = 4'd6,
    EVENT_EMPTY_SET     = 4'd7,
    EVENT_RELEASED_BANK = 4'd8,
    EVENT_POISONED_REQ  = 4'd9,
    EVENT_TIMEOUT       = 4'd10,
    EVENT_DEMOTION      = 4'd11,
    EVENT_TRAIN_FAIL    = 4'd12,
    EVENT_STALE_REQUEST = 4'd13,
    EVENT_STALE_RESPONSE = 4'd14
  } event_reason_e;

  typedef struct packed {
    logic          valid;
    event_reason_e reason;
    port_e         port;
    vc_t           vc;
    head_base_t    head;
  } log_event_t;

  // Register blocks, word addresses
  localparam reg_addr_t RegGlobalBase = 14'h0000;
  localparam reg_addr_t RegLinkBase = 14'h0100;
  localparam reg_addr_t RegRouterBase = 14'h0200;
  localparam reg_addr_t RegNiBase = 14'h0300;
  localparam reg_addr_t RegTimeBase = 14'h0400;
  localparam reg_addr_t RegSlotCtrlBase = 14'h0600;
  localparam reg_addr_t RegCountBase = 14'h0800;
  localparam reg_addr_t RegTableBase = 14'h1000;
  localparam reg_addr_t RegSlotBase = 14'h2000;

  // Register-bus targets behind the configuration unit. Links take
  // RegLinkBase + 64 * port, the switch also takes the routing tables,
  // and the slot unit takes its control block and the slot tables.
  localparam int RegTargetSwitch = 4;
  localparam int RegTargetNi = 5;
  localparam int RegTargetTime = 6;
  localparam int RegTargetSlot = 7;
  localparam int RegTargets = 8;

  // NI ejection buffer, flits per VC, as seen by the local output credits
  localparam int NiEjectDepth = 4;

  // Extra slots of the NI's request escape VC, whose credits go back as the
  // flits arrive. An ordered stream to one tile has that VC alone, and its
  // credit loop is six cycles when a credit waits for the flit to leave.
  localparam int NiEscapeSpare = 2;

  // AXI4 channels
  typedef logic [IdBits-1:0] axi_id_t;
  typedef logic [AddrBits-1:0] axi_addr_t;

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    atomic_e    user;
  } axi_aw_t;

  typedef struct packed {
    data_t data;
    strb_t strb;
    logic  last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t   id;
    axi_resp_e resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    axi_addr_t  addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
  } axi_ar_t;

  typedef struct packed {
    axi_id_t   id;
    data_t     data;
    axi_resp_e resp;
    logic      last;
  } axi_r_t;

  typedef struct packed {
    axi_aw_t aw;
    logic    aw_valid;
    axi_w_t  w;
    logic    w_valid;
    logic    b_ready;
    axi_ar_t ar;
    logic    ar_valid;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] SizeFull = 3'($clog2(StrbBits));

  // APB4
  typedef struct packed {
    logic [ApbAddrBits-1:0] paddr;
    logic [2:0]             pprot;
    logic                   psel;
    logic                   penable;
    logic                   pwrite;
    reg_data_t              pwdata;
    logic [3:0]             pstrb;
  } apb_req_t;

  typedef struct packed {
    logic      pready;
    reg_data_t prdata;
    logic      pslverr;
  } apb_rsp_t;

  // Dimension-order routing: X first, then Y
  function automatic port_e xy_port(tile_xy_t here, tile_xy_t dst);
    if (dst.x > here.x) return PORT_E;
    if (dst.x < here.x) return PORT_W;
    if (dst.y > here.y) return PORT_S;
    if (dst.y < here.y) return PORT_N;
    return PORT_L;
  endfunction

  // Neighbour coordinates through a mesh port
  function automatic tile_xy_t neighbour_xy(tile_xy_t here, port_e port);
    tile_xy_t next;
    next = here;
    case (port)
      PORT_N:  next.y = here.y - 1'b1;
      PORT_E:  next.x = here.x + 1'b1;
      PORT_S:  next.y = here.y + 1'b1;
      PORT_W:  next.x = here.x - 1'b1;
      default: next = here;
    endcase
    return next;
  endfunction

  function automatic port_e opposite_port(port_e port);
    case (port)
      PORT_N:  return PORT_S;
      PORT_E:  return PORT_W;
      PORT_S:  return PORT_N;
      PORT_W:  return PORT_E;
      default: return PORT_L;
    endcase
  endfunction

endpackage
