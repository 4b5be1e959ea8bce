// Slot tables, slot counters and the scheduled bypass decision
//
// Each output has a slot table per bank, and a counter per table that runs
// two cycles ahead of the time so the owner of the next cycle's slot is
// registered before the early-arrival flits are seen. From the early flits
// we register a claim per output, and in the arrival cycle the claim becomes
// a bypass when the output has a bypass credit, its TX is ready and no older
// flit of the same input waits in lny_in. Counters are started by a
// bit-serial remainder unit on a time load and on a length write.

module lny_tdm
  import lny_pkg::*;
#(
    parameter  type flit_t     = lny_pkg::flit_t,
    parameter  type reg_req_t  = lny_pkg::reg_req_t,
    parameter  type reg_rsp_t  = lny_pkg::reg_rsp_t,
    localparam int  Banks      = 2,
    localparam int  EntryBits  = 3,
    localparam int  LengthBits = SlotBits + 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Time base
    input logic [TimeBits-1:0] time_i,
    input logic                time_valid_i,
    input logic                time_load_i,
    input logic                epoch_i,
    input logic [   Banks-1:0] bank_live_i,
    input logic [   Banks-1:0] bank_released_i,

    // Arrivals one cycle ahead
    input logic  [PortCount-1:0] early_valid_i,
    input flit_t [PortCount-1:0] early_flit_i,

    // Arrivals at the input boundary and output state
    input logic    [PortCount-1:0] arrive_valid_i,
    input logic    [PortCount-1:0] waiting_i,
    input logic    [PortCount-1:0] next_empty_i,
    input logic    [PortCount-1:0] next_single_i,
    input logic    [PortCount-1:0] sched_grant_i,
    input logic    [PortCount-1:0] out_ready_i,
    input logic    [MeshPorts-1:0] dead_i,
    input occupancy_t              reservation_i,
    input credit_t [PortCount-1:0] credit_in_i,
    input logic    [MeshPorts-1:0] reload_i,

    // Allocator masks and the bypass in the arrival cycle
    output logic  [PortCount-1:0] mask_in_o,
    output logic  [PortCount-1:0] mask_out_o,
    output logic  [PortCount-1:0] bypass_in_o,
    output logic  [PortCount-1:0] bypass_out_o,
    output port_e [PortCount-1:0] bypass_from_o,
    output logic  [PortCount-1:0] credit_hold_o,

    output log_event_t [PortCount-1:0] event_o,

    // Scheduled flit counts from the NI
    input logic sched_injected_i,
    input logic sched_late_i,
    input logic sched_delivered_i,

    input  reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o
);

  // The counter shows the index of two cycles ahead, and the start value is
  // taken for the cycle in which the counter becomes ready plus those two.
  // The remainder units start two cycles after the request, because the
  // lead is added to the registered time in two halves. They reduce the
  // shared time plus lead, and the offset comes off the remainder, which is
  // the same modulo the length because the offset is below it.
  localparam int HalfBits = TimeBits / 2;
  localparam logic [HalfBits-1:0] StartLead = 70;
  localparam logic [EntryBits-1:0] EntryNone = '1;
  localparam occupancy_t EjectLimit = occupancy_t'(NiEjectDepth);
  localparam occupancy_t AllocReserve = occupancy_t'(CFG.reserved_flits);

  typedef logic [EntryBits-1:0] entry_t;
  typedef logic [LengthBits-1:0] length_t;

  // Registers
  length_t    [    Banks-1:0][PortCount-1:0]                 length;
  length_t    [    Banks-1:0][PortCount-1:0]                 offset;
  logic       [    Banks-1:0][PortCount-1:0]                 length_write;
  logic                                                      table_read_bank;
  port_e                                                     table_read_port;
  logic       [ SlotBits-1:0]                                table_read_entry;
  entry_t                                                    table_rdata;
  logic                                                      table_write;
  logic                                                      table_write_bank;
  port_e                                                     table_write_port;
  logic       [ SlotBits-1:0]                                table_write_entry;
  entry_t                                                    table_wdata;
  logic                                                      check_start;
  logic                                                      check_bank;
  logic       [          5:0]                                check_window;
  logic                                                      check_busy;
  logic                                                      check_done;
  logic       [MeshPorts-1:0]                                check_fail;
  logic       [MeshPorts-1:0][          7:0]                 check_peak;
  logic       [MeshPorts-1:0][ SlotBits-1:0]                 check_add;
  logic       [MeshPorts-1:0][ SlotBits-1:0]                 check_drop;
  logic       [MeshPorts-1:0]                                check_add_owned;
  logic       [MeshPorts-1:0]                                check_drop_owned;
  length_t    [MeshPorts-1:0]                                check_length;

  // Tables and counters
  entry_t                                                    tables_q        [Banks][PortCount][SlotEntries];
  logic                                                      time_valid_q;
  logic       [ TimeBits-1:0]                                time_q;
  logic       [   HalfBits:0]                                lead_low_q;
  logic       [ HalfBits-1:0]                                lead_high_q;
  logic       [ TimeBits-1:0]                                start_value;
  logic                                                      time_start;
  logic       [    Banks-1:0][PortCount-1:0]                 start;
  logic       [    Banks-1:0][PortCount-1:0]                 start_q;
  logic       [    Banks-1:0][PortCount-1:0]                 begin_q;
  logic       [    Banks-1:0][PortCount-1:0]                 ready_q;
  logic       [    Banks-1:0][PortCount-1:0][ SlotBits-1:0]  counter_q;
  entry_t     [    Banks-1:0][PortCount-1:0]                 owner_q;
  logic       [    Banks-1:0][PortCount-1:0]                 owner_ready_q;

  // Claims
  head_base_t [PortCount-1:0]                                early_head;
  logic       [PortCount-1:0]                                early_sched;
  logic       [PortCount-1:0][PortCount-1:0]                 want;
  logic       [PortCount-1:0]                                claim;
  port_e      [PortCount-1:0]                                claim_from;
  logic       [PortCount-1:0]                                claim_q;
  port_e      [PortCount-1:0]                                claim_from_q;
  logic       [PortCount-1:0]                                arrived_q;
  logic       [PortCount-1:0]                                late_q;
  logic       [PortCount-1:0]                                released_q;
  head_base_t [PortCount-1:0]                                head_q;

  // Bypass credits
  occupancy_t                                                bypass_limit;
  occupancy_t [PortCount-1:0]                                count_q;
  occupancy_t [PortCount-1:0]                                count_next;
  logic       [PortCount-1:0]                                credit_ok_next;
  logic       [PortCount-1:0]                                credit_ok_q;
  logic       [PortCount-1:0][PortCount-1:0]                 claim_onehot;
  logic       [PortCount-1:0][PortCount-1:0]                 claim_onehot_q;
  logic       [PortCount-1:0]                                claim_empty_q;
  logic       [PortCount-1:0]                                claim_single_q;
  logic       [PortCount-1:0]                                sched_grant_q;
  logic       [PortCount-1:0]                                drained;
  logic       [PortCount-1:0]                                claimed;
  logic       [PortCount-1:0]                                go;
  logic       [PortCount-1:0]                                hold;
  logic       [PortCount-1:0]                                demote;
  log_event_t [PortCount-1:0]                                event_q;

  lny_tdm_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .reg_req_i          (reg_req_i),
      .reg_rsp_o          (reg_rsp_o),
      .bank_live_i        (bank_live_i),
      .length_o           (length),
      .offset_o           (offset),
      .length_write_o     (length_write),
      .ready_i            (ready_q),
      .table_read_bank_o  (table_read_bank),
      .table_read_port_o  (table_read_port),
      .table_read_entry_o (table_read_entry),
      .table_rdata_i      (table_rdata),
      .table_write_o      (table_write),
      .table_write_bank_o (table_write_bank),
      .table_write_port_o (table_write_port),
      .table_write_entry_o(table_write_entry),
      .table_wdata_o      (table_wdata),
      .check_start_o      (check_start),
      .check_bank_o       (check_bank),
      .check_window_o     (check_window),
      .check_busy_i       (check_busy),
      .check_done_i       (check_done),
      .check_fail_i       (check_fail),
      .check_peak_i       (check_peak),
      .injected_i         (sched_injected_i),
      .late_i             (sched_late_i),
      .delivered_i        (sched_delivered_i)
  );

  // Table writes and register reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int port = 0; port < PortCount; port++) begin
          for (int entry = 0; entry < SlotEntries; entry++) begin
            tables_q[bank][port][entry] <= EntryNone;
          end
        end
      end
    end else if (table_write && int'(table_write_port) < PortCount) begin
      tables_q[table_write_bank][table_write_port][table_write_entry] <= table_wdata;
    end
  end

  // A register read of an unused port field gives none
  always_comb begin
    table_rdata = EntryNone;
    for (int port = 0; port < PortCount; port++) begin
      if (table_read_port == port_e'(port)) begin
        table_rdata = tables_q[table_read_bank][port][table_read_entry];
      end
    end
  end

  // Counter starts: time loaded, time becoming valid, or a length write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_valid_q <= 1'b0;
      time_q       <= '0;
      lead_low_q   <= '0;
      lead_high_q  <= '0;
    end else begin
      time_valid_q <= time_valid_i;
      time_q       <= time_i;
      lead_low_q   <= {1'b0, time_q[HalfBits-1:0]} + {1'b0, StartLead};
      lead_high_q  <= time_q[TimeBits-1:HalfBits];
    end
  end

  assign time_start = time_valid_i && (time_load_i || !time_valid_q);
  assign start_value = {lead_high_q + HalfBits'(lead_low_q[HalfBits]), lead_low_q[HalfBits-1:0]};

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    for (genvar port = 0; port < PortCount; port++) begin : g_port
      logic                done;
      logic [LengthBits-1:0] remainder;
      logic [SlotBits-1:0] last_index;
      // The index is below the length, so its top bit is always clear
      /* verilator lint_off UNUSEDSIGNAL */
      logic [LengthBits-1:0] first_index;
      /* verilator lint_on UNUSEDSIGNAL */

      assign start[bank][port] = time_start || (time_valid_i && length_write[bank][port]);
      assign last_index = SlotBits'(length[bank][port] - 1'b1);
      assign first_index = (remainder >= offset[bank][port]) ?
          remainder - offset[bank][port] : remainder + length[bank][port] - offset[bank][port];

      lny_tdm_rem #(
          .ValueBits(TimeBits),
          .RemBits  (LengthBits)
      ) u_rem (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .start_i    (begin_q[bank][port]),
          .value_i    (start_value),
          .divisor_i  (length[bank][port]),
          .busy_o     (),
          .done_o     (done),
          .remainder_o(remainder)
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          start_q[bank][port]       <= 1'b0;
          begin_q[bank][port]       <= 1'b0;
          ready_q[bank][port]       <= 1'b0;
          counter_q[bank][port]     <= '0;
          owner_q[bank][port]       <= EntryNone;
          owner_ready_q[bank][port] <= 1'b0;
        end else begin
          start_q[bank][port] <= start[bank][port];
          begin_q[bank][port] <= start_q[bank][port];

          if (!time_valid_i || start[bank][port] || start_q[bank][port] || begin_q[bank][port]) begin
            ready_q[bank][port] <= 1'b0;
          end else if (done) begin
            ready_q[bank][port] <= 1'b1;
          end

          if (done && !start[bank][port] && !start_q[bank][port] && !begin_q[bank][port]) begin
            counter_q[bank][port] <= first_index[SlotBits-1:0];
          end else if (counter_q[bank][port] >= last_index) begin
            counter_q[bank][port] <= '0;
          end else begin
            counter_q[bank][port] <= counter_q[bank][port] + 1'b1;
          end

          owner_q[bank][port] <= tables_q[bank][port][counter_q[bank][port]];
          owner_ready_q[bank][port] <= ready_q[bank][port] && time_valid_i && !start[bank][port];
        end
      end
    end
  end

  // Claims from the early flits, one per output. Two claims on one output
  // name different banks, and the old epoch wins. Whether an input may
  // claim an output is worked out for both banks and every output from
  // flops, so that the route of an injected head, which comes late from the
  // own-table lookup, only selects among the answers.
  for (genvar port = 0; port < PortCount; port++) begin : g_want
    localparam entry_t SelfEntry = EntryBits'(port);

    port_e                           primary;
    logic                            epoch;
    logic                            eligible;
    logic  [Banks-1:0][PortCount-1:0] owned;

    assign early_head[port] = head_base_t'(early_flit_i[port].data[HeadBaseBits-1:0]);
    assign early_sched[port] = early_valid_i[port] && vc_is_sched(early_flit_i[port].vc);
    assign primary = early_head[port].route.primary;
    assign epoch = early_head[port].epoch;
    assign eligible = early_sched[port] && !early_flit_i[port].tail && !bank_released_i[epoch];

    for (genvar bank = 0; bank < Banks; bank++) begin : g_owned
      for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_out
        logic live;

        if (out_port < MeshPorts) begin : g_mesh
          assign live = !dead_i[out_port];
        end else begin : g_local
          assign live = 1'b1;
        end

        assign owned[bank][out_port] = (out_port != port) && live && owner_ready_q[bank][out_port] &&
            !start[bank][out_port] && (owner_q[bank][out_port] == SelfEntry);
      end
    end

    for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_want_out
      assign want[port][out_port] = eligible && (primary == port_e'(out_port)) &&
          owned[epoch][out_port];
    end
  end

  always_comb begin
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      logic old_claim;
      old_claim = 1'b0;
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        if (want[in_port][out_port] && early_head[in_port].epoch != epoch_i) begin
          old_claim = 1'b1;
        end
      end
      claim[out_port]      = 1'b0;
      claim_from[out_port] = PORT_N;
      for (int in_port = PortCount - 1; in_port >= 0; in_port--) begin
        if (want[in_port][out_port] && (!old_claim || early_head[in_port].epoch != epoch_i)) begin
          claim[out_port]      = 1'b1;
          claim_from[out_port] = port_e'(in_port);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q      <= '0;
      claim_from_q <= '{default: PORT_N};
      arrived_q    <= '0;
      late_q       <= '0;
      released_q   <= '0;
      head_q       <= '0;
    end else begin
      claim_q      <= claim;
      claim_from_q <= claim_from;
      arrived_q    <= early_sched;
      for (int port = 0; port < PortCount; port++) begin
        late_q[port]     <= early_flit_i[port].tail;
        released_q[port] <= bank_released_i[early_head[port].epoch];
        if (early_sched[port]) head_q[port] <= early_head[port];
      end
    end
  end

  // Allocator masks come from flops, so the output mask also holds a cycle
  // in which the TX turns out not ready. The allocator gives that output no
  // grant then anyway. The bypass itself also needs the TX and the flit.
  // A claim from an input whose scheduled VC holds a flit not yet granted
  // is dropped, masks included, because the bypass would overtake that flit
  // and the flit may be granted in this cycle.
  assign bypass_limit = (reservation_i > AllocReserve) ? reservation_i - AllocReserve : '0;

  // The waiting test is registered a cycle ahead for both outcomes of the
  // claiming input's scheduled grant in that cycle, and the registered grant
  // only selects. The masks then stay off the queue counts, which follow the
  // late pop.
  for (genvar port = 0; port < PortCount; port++) begin : g_claim_onehot
    for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_in
      assign claim_onehot[port][in_port] = claim_from[port] == port_e'(in_port);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_onehot_q <= '0;
      claim_empty_q  <= '0;
      claim_single_q <= '0;
      sched_grant_q  <= '0;
    end else begin
      claim_onehot_q <= claim_onehot;
      sched_grant_q  <= sched_grant_i;
      for (int port = 0; port < PortCount; port++) begin
        claim_empty_q[port] <= claim[port] && credit_ok_next[port] &&
            ((claim_onehot[port] & next_empty_i) != '0);
        claim_single_q[port] <= claim[port] && credit_ok_next[port] &&
            ((claim_onehot[port] & next_single_i) != '0);
      end
    end
  end

  for (genvar port = 0; port < PortCount; port++) begin : g_go
    assign drained[port] = (claim_onehot_q[port] & sched_grant_q) != '0;
    assign claimed[port] = drained[port] ? claim_single_q[port] : claim_empty_q[port];
    assign go[port] = claimed[port] && out_ready_i[port] &&
        ((claim_onehot_q[port] & arrive_valid_i) != '0);
    assign hold[port] = credit_in_i[port].valid && vc_is_sched(credit_in_i[port].vc) &&
        (count_q[port] != '0);
  end

  always_comb begin
    mask_in_o   = '0;
    bypass_in_o = '0;
    for (int out_port = 0; out_port < PortCount; out_port++) begin
      if (claimed[out_port]) mask_in_o[claim_from_q[out_port]] = 1'b1;
      if (go[out_port]) bypass_in_o[claim_from_q[out_port]] = 1'b1;
    end
  end

  assign mask_out_o    = claimed;
  assign bypass_out_o  = go;
  assign bypass_from_o = claim_from_q;
  assign credit_hold_o = hold;

  // Bypass flits outstanding per output, and whether one more may go
  always_comb begin
    for (int port = 0; port < PortCount; port++) begin
      count_next[port] = count_q[port];
      if (port < MeshPorts && reload_i[port[1:0]]) begin
        count_next[port] = occupancy_t'(go[port]);
      end else if (go[port] && !hold[port]) begin
        count_next[port] = count_q[port] + 1'b1;
      end else if (hold[port] && !go[port]) begin
        count_next[port] = count_q[port] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      credit_ok_q <= '0;
    end else begin
      count_q     <= count_next;
      credit_ok_q <= credit_ok_next;
    end
  end

  for (genvar port = 0; port < PortCount; port++) begin : g_credit_ok
    assign credit_ok_next[port] = count_next[port] <
        ((port == int'(PORT_L)) ? EjectLimit : bypass_limit);
  end

  // Demotions
  assign demote = arrived_q & arrive_valid_i & ~late_q & ~released_q & ~bypass_in_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      for (int port = 0; port < PortCount; port++) begin
        event_q[port].valid  <= demote[port];
        event_q[port].reason <= EVENT_DEMOTION;
        event_q[port].port   <= port_e'(port);
        event_q[port].vc     <= VcSched;
        event_q[port].head   <= head_q[port];
      end
    end
  end

  assign event_o = event_q;

  // Reservation check over the mesh tables of one bank
  for (genvar port = 0; port < MeshPorts; port++) begin : g_check_read
    assign check_length[port] = length[check_bank][port];
    assign check_add_owned[port] = tables_q[check_bank][port][check_add[port]] != EntryNone;
    assign check_drop_owned[port] = tables_q[check_bank][port][check_drop[port]] != EntryNone;
  end

  lny_tdm_check u_check (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (check_start),
      .window_i    (check_window),
      .limit_i     (bypass_limit),
      .length_i    (check_length),
      .add_entry_o (check_add),
      .drop_entry_o(check_drop),
      .add_owned_i (check_add_owned),
      .drop_owned_i(check_drop_owned),
      .busy_o      (check_busy),
      .done_o      (check_done),
      .fail_o      (check_fail),
      .peak_o      (check_peak)
  );

  // Assertions
  for (genvar port = 0; port < PortCount; port++) begin : g_assert
    logic [PortCount-1:0] taken_by;

    for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_out
      assign taken_by[out_port] = go[out_port] && claim_from_q[out_port] == port_e'(port);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(taken_by))
    else $error("lny_tdm: input %0d bypassed to two outputs", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        int'(claim_from_q[port]) < PortCount && $onehot0(claim_onehot_q[port]) &&
        (claimed[port] -> claim_onehot_q[port] == PortCount'(1'b1) << claim_from_q[port]))
    else $error("lny_tdm: claiming input of output %0d out of range or not one-hot", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni) go[port] |-> arrived_q[claim_from_q[port]])
    else $error("lny_tdm: bypass on output %0d without an early arrival", port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        claimed[port] == (claim_q[port] && credit_ok_q[port] && !waiting_i[claim_from_q[port]]))
    else $error("lny_tdm: registered claim of output %0d differs from the waiting test", port);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q[PORT_L] <= EjectLimit)
  else $error("lny_tdm: more bypass flits at the NI than its buffer holds");

endmodule
