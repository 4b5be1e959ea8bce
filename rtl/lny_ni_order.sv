// Ordering decision for the writes and atomics of the network interface
//
// Bursts arrive in AW order once their data is buffered. Each is compared
// with every decided write tag of its AWID and tile and goes ordered or
// adaptive, or waits in a two-entry park buffer until the writes it must
// not overtake have completed, so writes of other pairs can pass it. The
// tag state is flops, so the compare is one parallel match per tag.

module lny_ni_order
  import lny_pkg::*;
#(
    parameter  int BufferSlotBits = 2,
    parameter  int Depth          = 4,
    localparam int Tags           = WriteTags,
    localparam int IdCount        = 2 ** IdBits,
    localparam int CountBits      = $clog2(Tags + 1)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // Write tags given out
    input  logic                                         alloc_i,
    input  logic                                         alloc_network_i,
    input  logic     [       TagBits-1:0]                alloc_tag_i,
    input  logic     [        IdBits-1:0]                alloc_id_i,
    input  tile_xy_t                                     alloc_dst_i,
    // Write tag state
    input  logic     [          Tags-1:0]                done_i,
    input  logic     [          Tags-1:0][   IdBits-1:0] id_i,
    input  tile_xy_t [          Tags-1:0]                dst_i,
    input  logic     [       IdCount-1:0]                id_live_i,
    // Atomics whose response packet has arrived or timed out
    input  logic     [               1:0]                answered_i,
    input  logic     [               1:0][  TagBits-1:0] answered_tag_i,
    // Bursts in AW order
    input  logic                                         burst_valid_i,
    input  head_t                                        burst_head_i,
    input  logic     [       TagBits-1:0]                burst_tag_i,
    input  logic     [BufferSlotBits-1:0]                burst_slot_i,
    output logic                                         burst_pop_o,
    // Decided bursts
    output logic                                         go_valid_o,
    output head_t                                        go_head_o,
    output logic     [BufferSlotBits-1:0]                go_slot_o,
    input  logic                                         go_pop_i,
    // Write and atomic heads injected, in decision order
    input  logic                                         sent_i,
    // Status
    output logic     [               1:0]                ordered_open_o,
    output logic     [               1:0][CountBits-1:0] ordered_count_o,
    output logic                                         parked_o,
    output logic                                         stopped_o
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [BufferSlotBits-1:0] slot_t;
  typedef logic [Tags-1:0] tag_set_t;

  typedef struct packed {
    head_t head;
    tag_t  tag;
    slot_t slot;
  } entry_t;

  localparam int ParkEntries = 2;

  // Per-tag state
  tag_set_t decided_q;
  tag_set_t sent_q;
  tag_set_t ordered_q;
  tag_set_t epoch_q;
  tag_set_t followed_q;
  tag_set_t answered_q;
  tag_set_t outstanding;
  tag_set_t [1:0] stale_order;

  // An atomic stops counting when its response arrives, not when its B is
  // released. The B waits for the R beat, which can sit in the ID's read
  // order behind a later atomic that is parked behind this one.
  assign outstanding = decided_q & ~done_i & ~answered_q;

  // Writes a write of each epoch must not pass
  assign stale_order[0] = ~ordered_q | epoch_q;
  assign stale_order[1] = ~ordered_q | ~epoch_q;

  // Same-pair mask of a parked write
  // verilator lint_off UNUSEDSIGNAL
  function automatic tag_set_t pair_set(entry_t parked, logic [Tags-1:0][IdBits-1:0] ids,
                                        tile_xy_t [Tags-1:0] dsts);
    tag_set_t result;
    for (int tag = 0; tag < Tags; tag++) begin
      result[tag] = ids[tag] == parked.head.id && dsts[tag] == parked.head.base.dst;
    end
    return result;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  logic     [    IdCount-1:0] mode_q;

  // Park buffer
  logic     [ParkEntries-1:0] park_valid_q;
  entry_t                     park_q           [ParkEntries];
  tag_set_t [ParkEntries-1:0] park_blockers_q;
  logic                       park_first_q;

  // Head of the queue against the tags and the parked writes
  entry_t                     head_entry;
  tag_set_t                   head_same_pair;
  logic                       head_blocked;
  logic     [ParkEntries-1:0] head_behind_park;
  logic                       head_must_park;
  logic                       head_ordered;

  assign head_entry = '{head: burst_head_i, tag: burst_tag_i, slot: burst_slot_i};

  for (genvar tag = 0; tag < Tags; tag++) begin : g_match
    assign head_same_pair[tag] = outstanding[tag] && id_i[tag] == burst_head_i.id &&
        dst_i[tag] == burst_head_i.base.dst;
  end

  for (genvar entry = 0; entry < ParkEntries; entry++) begin : g_head_park
    assign head_behind_park[entry] = park_valid_q[entry] &&
        park_q[entry].head.id == burst_head_i.id &&
        park_q[entry].head.base.dst == burst_head_i.base.dst;
  end

  assign head_blocked   = |(head_same_pair & stale_order[burst_head_i.base.epoch]);
  assign head_must_park = head_blocked || (|head_behind_park);
  assign head_ordered   = mode_q[burst_head_i.id] || followed_q[burst_tag_i] || (|head_same_pair);

  // Parked writes that may leave. Of two writes of one pair the older
  // leaves first.
  logic                       park_same_pair;
  logic     [ParkEntries-1:0] park_ready;
  logic                       release_valid;
  logic                       release_index;
  entry_t                     release_entry;
  tag_set_t [ParkEntries-1:0] park_stale;

  assign park_same_pair = park_q[0].head.id == park_q[1].head.id &&
      park_q[0].head.base.dst == park_q[1].head.base.dst;

  for (genvar entry = 0; entry < ParkEntries; entry++) begin : g_ready
    assign park_stale[entry] = stale_order[park_q[entry].head.base.epoch];
    assign park_ready[entry] = park_valid_q[entry] &&
        !(|(park_blockers_q[entry] & outstanding & park_stale[entry])) &&
        !(park_valid_q[1-entry] && park_same_pair && park_first_q != (entry == 1));
  end

  // Decided bursts, in decision order
  logic   [$clog2(Depth+1)-1:0] go_count;
  logic                         go_full;
  logic                         go_empty;
  logic                         go_push;
  entry_t                       go_entry;
  // The decided queue's tag is for the tag state only
  // verilator lint_off UNUSEDSIGNAL
  entry_t                       go_head;
  // verilator lint_on UNUSEDSIGNAL
  logic                         park_room;
  logic                         park_free_index;
  logic                         head_decide;
  logic                         head_park;
  logic                         head_go;

  assign release_index = park_ready[park_first_q] ? park_first_q : !park_first_q;
  assign release_valid = (|park_ready) && !go_full;
  assign release_entry = park_q[release_index];

  // A release takes the cycle, and the head is decided in the next one
  assign park_room = !(&park_valid_q);
  assign park_free_index = park_valid_q[0];
  assign head_decide = burst_valid_i && !(|park_ready) && (head_must_park ? park_room : !go_full);
  assign head_park = head_decide && head_must_park;
  assign head_go = head_decide && !head_must_park;
  assign burst_pop_o = head_decide;

  always_comb begin
    go_entry = release_valid ? release_entry : head_entry;
    go_entry.head.ordered = release_valid || head_ordered;
  end

  assign go_push = release_valid || head_go;

  lny_fifo #(
      .Depth (Depth),
      .data_t(entry_t)
  ) u_go (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (go_push),
      .data_i (go_entry),
      .full_o (go_full),
      .pop_i  (go_pop_i),
      .data_o (go_head),
      .empty_o(go_empty),
      .count_o(go_count)
  );

  assign go_valid_o = !go_empty;
  assign go_head_o  = go_head.head;
  assign go_slot_o  = go_head.slot;

  // Previous write bound for the network, to mark it followed by its pair
  logic                  previous_valid_q;
  tag_t                  previous_tag_q;
  logic     [IdBits-1:0] previous_id_q;
  tile_xy_t              previous_dst_q;
  logic                  follows;

  assign follows = alloc_i && alloc_network_i && previous_valid_q &&
      previous_id_q == alloc_id_i && previous_dst_q == alloc_dst_i && previous_tag_q != alloc_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_valid_q <= 1'b0;
      previous_tag_q   <= '0;
      previous_id_q    <= '0;
      previous_dst_q   <= '0;
    end else if (alloc_i && alloc_network_i) begin
      previous_valid_q <= 1'b1;
      previous_tag_q   <= alloc_tag_i;
      previous_id_q    <= alloc_id_i;
      previous_dst_q   <= alloc_dst_i;
    end
  end

  // Tags of decided writes not yet injected
  localparam int SentDepth = 8;

  logic                           sent_full;
  logic                           sent_empty;
  tag_t                           sent_tag;
  logic [$clog2(SentDepth+1)-1:0] sent_count;

  lny_fifo #(
      .Depth (SentDepth),
      .data_t(tag_t)
  ) u_unsent (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (go_push),
      .data_i (go_entry.tag),
      .full_o (sent_full),
      .pop_i  (sent_i),
      .data_o (sent_tag),
      .empty_o(sent_empty),
      .count_o(sent_count)
  );

  // Tag state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decided_q  <= '0;
      sent_q     <= '0;
      ordered_q  <= '0;
      epoch_q    <= '0;
      followed_q <= '0;
      answered_q <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (answered_i[port]) answered_q[answered_tag_i[port]] <= 1'b1;
      end
      if (alloc_i) begin
        decided_q[alloc_tag_i]  <= 1'b0;
        sent_q[alloc_tag_i]     <= 1'b0;
        followed_q[alloc_tag_i] <= 1'b0;
        answered_q[alloc_tag_i] <= 1'b0;
      end
      if (follows) followed_q[previous_tag_q] <= 1'b1;
      if (go_push) begin
        decided_q[go_entry.tag] <= 1'b1;
        ordered_q[go_entry.tag] <= go_entry.head.ordered;
        epoch_q[go_entry.tag]   <= go_entry.head.base.epoch;
      end
      if (sent_i) sent_q[sent_tag] <= 1'b1;
    end
  end

  // Mode bits: set by a write that had to wait, cleared once the AWID
  // holds no write tag
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q <= '0;
    end else begin
      mode_q <= mode_q & id_live_i;
      if (release_valid) mode_q[release_entry.head.id] <= 1'b1;
    end
  end

  // Park buffer. A write that parks is blocked by every outstanding write
  // of its pair, and by a parked one of its pair when that one leaves
  // first, and it checks their order and epoch again when it may leave.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_valid_q    <= '0;
      park_q[0]       <= '0;
      park_q[1]       <= '0;
      park_blockers_q <= '0;
      park_first_q    <= 1'b0;
    end else begin
      if (release_valid) begin
        park_valid_q[release_index] <= 1'b0;
        park_first_q <= !release_index;
        if (park_valid_q[!release_index] && park_same_pair) begin
          park_blockers_q[!release_index][release_entry.tag] <= 1'b1;
        end
      end
      if (head_park) begin
        park_valid_q[park_free_index]    <= 1'b1;
        park_q[park_free_index]          <= head_entry;
        park_blockers_q[park_free_index] <= head_same_pair;
        if (!(|park_valid_q)) park_first_q <= park_free_index;
      end

      // A tag given out again belongs to another write, which the parked
      // ones must not wait for
      if (alloc_i) begin
        for (int entry = 0; entry < ParkEntries; entry++) begin
          park_blockers_q[entry][alloc_tag_i] <= 1'b0;
        end
      end
    end
  end

  assign parked_o = |park_valid_q;

  // Stopped decision stage. The head must park and both entries are
  // taken, so the request stage takes no AW until it moves.
  logic stopped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= burst_valid_i && head_must_park && !park_room;
    end
  end

  assign stopped_o = stopped_q;

  // Outstanding ordered writes per epoch, counted from injection so a
  // held head never waits for one behind it, and seen a cycle late
  tag_set_t [1:0] ordered_set;
  logic [1:0] ordered_open_q;
  logic [1:0][CountBits-1:0] ordered_count_q;

  assign ordered_set[0] = outstanding & sent_q & ordered_q & ~epoch_q;
  assign ordered_set[1] = outstanding & sent_q & ordered_q & epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ordered_open_q  <= '0;
      ordered_count_q <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        ordered_open_q[epoch]  <= |ordered_set[epoch];
        ordered_count_q[epoch] <= CountBits'(unsigned'($countones(ordered_set[epoch])));
      end
    end
  end

  assign ordered_open_o  = ordered_open_q;
  assign ordered_count_o = ordered_count_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) go_push |-> !go_full)
  else $error("lny_ni_order: decided queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) go_pop_i |-> !go_empty)
  else $error("lny_ni_order: decided queue popped while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(go_count) <= Depth)
  else $error("lny_ni_order: decided queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) go_push |-> !sent_full)
  else $error("lny_ni_order: too many decided writes not yet injected");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sent_i |-> !sent_empty)
  else $error("lny_ni_order: write head injected without a decision");

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(sent_count) <= SentDepth)
  else $error("lny_ni_order: unsent queue past its depth");

  for (genvar port = 0; port < 2; port++) begin : g_answer_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        answered_i[port] |-> !(alloc_i && alloc_tag_i == answered_tag_i[port]))
    else $error("lny_ni_order: answer for a write tag given out in the same cycle");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) head_park |-> park_room)
  else $error("lny_ni_order: park buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) go_push |-> !decided_q[go_entry.tag])
  else $error("lny_ni_order: write decided twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      burst_valid_i && !burst_pop_o |=> burst_valid_i && $stable(
      head_entry
  ))
  else $error("lny_ni_order: burst changed before its decision");

  // A write decided while others of its pair are outstanding follows them
  // ordered, and they went ordered in the same epoch
  tag_set_t go_pair;

  assign go_pair = outstanding & pair_set(go_entry, id_i, dst_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      go_push |-> (go_pair & stale_order[go_entry.head.base.epoch]) == '0 &&
      (go_entry.head.ordered || go_pair == '0))
  else $error("lny_ni_order: write decided past an outstanding write of its pair");

  // A parked write has recorded every outstanding write of its pair
  for (genvar entry = 0; entry < ParkEntries; entry++) begin : g_park_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) park_valid_q[entry] |->
        ((outstanding & pair_set(
        park_q[entry], id_i, dst_i
    ) & ~park_blockers_q[entry]) == '0))
    else $error("lny_ni_order: parked write missed a write of its pair");
  end

endmodule
