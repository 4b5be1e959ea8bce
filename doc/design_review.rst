Design review
=============

The plan was reviewed before design work by reviewers who had no part in
it, working concrete cases through it step by step. A second reading of
the plan added the cases R2-1 to R2-6, the table-commit model added
M-6, and an 8x8 mesh run added T-1. A review of the fix of T-1, from
the documents alone, added T-2 to T-6. A review of the revised write
ordering, crossing margin and layout plan added DR-21 to DR-25.
Directed tests at the ports of the router and of a 2x2 mesh after
release 1.0 added P-1 to P-5, a second round of them P-6 to P-10, runs
of ``make pnr`` on a fresh clone P-11 and P-12, and a reading of the
layout check P-13. Every row names the test or run that covers it. A
row whose test is not yet written says so, and the README's known-issues
list carries it.

.. list-table::
   :header-rows: 1
   :widths: 6 38 8 28 20

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - With the XY turn mask, a read request on A0 finds the adaptive VCs
       full at (0,1) and falls back to escape on the primary port E. The
       hop turns from north-bound to east-bound, so the guard drops a
       legal packet, or, if the fallback is refused, adaptive VCs can
       deadlock.
     - high
     - The turn mask applies only to escape-to-escape hops. Entering
       escape after an adaptive hop is always legal.
     - switch testbench, tests ``fallback`` and ``guard``. No mesh test
       forces the fallback yet.
   * - DR-2
     - A 16-beat write to X..X+15 and then a fetch-add on X+15 with the
       same AWID. The atomic's read reaches SRAM before the write's
       beats, reads stale data and then overwrites the store.
     - high
     - The destination NI starts an atomic's read only after every
       earlier network write has its B, and later requests to the word
       wait for the atomic's write.
     - NI testbench, test ``dr2``
   * - DR-3
     - At L = 16 one flow owns slots 0 to 15 of 64. A scheduled
       reservation of density times loop (7) runs out at flit 7, so flits
       7 to 15 are demoted under full best-effort load.
     - high
     - The scheduled reservation is the peak number of scheduled flits in
       any window one credit loop long, checked by the slot-table loader.
     - switch testbench, test ``bypass_credit`` (the bypass stops at its
       credit limit and resumes once the credits are repaid), and test
       ``slot_check`` for the loader's check. Mesh test ``sched_exact`` at
       L = 4 and 16 on 8x8 under full best-effort load (``runs.long``, not
       yet run).
   * - DR-4
     - A read with ID 3 to a far tile, then a fetch-add with AWID 3 to a
       near tile. The atomic's old value returns first with nowhere to
       wait, or overtakes the read's data.
     - high
     - An atomic takes a read tag as well as a write tag, so its old
       value has a ROB slot and its place in the ID's read order.
     - NI testbench, test ``dr4``
   * - DR-5
     - An unpadded one-way link path of about five cycles, plus one pad
       cycle of slack for alignment, makes L = 4 unreachable.
     - high
     - The unpadded path is three cycles (TX register, crossing write,
       crossing read with the RX check). Training keeps one pad cycle.
     - link testbench, test ``sweep`` at L = 4, 8 and 16
   * - DR-6
     - W1 (ID 3) before a commit on the old epoch's congested primary
       path, W2 (same ID and address) after it on the new path. W2 lands
       first and memory keeps the older data.
     - high
     - The NI holds new-epoch ordered requests until its old-epoch
       ordered requests have completed.
     - NI testbench, test ``epoch``, at the NI's ports, time testbench,
       test ``commit``, for the epoch flip at T, and mesh test
       ``commit_straddle`` (same-ID writes 40 cycles before and 2 cycles
       after T on pairs whose primary path moves)
   * - DR-7
     - A scheduled flit launched before a commit reaches the next hop
       after it, is looked up in the new slot bank and is misrouted or
       demoted.
     - high
     - Scheduled flits carry their epoch, and the slot logic uses that
       epoch's bank. On a clash the old flit wins.
     - switch testbench, tests ``demote`` (old-epoch flit wins a clash)
       and ``slot_wrap`` (old- and new-epoch flits each on their own bank
       across a commit). Mesh test ``sched_commit`` (``runs.long``, not yet
       run).
   * - DR-8
     - A read tag expires while its response body is stalled. The tag is
       reused, and the old beats are written into the new read's ROB
       slots and returned with OKAY.
     - high
     - A tag is freed only after the response in progress has ended, and
       every beat is checked against the tag's generation before the
       ROB write.
     - NI testbench, test ``dr8``
   * - DR-9
     - Credits in flight in sequenced words are lost when a link goes
       down. After retrain the escape reservation looks used up (stall),
       or counters reset and overrun the receiver.
     - high
     - After a link-down and retrain, and before traffic, the receiver
       sends its per-VC occupancy and the sender reloads its counters.
     - link testbench, test ``link_down``; switch testbench, test
       ``reload``; link retry model with the RTL's reload timing
       (``RtlReload``)
   * - DR-10
     - TRST_N asserts after a CFGACC Update-DR toggled the request but
       before the acknowledge returned. The core sees a second edge and
       repeats the write.
     - medium
     - See R2-5, which replaces this fix. Parity is odd, so an all-zero
       scan answers FAULT.
     - TAP testbench ``dv/tb/tap``, tests ``tap_trst_handshake`` (TRST_N
       at each TCK offset after Update-DR, the write performed once) and
       ``fault`` (parity errors)
   * - DR-11
     - Per-hop phase errors add up along the sync flood, and with 64
       random phases some pair of counters straddles the window edge and
       differs by two.
     - high
     - The link offset comes from both ends' codes, phases travel in
       1/256 cycle, the root sits at the centre and software places the
       window's cut in the widest gap. The bound is stated in the time
       base specification.
     - time testbench, tests ``sync`` (per-hop arithmetic) and ``grid``
       (flood and commit over nine units), and mesh test ``time_sync``
       after sync and after a retrain (8x8 over three seeds in
       ``runs.long``)
   * - DR-12
     - 64 reads of 16 beats put 1,024 beats in flight against a required
       figure of about 1,080 cycles of round trip, and each response is
       17 flits.
     - medium
     - The figures stay. The specification states the round trip that
       1,024 beats cover.
     - NI testbench, test ``throughput``, which prints the covered round
       trip
   * - DR-13
     - Small build at L = 16: a credit loop of about 27 cycles against 24
       flits that one VC can hold gives about 89 percent of line rate.
     - medium
     - The shorter link path brings the loop to about L + 7. The
       specification states the small build's per-VC rate at each L, and
       the scheduled densities each build sustains (:doc:`slots`).
     - link testbench, test ``throughput`` at L = 4 and L = 16. The
       scheduled densities are derived, not measured.
   * - DR-14
     - The allocate stage does the credit-based choice, a 28-requester
       arbitration with age and speculation cancel, about 2.6 to 2.9 ns
       routed. A fourth stage would break the 3-cycle latency.
     - high
     - The adaptive choice moves to the input stage on the previous
       cycle's credits, the age flag is registered, and the next-hop
       lookup is split across input and allocate.
     - ``make synth SYNTH_TOP=lny_switch``, and ``make latency`` (switch
       testbench, test ``latency``)
   * - DR-15
     - After a sync loads an arbitrary time, the slot counter must start
       at (time minus offset) mod length, a remainder for lengths that
       are not powers of two.
     - low
     - A bit-serial remainder unit computes the start value over several
       cycles, and the specification says what the slot logic does
       meanwhile.
     - remainder-unit testbench ``tdm_rem`` (random values, lengths 1 and
       the largest), switch testbench tests ``demote`` (demoted until the
       counter restarts after a time load) and ``slot_wrap`` (time just
       below the 64-bit wrap with length 100, then a length change
       committed at the counter's wrap)
   * - DR-16
     - Link (3,3)-(4,3) dies and software commits a new map under
       traffic. The new map forbids westbound-to-northbound at (3,2) to
       break the ring its detours create. Old-epoch packets still make
       that turn, and old and new both turn eastbound-to-southbound at
       (4,4), so in the shared escape VC the two turn sets close the
       ring and long writes can fill it. With one turn mask, old-epoch
       hops at (3,2) would also be dropped at T.
     - high
     - Turn masks are banked with the tables and checked against each
       packet's epoch. The builder checks the union of the old and new
       escape turns, and if it has a cycle software makes a quiet commit
       (no NI takes an AR or AW from the epoch change until the old bank
       is released).
     - testbench ``tables``, commit runs (a cyclic pair chooses the quiet
       commit, an acyclic one the ordinary commit); mesh test
       ``commit_turns`` (fault-free map to one with a new dead link,
       tables and masks differ, quiet commit), listed as known because
       it has not yet been run to its end
   * - DR-17
     - A read from A to B stalls in B's SRAM. A is reset, waits out the
       drain, and reuses the tag at generation zero. B's late response
       matches tag and generation and completes the new read with old
       data. Nothing bounds a packet's lifetime.
     - high
     - Requests carry their issue time. The remote NI drops a request
       older than TIMEOUT - 64, the source drops a response whose stamp
       differs from its tag's or that is older than TIMEOUT, and no
       request is taken before the time is valid (:doc:`ni`, Packet
       lifetime).
     - mesh test ``stale_response`` (masks cleared at once, data held in
       the SRAM past the timeout), mesh test ``aged_request``, NI tests
       ``stale_stamp``, ``stale_age``, ``aged_request`` and ``time_gate``
   * - DR-18
     - Dead tile (3,3), and the builder forbids westbound-to-northbound at
       (2,2). For destination (2,6) the escape route from (3,2) leaves
       east, while the adaptive set at (4,2) holds west as a minimal
       port. A packet reaching (3,2) on A0 from the east can fall back
       only by a U-turn, so it has no escape.
     - medium
     - A port whose next router's primary points straight back is left
       out of the adaptive set. The builder's self-check walks every
       adaptive arrival and fails on one whose escape hop is a U-turn.
     - testbench ``tables`` on every map in ``tests/maps`` and a 16x16
       drawn map, the 128x128 maps by ``make tables``; mesh test ``dr1``.
       No mesh run yet holds the adaptive VCs full at such a router
   * - DR-19
     - Dead tiles (2,3), (3,3) and (4,3): five northbound links cross
       between rows 3 and 4. Under any routing this bounds uniform
       throughput at about 65.7 % of the fault-free figure per tile, or
       62.6 % of the whole mesh's figure, which the saturation test
       compares.
     - medium
     - The saturation target applies to named three-dead-tile maps
       (``dead3`` first). The saturation run prints each map's
       narrowest-cut bound, in the whole mesh's terms, beside its figure.
     - ``make saturation`` with ``MAP`` set to ``dead3``,
       ``random3_seed1``, ``edge3`` and ``pair3``
   * - DR-20
     - An old-epoch write W1 (AWID 3, address X) is delayed past its
       deadline. SLVERR lifts the NI's hold on new-epoch ordered requests,
       W2 (AWID 3, X) takes the new tree and lands first, and W1 then
       overwrites X.
     - medium
     - The remote NI's age check drops W1 once it is older than
       TIMEOUT - 64, so it is performed before its deadline or never.
     - NI test ``aged_request`` (W1 held in the network past its timeout,
       W2 completed first, memory holds W2) and mesh test
       ``commit_aged_write`` (2x2, W1 stuck on the old tables' link across
       the commit, one SRAM write, memory holds W2). The source NI's hold
       on new-epoch ordered requests also keeps W2 back, so the mesh test
       sees a missing age check in the stale count and the SRAM's write
       count rather than in memory
   * - DR-21
     - Writes 1 and 2 (AWID 3, tile D) back to back. Write 1 is sent
       ordered because write 2 is queued behind it. A cycle later write 2
       reads the tags before write 1's entry is written, sees nothing
       outstanding, goes adaptive and reaches D first, so D keeps write
       1's data while both B responses are OKAY. The same gap lets write
       2 be decided in epoch e at T - 1 and stamped e + 1 at T.
     - high
     - A write counts as outstanding from the cycle after its decision,
       before its tag state is written. Every request takes its epoch
       once, at its AR or AW handshake, with its stamp and deadline, and
       that value serves the head, the ordering compare, the epoch hold
       and the own-table bank (:doc:`ni`, Ordering and Epoch hold).
     - NI tests ``pair_offsets`` (same-pair writes at every cycle offset
       with the escape route held busy, memory holds the later write),
       ``epoch_offsets`` and ``epoch_handshake`` (the commit on each
       cycle around the decision and the handshake)
   * - DR-22
     - Write 1 (AWID 1, D) goes adaptive and is lost in a reset tile.
       Write 2 (AWID 1, D) waits for its timeout, and write 3 (AWID 7, E)
       waits behind write 2 in the AW-ordered queue, so it is answered
       after a timeout and a round trip, or expires unsent.
     - high
     - A waiting write is parked with its data in a two-entry buffer and
       writes of other pairs pass it. Deadlines start at the AXI
       handshake, and a write behind a timed-out write of its pair may
       itself time out (:doc:`ni`, Park buffer, Timeouts and order).
       While a third write that must park finds both entries taken, the
       NI takes no AW.
     - NI tests ``lost_adaptive`` (the other pairs complete within their
       round trip) and ``timed_out_pred`` (memory holds the later write);
       NI test ``park_full`` (a full park buffer behind a lost write
       holds AW low until its timeout, and a request offered meanwhile
       ends OKAY); mesh test ``link_retry`` (2x2, seed 71) stops the
       decision stage behind a lost write
   * - DR-23
     - A link trained at the shortest read distance, drift of 32/64 and a
       forwarded-clock tree 300 ps longer than the core tree. The read
       captures unsettled data, every replay fails alike and a good link
       goes down, or a metastable bit passes the CRC.
     - high
     - The read point moves one step later and the CRC and sequence
       results are applied after the read edge, so the crossing is bounded
       at 1,100 ps and leaves 405 ps for the clock trees at the worst
       drift, with L = 4 kept at every phase (:doc:`link`).
     - link tests at L = 4, 8 and 16 over phase steps and over drift to the
       retrain point, with every read distance measured; mesh test
       ``drift`` (4x4, seeds 10 and 11) and ``time_sync`` (8x8, seeds 71
       and 76); the routed small router and the large meso unit timed
       with propagated clocks (:doc:`timing`)
   * - DR-24
     - One AWID writes 16-beat bursts alternately to tiles A and B. With a
       rule that looks only at the next queued write, each write goes
       adaptive and the next one to the same tile waits a round trip, so
       two writes per round trip, about 3 % of the NI's rate.
     - medium
     - A mode bit per AWID, set when a write of that AWID had to wait and
       cleared when the NI holds no write of it, sends the AWID's writes
       ordered, so a stream waits at most one round trip per period of
       activity (:doc:`ni`, Write rate).
     - NI test ``stream_rate`` (one, two and four tiles, measured against
       the rate table, with the switch's credit wait); mesh test
       ``write_rate`` (4x4, ``runs.long``), which needed the request
       escape VC's early ejection credits to reach the full rate to one
       tile
   * - DR-25
     - Tile S streams ordered writes to D and write 3 is stuck near D when
       S's core resets. S is brought up again, the masks are cleared, and
       the restarted program writes the same word. The new write goes
       adaptive, passes write 3, and write 3, still younger than the age
       limit, then overwrites it.
     - medium
     - After a reset the NI takes no AR or AW until one TIMEOUT has passed
       since its time became valid (:doc:`ni`, Packet lifetime).
     - NI test ``start_wait``; mesh test ``reset_rewrite`` (4x4, escape
       route congested, memory holds the new value)
   * - R2-1
     - A drift retrain under load. The sender has used all 52 places open
       to A0, 46 are in the receiver's buffer and 6 are unaccepted in
       replay. Reloading credits from the reported occupancy (46) and then
       replaying the 6 overflows the buffer, and credits in the reverse
       replay buffer are counted twice.
     - high
     - A drift retrain keeps credit counters, sequence numbers and replay
       buffers. Credits are reloaded from occupancy only after a
       link-down, which clears both replay buffers.
     - link retry model (counterexample CE-1), and link testbench, tests
       ``drift`` and ``crc_limit`` (a keep retrain started by the CRC
       error limit)
   * - R2-2
     - A link dies with the last beat of a 16-beat write in replay. The
       next router ends the packet with a poisoned tail, but the only
       poison bit is in the head, which has gone, so the destination
       sees an ordinary tail and writes a made-up beat with OKAY.
     - high
     - A poisoned tail is head and tail both set inside an open packet on
       a best-effort VC. It is stored and forwarded through every buffer
       and link to the NI.
     - link testbench, test ``tail``; switch testbench, test ``poison``;
       NI testbench, test ``poison``
   * - R2-3
     - Shortening the latency pad on a running link skips the word that
       entered one cycle later, after RX has acknowledged it, so a flit
       or credit is lost. Lengthening it repeats a word.
     - high
     - The sender follows each sync word with idle words, and the
       receiver changes the pad only while the skipped or repeated word
       is idle.
     - link retry model (CE-2, CE-3), link testbench, test ``pad``, and
       time testbench, test ``sync``, for the pad requests the time base
       makes
   * - R2-4
     - Phase codes are modulo one cycle, so half their difference leaves
       the clock offset uncertain by half a cycle when the wire flight
       passes half a cycle. A tile's counter can then differ by two.
     - high
     - Training finds the wire flight with its whole half-cycles from the
       measured unpadded round trip, both codes and the read points, and
       derives the offset from the flight and one code. Both codes round
       down, so a zero flight can measure as -1/128 cycle, which training
       accepts.
     - link testbench, test ``offset`` with flights of 0.8, 1.3 and 2.2
       cycles, and the 2x2 mesh run with zero flight
   * - R2-5
     - TCK stops right after Update-DR, so the TCK side has not yet seen
       the acknowledge. TRST_N then loads the request toggle with the
       stale acknowledge, which is an edge, and the core repeats the
       access.
     - medium
     - TAP resets leave the request toggle and its held fields alone and
       answer WAIT until the acknowledge matches. Both ends of the
       handshake are cleared only by the core reset, released on TCK
       through a reset synchronizer.
     - TAP testbench ``dv/tb/tap``, tests ``tap_trst_handshake`` and
       ``core_reset``
   * - R2-6
     - An old-epoch write times out behind a retraining link. The NI then
       releases a new-epoch write to the same address, which completes
       first, and the old write lands later and overwrites it.
     - high
     - After an old-epoch ordered request ends by timeout, new-epoch
       ordered requests wait until the old bank has been released and
       any old write at its destination has finished. The release that
       the NI sees is its own router's, which comes only when no head of
       the old epoch is left in that router.
     - NI testbench, test ``epoch``, at the NI's ports, and mesh test
       ``commit_straddle`` (a write timed out at a stalled SRAM across T,
       then a same-ID write to its address in the new epoch)
   * - M-6
     - The far router reaches a commit first, a packet stamped with the
       old epoch is held, every router releases that bank, software
       rewrites and re-arms it, and the packet then moves on under the
       new tables. The one-bit epoch protects a packet only until its
       bank is armed again.
     - high
     - Each router counts the heads of each epoch in it. The old bank is
       released only when the count is zero, a released bank drops its
       epoch until it is live again, and the arm is refused while the
       count of the released epoch is not zero. The rules assume that the
       64-cycle commit lead covers a link flight and the wait before a
       guard check, and need no bound on packet lifetime.
     - table-commit model (CE-6 runs), and time testbench, test
       ``commit``
   * - T-1
     - Tile 11's core is reset while its reads are in flight. Its links
       retrain, and the neighbours forward traffic to it at once. A
       response to a read from before the reset reaches the NI, which
       restarted its tags at generation zero, and completes a new read
       on the same tag with OKAY and old data.
     - high
     - A link's mask bit, set by every link-down, makes the port dead in
       the router until software clears it. Software clears the
       neighbours' mask bits only after the drain interval has passed
       since the end of the reset tile's bring-up (:doc:`link`,
       Link-down), so packets from before the reset are dropped at the
       neighbours. The rule assumes that no packet stays in the mesh
       longer than the drain interval. The review rated that assumption
       high, because nothing in the design enforces it (an SRAM that holds
       a read, a late write). Requests and responses now carry the issue
       time, so a packet's lifetime is bounded by the time base (DR-17).
     - mesh test ``stale_response`` (2x2, masks cleared at once, old data
       held past the timeout), ``tile_reset`` and the 8x8 ``sched_reset``
       runs in ``runs.long``; switch test ``masked``, link test ``mask``
   * - T-2
     - A stale response chose the output toward the reset tile before the
       link went down and waits for an output VC held by another packet.
       The link retrains, the other packet's tail frees the VC, and the
       stale response is granted while the mask is still set.
     - medium
     - The dead mask applies to every head not yet granted, which is
       dropped, answered and logged as at arrival. A head granted in the
       cycle the mask rises still leaves (README).
     - switch tests ``dead_wait`` and ``dead_busy``. ``dead_busy`` keeps
       the input busy in every cycle and fails on the RTL before the fix
   * - T-3
     - A tile is reset while one of its links is in a keep retrain, so the
       neighbour might restart training without a link-down and set no
       mask.
     - medium
     - A side in a keep retrain that receives a training message without
       the keep flag goes down (:doc:`link`, Link-down), which sets the
       mask.
     - mesh test ``retrain_reset`` (2x2)
   * - T-4
     - The reset tile sends requests at once. Their answers are dropped at
       the masked neighbours and the requests end by timeout, possibly
       after a write or atomic was performed, so a retry repeats it.
     - medium
     - Software holds the tile's core traffic until the neighbours' masks
       are cleared (:doc:`link`, Reset).
     - not covered by a test since ``stale_response`` clears the masks at
       once
   * - T-5
     - A link that goes down on its retry limit and retrains stays dead
       until software clears its mask, which a user may not expect.
     - medium
     - Software waits the drain interval after every LINK_DOWN and then
       clears the mask (:doc:`link`, Link-down).
     - link test ``mask``; mesh test ``link_retry`` (2x2) brings a link
       down on its retry limit under traffic and back after the drain
   * - T-6
     - A link-down and a mask clear in the same cycle, and a write of 1 to
       an enable that is already 1, had no stated outcome.
     - low
     - The link-down wins, and only a change of enable from 0 to 1 starts
       a training (:doc:`regs_link`).
     - not covered by a test
   * - P-1
     - Wires into one end of an idle link fail and are repaired about 950
       cycles after the link-down, just before that end's step time-out.
       It restarts PATTERN but keeps a ready flag from the neighbour's
       messages sent before the neighbour's own restart, advances on it,
       meets the neighbour's PATTERN message without ready and is sent
       back. The two ends throw each other back every 69 cycles and the
       link never comes up. A keep retrain started by CRC_LIMIT and a
       CONTROL retrain after a failed keep retrain do the same.
     - high
     - A side advances only on the ready flag of the neighbour's last
       valid training message, so a restart of either end withdraws the
       ready at once (:doc:`link`, Training).
     - link test ``repair`` (down, limit and failed modes, both builds);
       mesh test ``link_repair`` (2x2)
   * - P-2
     - A tile's clock drifts by 34 code steps and its links make their
       drift retrains. The tile recomputes its parent's fresh sync but
       keeps its old φ because its whole-cycle time is unchanged, and a
       child whose link trained first takes a time from that stale φ and
       a new generation, so a later correction is not new to it. Counters
       end up two cycles apart.
     - high
     - A router recomputes every sync of its own generation from its
       parent and takes it when the time or φ changes, keeps its
       generation and forwards the change down the flood tree. Only a
       flood starts a generation (:doc:`time`, Retrain).
     - time test ``drift`` (3x3 grid, both orders of training); mesh test
       ``time_drift`` (2x2, one and three episodes)
   * - P-3
     - RESERVE is 0 for the three request VCs and 1 for the others, and
       INJECT_SHARED is the buffer less their sum (60). The NI still
       counts two reserved flits per VC and can send 66 request flits
       into the 64-flit local input, so a buffer slot is handed out twice.
     - high
     - The switch gives its reservations to the NI, which counts each
       VC's own reservation ahead of INJECT_SHARED (:doc:`ni`, Flow
       control).
     - NI test ``inject_share`` (both builds); mesh test ``inject_share``
       (2x2)
   * - P-4
     - A core reset falls a few picoseconds before the TCK edge of an
       Update-DR or a Capture-DR. TCK flops read the asynchronously
       asserted reset through separate paths, so one can take the access
       as accepted while another takes no answer as owed, and a capture
       can answer OK with read data that the reset is clearing. The
       debugger takes a lost write as done or a cleared read as good.
     - high
     - Every TCK flop but the request flop and the ready to the core side
       sees the core reset through one synchronized copy, and a capture
       answers from a TCK copy of an answer that the core side holds in
       flops without reset, so a reset cannot change the copy
       (:doc:`tap`, Handshake with the core clock, and P-8).
     - tap test ``reset_edges`` (both builds) and the TAP's structure
       assertions. A zero-delay simulation cannot show the race itself
       (:doc:`testplan_tap`)
   * - P-5
     - RESERVE[0] is written so that SHARED_SIZE becomes 0, then written
       back. The allocator's registered credit flags follow a cycle late
       and the flag assertion stops the simulation, although no flit is
       in flight.
     - low
     - The flag assertion skips the cycles in which a reservation or the
       pool size has just changed. The check that no flit leaves without
       a credit holds in every cycle.
     - switch test ``reserve_writes`` (both builds)
   * - P-6
     - Every router reserves 0 flits for the two adaptive response VCs and
       1 to 4 for the others, with INJECT_SHARED to match, and the cores
       keep 16 to 48 requests open to every tile of a 2x2 mesh. Requests
       fill the shared pools while they wait for their target NI, which
       takes them only as its responses leave, and the responses, which
       the NI sends on the adaptive response VCs, wait for pool slots
       that only those requests can free. All traffic stops until the
       timeouts. RESERVE accepted the setting.
     - high
     - RESERVE refuses 0 on every VC of the request and response classes,
       so each of them keeps a slot of its own in every buffer. Only the
       scheduled VC may be 0 (:doc:`router`, Buffer and credits). The
       setting of P-3 is refused too, and its tests now reserve 1.
     - switch test ``reserve_floor`` (both builds); mesh test
       ``reserve_low`` (2x2, both builds)
   * - P-7
     - The parent link of a tile is taken down and brought back after a
       flood. The tile forgets its parent and recomputes no sync until
       the next flood, so when its clock then drifts and its links make
       their drift retrains it keeps its old time and φ, and the counters
       end up more than a cycle apart.
     - high
     - Every sync carries the sender's hops from the root. A router
       that loses its parent queries its neighbours and takes a
       neighbour that offers hops once all have answered, and a router
       leaves its parent for a neighbour with fewer hops than the
       parent (:doc:`time`, Parents and hops, and P-9).
     - time tests ``reattach`` and ``parent_reset`` (both builds); mesh
       test ``time_drift`` with ``+parent_down`` (2x2, four seeds)
   * - P-8
     - An access, then one or two TCK cycles in Run-Test/Idle, then the
       next CFGACC scan at TCK 50 MHz against a 384 MHz core. The capture
       answers WAIT, because the TAP waited two more edges after the
       synchronized acknowledge for a core reset to show. The
       requirements' bring-up command then ends after time 0x9C40 and
       every router refuses the commit.
     - medium
     - The core side holds each answer in flops without reset, loaded
       only as its acknowledge toggles, so a core reset cannot corrupt
       the TAP's copy, and a capture answers at the first edge after the
       synchronized acknowledge. It also waits while the first stage of
       the reset's synchronizer shows a reset, which comes no later than
       an acknowledge that the reset cleared (:doc:`tap`, Handshake with
       the core clock).
     - tap test ``answer_time`` (both builds); ``tap_mesh`` long entry
       with TCK at 50 MHz and the fixed commit
   * - P-9
     - The link between the root and a neighbour v is taken down for
       good after a flood. v's only other neighbour is farther from the
       root, so v takes no parent again, and when v's clock drifts and
       its live link retrains, v and the routers below it keep their old
       time and φ. The counters end up more than a cycle apart.
     - high
     - A router that loses its parent takes 255 hops, which offer no
       parent, so its children lose it too, and it queries its
       neighbours. Once every neighbour that was up has echoed the
       query, none of them can be its child, and it takes any neighbour
       that offers hops, even with more hops than it had. Among routers
       with a parent, hops still fall along every chain of parents
       (:doc:`time`, Parents and hops).
     - time tests ``stays_down`` and ``hops`` (both builds); mesh test
       ``time_drift`` with ``+parent_stays_down`` (2x2)
   * - P-10
     - The TAP's live copy of the core reset was written out as two flops
       in ``lny_cfg_tap``, because the capture reads the first stage,
       so a synchronizer sat outside its wrapper.
     - low
     - ``lny_sync`` brings out its first stage as ``first_stage_o``, and
       the live copy is an ``lny_sync`` instance again with the same
       reset, edge and stages (:doc:`tap`).
     - lib_sync tests (first stage checked); tap tests ``answer_time``
       and ``reset_edges`` (both builds)
   * - P-11
     - ``make -j2 pnr`` stops every layout after the flow's first step.
       Under a parallel make the flow's own makefile looks for its
       floorplan SDC before the step that writes it has run.
     - medium
     - The flow's makefile is called serially, so a parallel ``make pnr``
       runs whole layouts side by side (:doc:`timing`).
     - ``make -j2 pnr`` and ``make pnr`` on fresh clones
   * - P-12
     - The final report's one crossing figure was the write-pointer
       samples against their 550 ps bound with clock latency ignored,
       because that bound names the sample flops and so overrides the
       bound between clocks. The read was not in it, and no check failed
       a layout on its crossing or on a port without delays.
     - medium
     - The report times the read against 37/64 cycle and the samples
       against 14.5 code steps, both with propagated clocks, and lists
       every gap in the constraints. The summary fails a read below
       400 ps (or the skew plus two code steps), a negative sample and
       any gap but the forwarded clock ports and the registers fed by the
       straps alone (:doc:`timing`).
     - ``make pnr`` on a fresh clone; the summary run by hand on a
       layout with one port delay removed (the gap was reported and the
       top failed)
   * - P-13
     - The layout summary passed a slack between -0.05 and 0 ps, which
       the report rounds to -0.0, and took a missing core-clock skew, a
       missing clock or a clock without slacks as no limit. In the large
       router the early flit's crossing read leaves ``lny_link`` on a
       port and ends in ``lny_switch``, and neither layout timed it with
       both trees, while ``lny_meso``'s crossing figure was its running
       flag's synchronizer.
     - medium
     - The summary fails a slack that reads -0.0, a report without its
       end line, a top without exactly its own clocks, any clock without
       a setup and a hold slack at both corners, and a crossing top
       without its core-clock skew, and takes the margin from the routed
       small router's skew as well as the top's own. The link's port read
       and the switch's part of the early flit's read, with its
       capturing tree, are added and the sum must keep the margin
       (:doc:`timing`). The wire between the two units is in neither
       part, and the 1,100 ps bound still does not hold across that
       split (README known issues).
     - the summary run by hand on copies of the routed reports, doctored
       for each case (each failed); ``make pnr`` on a fresh clone
