// Free list and queue properties of lny_in_buffer

module in_buffer_check
  import lny_pkg::*;
#(
    parameter  int EntryBits     = 16,
    localparam int SlotIndexBits = BufferBits,
    localparam int CountBits     = OccBits,
    localparam int Positions     = 3
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input logic                                                  arrive,
    input logic [SlotIndexBits-1:0]                              arrive_slot,
    input logic [      VcCount-1:0]                              arrived,
    input logic                                                  release_any,
    input logic [SlotIndexBits-1:0]                              release_slot,
    input logic [      VcCount-1:0]                              moving,
    input logic [SlotIndexBits-1:0]                              free_slots_q[BufferFlits],
    input logic [SlotIndexBits-1:0]                              free_read_q,
    input logic [SlotIndexBits-1:0]                              free_write_q,
    input logic [    CountBits-1:0]                              free_count_q,
    input logic [SlotIndexBits-1:0]                              next_q      [BufferFlits],
    input logic [      VcCount-1:0][    CountBits-1:0]           count_q,
    input logic [      VcCount-1:0][      Positions:0]           filled_q,
    input logic [      VcCount-1:0][    Positions-1:0][EntryBits-1:0] position_q,
    input logic [      VcCount-1:0][SlotIndexBits-1:0]           back_q
);

  localparam int VcIndexBits = $clog2(VcCount);
  localparam int OrderBits = CountBits + 1;

  typedef logic [SlotIndexBits-1:0] slot_t;
  typedef logic [VcIndexBits-1:0] vc_index_t;
  typedef logic [OrderBits-1:0] order_t;

  // The slot is the first field of every entry
  function automatic slot_t slot_of(logic [EntryBits-1:0] entry);
    return entry[EntryBits-1-:SlotIndexBits];
  endfunction

  // Our own record of every slot: whether it is held, by which VC and at
  // which place in that VC's arrival order, and where it was put in the
  // free ring
  logic   [BufferFlits-1:0] used_q;
  vc_index_t                owner_q[BufferFlits];
  order_t                   order_q[BufferFlits];
  order_t [    VcCount-1:0] first_q;
  order_t [    VcCount-1:0] next_order_q;
  slot_t                    ring_index_q[BufferFlits];
  vc_index_t                arrive_index;

  always_comb begin
    arrive_index = '0;
    for (int vc = 0; vc < VcCount; vc++) begin
      if (arrived[vc]) arrive_index = vc_index_t'(vc);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q       <= '0;
      first_q      <= '0;
      next_order_q <= '0;
      for (int slot = 0; slot < BufferFlits; slot++) begin
        owner_q[slot]      <= '0;
        order_q[slot]      <= '0;
        ring_index_q[slot] <= slot_t'(slot);
      end
    end else begin
      if (release_any) begin
        used_q[release_slot]       <= 1'b0;
        ring_index_q[release_slot] <= free_write_q;
      end
      if (arrive) begin
        used_q[arrive_slot]  <= 1'b1;
        owner_q[arrive_slot] <= arrive_index;
        order_q[arrive_slot] <= next_order_q[arrive_index];
      end
      for (int vc = 0; vc < VcCount; vc++) begin
        if (moving[vc]) first_q[vc] <= first_q[vc] + 1'b1;
        if (arrived[vc]) next_order_q[vc] <= next_order_q[vc] + 1'b1;
      end
    end
  end

  // Main properties
  logic given_once;
  logic freed_held;
  logic count_total;

  assign given_once = !arrive || !used_q[arrive_slot];
  assign freed_held = !release_any || used_q[release_slot];

  always_comb begin
    logic [CountBits+2:0] held;
    held = (CountBits + 3)'(free_count_q);
    for (int vc = 0; vc < VcCount; vc++) held += (CountBits + 3)'(count_q[vc]);
    count_total = held == (CountBits + 3)'(BufferFlits);
  end

  // Helpers. Every entry of the free ring names a slot that is not held and
  // that records this entry as its place, so no slot is in the ring twice.
  // A VC holds the places from its first to its next in arrival order, its
  // entries and back are the first and last of them, and every held slot
  // but the last links to the one after it. We avoid counting slots here,
  // because a solver proves counts of this kind only slowly.
  logic ring_span;
  logic ring_free;
  logic queues_linked;

  assign ring_span = free_write_q - free_read_q == slot_t'(free_count_q);

  always_comb begin
    ring_free = 1'b1;
    for (int entry = 0; entry < BufferFlits; entry++) begin
      slot_t index;
      slot_t slot;
      index = slot_t'(int'(free_read_q) + entry);
      slot  = free_slots_q[index];
      if (entry < int'(free_count_q) && (used_q[slot] || ring_index_q[slot] != index)) begin
        ring_free = 1'b0;
      end
    end
  end

  function automatic logic holds(slot_t slot, int vc, order_t place);
    return used_q[slot] && owner_q[slot] == vc_index_t'(vc) && order_q[slot] == place;
  endfunction

  always_comb begin
    queues_linked = 1'b1;
    for (int slot = 0; slot < BufferFlits; slot++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        order_t place;
        place = order_q[slot] - first_q[vc];
        if (used_q[slot] && owner_q[slot] == vc_index_t'(vc) &&
            place + 1'b1 < order_t'(count_q[vc]) &&
            !holds(next_q[slot], vc, order_q[slot] + 1'b1)) begin
          queues_linked = 1'b0;
        end
      end
    end
    for (int vc = 0; vc < VcCount; vc++) begin
      for (int position = 0; position <= Positions; position++) begin
        if (filled_q[vc][position] != (int'(count_q[vc]) > position)) queues_linked = 1'b0;
      end
      if (next_order_q[vc] - first_q[vc] != order_t'(count_q[vc])) queues_linked = 1'b0;
      for (int position = 0; position < Positions; position++) begin
        if (position < int'(count_q[vc]) &&
            !holds(slot_of(position_q[vc][position]), vc, first_q[vc] + order_t'(position))) begin
          queues_linked = 1'b0;
        end
      end
      if (count_q[vc] != '0 && !holds(back_q[vc], vc, next_order_q[vc] - 1'b1)) begin
        queues_linked = 1'b0;
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (given_once);
      assert (freed_held);
      assert (count_total);
      assert (ring_span);
      assert (ring_free);
      assert (queues_linked);
    end
  end

  // Reach: a slot taken and one freed in the same cycle
  always_comb begin
    if (rst_ni) cover (arrive && release_any);
  end
`else
  assert property (@(posedge clk_i) disable iff (!rst_ni) given_once)
  else $error("in_buffer_check: slot %0d handed out twice", arrive_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni) freed_held)
  else $error("in_buffer_check: freed slot %0d was not held", release_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_total)
  else $error("in_buffer_check: free count and queue counts do not add to the buffer");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_span)
  else $error("in_buffer_check: free pointers disagree with the free count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_free)
  else $error("in_buffer_check: the free ring names a held slot or one slot twice");

  cover property (@(posedge clk_i) disable iff (!rst_ni) arrive && release_any);

  assert property (@(posedge clk_i) disable iff (!rst_ni) queues_linked)
  else $error("in_buffer_check: a queue's entries do not follow its arrival order");
`endif

endmodule
