// Flit buffer of one input, with its free list and per-VC queues
//
// Flits go into a 1R1W RAM at a slot taken from a free list, and each VC
// links its slots in arrival order, with every slot's flags and routing
// fields kept beside the link. The first three entries of every VC are held
// in flops, so the input stage never reads the slot arrays. The pop that
// lny_in registered in the previous cycle moves the entries up here, and the
// entry behind them comes from the slot arrays into the third position.

module lny_in_buffer
  import lny_pkg::*;
#(
    parameter  type flit_t        = lny_pkg::flit_t,
    parameter  type meta_t        = logic,
    parameter  type entry_t       = logic,
    parameter  type stored_t      = logic,
    parameter  int  InPort        = 0,
    localparam int  SlotIndexBits = BufferBits,
    localparam int  CountBits     = OccBits,
    localparam int  Positions     = 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Arrival, with the routing fields of a head
    input logic  in_valid_i,
    input flit_t in_flit_i,
    input logic  in_cancel_i,
    input meta_t arrive_meta_i,

    // Read of the picked flit, and the VCs that requested it
    input  logic                        read_enable_i,
    input  logic    [SlotIndexBits-1:0] read_slot_i,
    input  logic    [      VcCount-1:0] read_request_i,
    output stored_t                     read_data_o,

    // Pop registered in the previous cycle
    input logic               pop_i,
    input logic [VcCount-1:0] pop_vc_i,

    // Queues: the count after that pop, the rest before it
    output logic   [VcCount-1:0][CountBits-1:0] held_o,
    output logic   [VcCount-1:0][  Positions:0] filled_o,
    output entry_t [VcCount-1:0][Positions-1:0] entry_o,
    output logic   [VcCount-1:0]                open_o
);

  localparam logic [CountBits-1:0] FullCount = CountBits'(BufferFlits);
  localparam vc_t VcLimit = vc_t'(VcCount);
  localparam int BankFlits = 32;
  localparam int Banks = BufferFlits / BankFlits;
  localparam int BankAddrBits = $clog2(BankFlits);

  typedef logic [SlotIndexBits-1:0] slot_t;
  typedef logic [CountBits-1:0] count_t;

  // Arrival
  logic                                     arrive;
  vc_t                                      arrive_vc;
  logic                                     arrive_open;
  logic    [    VcCount-1:0]                arrived;
  logic                                     arrive_first;
  logic                                     arrive_last;
  slot_t                                    arrive_slot;
  entry_t                                   arrive_entry;
  stored_t                                  arrive_store;

  // Free list
  slot_t                                    free_slots_q [BufferFlits];
  slot_t                                    free_read_q;
  slot_t                                    free_write_q;
  count_t                                   free_count_q;
  logic                                     release_any;
  slot_t                                    release_slot;

  // Slot arrays
  slot_t                                    next_q       [BufferFlits];
  logic    [BufferFlits-1:0]                first_q;
  logic    [BufferFlits-1:0]                last_q;
  meta_t                                    meta_q       [BufferFlits];
  slot_t                                    deep_tail;
  slot_t                                    deep_slot;
  entry_t                                   deep_entry;

  // Per-VC queues
  count_t  [    VcCount-1:0]                count_q;
  entry_t  [    VcCount-1:0][Positions-1:0] position_q;
  slot_t   [    VcCount-1:0]                back_q;
  logic    [    VcCount-1:0][  Positions:0] filled_q;
  logic    [    VcCount-1:0]                open_q;
  logic    [    VcCount-1:0]                moving;
  count_t  [    VcCount-1:0]                held;
  logic    [    VcCount-1:0][Positions-1:0] present;

  // Arrival decode. On a best-effort VC a head inside an open packet is a
  // poisoned tail, and every scheduled flit is a packet of its own. The
  // cancel comes late, so it only gates writes at the end of the cycle.
  assign arrive = in_valid_i && !in_cancel_i;
  assign arrive_vc = in_flit_i.vc;
  assign arrive_open = (arrive_vc < VcLimit) ? open_q[arrive_vc] : 1'b0;
  assign arrive_first = vc_is_sched(arrive_vc) || (in_flit_i.head && !arrive_open);
  assign arrive_last = vc_is_sched(arrive_vc) || in_flit_i.tail || (in_flit_i.head && arrive_open);
  assign arrive_slot = free_slots_q[free_read_q];

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_arrived
    assign arrived[vc] = in_valid_i && (arrive_vc == vc_t'(vc)) && !in_cancel_i;
  end

  assign arrive_entry = '{
          slot: arrive_slot,
          first: arrive_first,
          last: arrive_last,
          meta: arrive_meta_i
      };
  assign arrive_store = '{head: in_flit_i.head, tail: in_flit_i.tail, data: in_flit_i.data};

  // Buffer. Above 32 slots it is split into banks of 32, the depth of the
  // macros that lny_ram tiles it with anyway. A bank is read in a cycle with
  // a pick when any VC whose front flit lies in it requests, so its enable
  // never waits for the input arbiter's choice, and the registered bank of
  // the picked slot selects the data. A bank read for a VC that was not
  // picked returns unused data.
  if (Banks <= 1) begin : g_one_bank
    lny_ram #(
        .Depth(BufferFlits),
        .Width($bits(stored_t))
    ) u_ram (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .write_enable_i (arrive),
        .write_address_i(arrive_slot),
        .write_data_i   (arrive_store),
        .read_enable_i  (read_enable_i && (read_request_i != '0)),
        .read_address_i (read_slot_i),
        .read_data_o    (read_data_o)
    );
  end else begin : g_banks
    localparam int BankBits = $clog2(Banks);

    typedef logic [BankBits-1:0] bank_t;

    bank_t               write_bank;
    bank_t               read_bank;
    bank_t               read_bank_q;
    logic    [Banks-1:0] bank_read;
    stored_t             bank_data   [Banks];

    assign write_bank = arrive_slot[SlotIndexBits-1-:BankBits];
    assign read_bank  = read_slot_i[SlotIndexBits-1-:BankBits];

    // Bank of every VC's front flit as the requests see it, after the
    // pending pop
    always_comb begin
      bank_read = '0;
      for (int vc = 0; vc < VcCount; vc++) begin
        bank_t front_bank;
        front_bank = moving[vc] ? position_q[vc][1].slot[SlotIndexBits-1-:BankBits] :
            position_q[vc][0].slot[SlotIndexBits-1-:BankBits];
        if (read_request_i[vc]) bank_read[front_bank] = read_enable_i;
      end
    end

    for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
      lny_ram #(
          .Depth(BankFlits),
          .Width($bits(stored_t))
      ) u_ram (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .write_enable_i (arrive && (write_bank == bank_t'(bank))),
          .write_address_i(arrive_slot[BankAddrBits-1:0]),
          .write_data_i   (arrive_store),
          .read_enable_i  (bank_read[bank]),
          .read_address_i (read_slot_i[BankAddrBits-1:0]),
          .read_data_o    (bank_data[bank])
      );
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_bank_q <= '0;
      end else if (read_enable_i) begin
        read_bank_q <= read_bank;
      end
    end

    assign read_data_o = bank_data[read_bank_q];

    if (Banks * BankFlits != BufferFlits || (1 << BankBits) != Banks) begin : g_bad_banks
      $error("lny_in_buffer: %0d slots do not split into banks of %0d", BufferFlits, BankFlits);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) read_enable_i |-> bank_read[read_bank])
    else
      $error("lny_in_buffer %0d: picked slot %0d in a bank that is not read", InPort, read_slot_i);
  end

  // Queues after the pending pop
  assign moving = pop_i ? pop_vc_i : '0;

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_view
    assign held[vc] = count_q[vc] - count_t'(moving[vc]);
    assign present[vc] = moving[vc] ? filled_q[vc][Positions:1] : filled_q[vc][Positions-1:0];
  end

  // Pending pop: the slot it frees and the entry that moves up to third
  always_comb begin
    release_slot = '0;
    deep_tail    = '0;
    for (int vc = 0; vc < VcCount; vc++) begin
      release_slot |= pop_vc_i[vc] ? position_q[vc][0].slot : slot_t'(0);
      deep_tail |= pop_vc_i[vc] ? position_q[vc][2].slot : slot_t'(0);
    end
  end

  assign release_any = pop_i;
  assign deep_slot = next_q[deep_tail];
  assign deep_entry = '{
          slot: deep_slot,
          first: first_q[deep_slot],
          last: last_q[deep_slot],
          meta: meta_q[deep_slot]
      };

  // Free list
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < BufferFlits; slot++) begin
        free_slots_q[slot] <= slot_t'(slot);
      end
      free_read_q  <= '0;
      free_write_q <= '0;
      free_count_q <= FullCount;
    end else begin
      if (release_any) begin
        free_slots_q[free_write_q] <= release_slot;
        free_write_q <= free_write_q + 1'b1;
      end
      if (arrive) begin
        free_read_q <= free_read_q + 1'b1;
      end
      if (release_any && !arrive) begin
        free_count_q <= free_count_q + 1'b1;
      end else if (arrive && !release_any) begin
        free_count_q <= free_count_q - 1'b1;
      end
    end
  end

  // Slot arrays
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < BufferFlits; slot++) begin
        next_q[slot] <= '0;
        meta_q[slot] <= '0;
      end
      first_q <= '0;
      last_q  <= '0;
    end else if (arrive) begin
      first_q[arrive_slot] <= arrive_first;
      last_q[arrive_slot]  <= arrive_last;
      meta_q[arrive_slot]  <= arrive_meta_i;
      for (int vc = 0; vc < VcCount; vc++) begin
        if (arrived[vc] && (count_q[vc] != '0)) next_q[back_q[vc]] <= arrive_slot;
      end
    end
  end

  // Queues. The arriving flit is written into every empty position whether
  // it arrives or not, which keeps the arrival decode off these flops, and
  // the count tells which entries hold flits. filled_q[k] is count_q > k.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      filled_q   <= '0;
      position_q <= '0;
      back_q     <= '0;
      open_q     <= '0;
    end else begin
      for (int vc = 0; vc < VcCount; vc++) begin
        entry_t [Positions-1:0] moved;
        count_t                 count;
        moved = position_q[vc];
        if (moving[vc]) begin
          moved[0] = position_q[vc][1];
          moved[1] = position_q[vc][2];
          moved[2] = deep_entry;
        end
        for (int position = 0; position < Positions; position++) begin
          if (!present[vc][position]) moved[position] = arrive_entry;
        end
        position_q[vc] <= moved;

        count = held[vc] + count_t'(arrived[vc]);
        count_q[vc] <= count;
        for (int position = 0; position <= Positions; position++) begin
          filled_q[vc][position] <= count > count_t'(position);
        end

        if (arrived[vc]) begin
          back_q[vc] <= arrive_slot;
          if (!vc_is_sched(vc_t'(vc))) begin
            open_q[vc] <= !arrive_last && (arrive_first || open_q[vc]);
          end
        end
      end
    end
  end

  assign held_o   = held;
  assign filled_o = filled_q;
  assign entry_o  = position_q;
  assign open_o   = open_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_enable_i == (read_request_i != '0))
  else $error("lny_in_buffer %0d: pick and requests disagree", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> (free_count_q != '0))
  else $error("lny_in_buffer %0d: flit arrived with no free slot", InPort);

  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> (int'(arrive_vc) < VcCount))
  else $error("lny_in_buffer %0d: flit on VC %0d", InPort, arrive_vc);

  assert property (@(posedge clk_i) disable iff (!rst_ni) (arrive && !vc_is_sched(
      arrive_vc
  )) |-> (in_flit_i.head || open_q[arrive_vc]))
  else $error("lny_in_buffer %0d: body flit outside a packet on VC %0d", InPort, arrive_vc);

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_check_vc

    assert property (@(posedge clk_i) disable iff (!rst_ni) moving[vc] |-> (count_q[vc] != '0))
    else $error("lny_in_buffer %0d: pending pop of empty VC %0d", InPort, vc);

    for (genvar position = 0; position <= Positions; position++) begin : g_filled
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          filled_q[vc][position] == (count_q[vc] > count_t'(position)))
      else $error("lny_in_buffer %0d: fill flag %0d of VC %0d is wrong", InPort, position, vc);
    end

    // The entry flops must match the slot arrays they copy
    for (genvar position = 0; position < Positions; position++) begin : g_position
      assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q[vc] > count_t'(position))
          |-> ((position_q[vc][position].meta == meta_q[position_q[vc][position].slot]) &&
          (position_q[vc][position].first == first_q[position_q[vc][position].slot]) &&
          (position_q[vc][position].last == last_q[position_q[vc][position].slot])))
      else
        $error(
            "lny_in_buffer %0d: entry %0d of VC %0d differs from its slot", InPort, position, vc
        );

      if (position > 0) begin : g_link
        assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q[vc] > count_t'(position))
            |-> (position_q[vc][position].slot == next_q[position_q[vc][position-1].slot]))
        else $error("lny_in_buffer %0d: entry %0d of VC %0d is not linked", InPort, position, vc);
      end
    end
  end

`ifndef SYNTHESIS
  // Free list model: every slot is either free or held by one VC
  logic [BufferFlits-1:0] slot_used_q;
  int                     held_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q <= '0;
    end else begin
      if (release_any) slot_used_q[release_slot] <= 1'b0;
      if (arrive) slot_used_q[arrive_slot] <= 1'b1;
    end
  end

  always_comb begin
    held_total = int'(free_count_q);
    for (int vc = 0; vc < VcCount; vc++) held_total += int'(count_q[vc]);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) held_total == BufferFlits)
  else
    $error("lny_in_buffer %0d: free %0d plus held slots is %0d", InPort, free_count_q, held_total);

  assert property (@(posedge clk_i) disable iff (!rst_ni) arrive |-> !slot_used_q[arrive_slot])
  else $error("lny_in_buffer %0d: slot %0d handed out twice", InPort, arrive_slot);

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_any |-> slot_used_q[release_slot])
  else $error("lny_in_buffer %0d: freed slot %0d was not held", InPort, release_slot);
`endif

endmodule
