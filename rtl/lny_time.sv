// Tile time base, epoch and table-bank commit
//
// The 64-bit time steps by one every cycle and is loaded by the sync flood
// (lny_time_sync) or by software. A commit armed for time T flips the epoch
// in the cycle in which the time reaches T; the old bank then drains, and is
// released once the drain interval has passed and no head flit of the old
// epoch is left in the router. Head flits are counted per epoch at the
// router's boundaries.

module lny_time
  import lny_pkg::*;
#(
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    output logic          [ TimeBits-1:0]      time_o,
    output logic                               time_valid_o,
    output logic                               time_load_o,
    output logic                               epoch_o,
    output logic                               commit_o,
    output logic          [          1:0]      bank_live_o,
    output logic          [          1:0]      bank_released_o,
    output logic                               old_bank_released_o,
    input  logic          [MeshPorts-1:0]      link_up_i,
    input  logic          [MeshPorts-1:0]      link_trained_i,
    input  clock_offset_t [MeshPorts-1:0]      clock_offset_i,
    input  pad_step_t     [MeshPorts-1:0]      pad_step_i,
    input  logic          [MeshPorts-1:0][4:0] latency_i,
    output logic          [MeshPorts-1:0]      sync_tx_valid_o,
    output sync_msg_t     [MeshPorts-1:0]      sync_tx_msg_o,
    input  logic          [MeshPorts-1:0]      sync_tx_ready_i,
    input  logic          [MeshPorts-1:0]      sync_rx_valid_i,
    input  sync_msg_t     [MeshPorts-1:0]      sync_rx_msg_i,
    output logic          [MeshPorts-1:0][1:0] pad_adjust_o,
    input  logic          [PortCount-1:0]      arrive_valid_i,
    input  logic          [PortCount-1:0]      arrive_epoch_i,
    input  logic          [PortCount-1:0]      leave_valid_i,
    input  logic          [PortCount-1:0]      leave_epoch_i,
    input  logic          [PortCount-1:0]      drop_valid_i,
    input  logic          [PortCount-1:0]      drop_epoch_i,
    input  reg_req_t                           ni_reg_req_i,
    input  reg_rsp_t                           ni_reg_rsp_i,
    input  reg_req_t                           reg_req_i,
    output reg_rsp_t                           reg_rsp_o
);

  localparam int CountStepBits = $clog2(PortCount + 1);
  localparam int HalfBits = TimeBits / 2;
  localparam logic [HalfBits-1:0] LowLastStep = {{(HalfBits - 1) {1'b1}}, 1'b0};
  localparam logic [RegDataBits-1:0] DrainLast = RegDataBits'(1'b1);

  // Time
  logic        [      TimeBits-1:0]                    time_q;
  logic        [      HalfBits-1:0]                    time_low_q;
  logic        [      HalfBits-1:0]                    time_high_q;
  logic                                                low_full_q;
  logic                                                time_valid_q;
  logic                                                time_load_q;
  logic                                                sync_load;
  logic        [      TimeBits-1:0]                    sync_load_value;
  logic                                                sync_adopt;
  logic                                                register_load;
  logic        [      TimeBits-1:0]                    register_load_value;
  logic                                                any_load;
  logic                                                register_load_full;
  logic                                                sync_load_full;

  // Registers and flood
  logic                                                root;
  logic                                                flood;
  logic        [ PhaseFineBits-1:0]                    cut;
  logic signed [ PhaseFineBits-1:0]                    phase;
  logic        [               2:0]                    parent;
  logic        [GenerationBits-1:0]                    generation;
  logic                                                received;
  logic                                                lost;
  logic                                                stepped;
  logic                                                disarm;
  logic                                                epoch_write;
  logic                                                epoch_value;
  logic                                                arm;
  logic        [      TimeBits-1:0]                    commit_last;
  logic        [   RegDataBits-1:0]                    drain;

  // Commit and drain
  logic                                                epoch_q;
  logic                                                commit_q;
  logic                                                locked_q;
  logic                                                armed_q;
  logic                                                draining_q;
  logic                                                released_q;
  logic        [   RegDataBits-1:0]                    drain_left_q;
  logic                                                commit_near;
  logic                                                commit_now;
  logic                                                release_now;
  logic        [               1:0][HeadCountBits-1:0] heads_q;
  logic        [               1:0][CountStepBits-1:0] arrivals;
  logic        [               1:0][CountStepBits-1:0] departures;

  lny_time_regs #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o),
      .ni_reg_req_i (ni_reg_req_i),
      .ni_reg_rsp_i (ni_reg_rsp_i),
      .time_i       (time_q),
      .time_valid_i (time_valid_q),
      .epoch_i      (epoch_q),
      .armed_i      (armed_q),
      .draining_i   (draining_q),
      .released_i   (released_q),
      .locked_i     (locked_q),
      .commit_near_i(commit_near),
      .old_heads_i  (heads_q[!epoch_q] != '0),
      .phase_i      (phase),
      .parent_i     (parent),
      .generation_i (generation),
      .heads_i      (heads_q),
      .received_i   (received),
      .lost_i       (lost),
      .stepped_i    (stepped),
      .root_o       (root),
      .flood_o      (flood),
      .cut_o        (cut),
      .load_o       (register_load),
      .load_value_o (register_load_value),
      .disarm_o     (disarm),
      .epoch_write_o(epoch_write),
      .epoch_value_o(epoch_value),
      .arm_o        (arm),
      .commit_last_o(commit_last),
      .drain_o      (drain)
  );

  lny_time_sync u_sync (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .time_i         (time_q),
      .time_valid_i   (time_valid_q),
      .other_load_i   (register_load),
      .root_i         (root),
      .flood_i        (flood),
      .cut_i          (cut),
      .link_up_i      (link_up_i),
      .link_trained_i (link_trained_i),
      .clock_offset_i (clock_offset_i),
      .pad_step_i     (pad_step_i),
      .latency_i      (latency_i),
      .sync_tx_valid_o(sync_tx_valid_o),
      .sync_tx_msg_o  (sync_tx_msg_o),
      .sync_tx_ready_i(sync_tx_ready_i),
      .sync_rx_valid_i(sync_rx_valid_i),
      .sync_rx_msg_i  (sync_rx_msg_i),
      .pad_adjust_o   (pad_adjust_o),
      .load_o         (sync_load),
      .load_value_o   (sync_load_value),
      .adopt_o        (sync_adopt),
      .phase_o        (phase),
      .parent_o       (parent),
      .generation_o   (generation),
      .received_o     (received),
      .lost_o         (lost),
      .stepped_o      (stepped)
  );

  // Time. A register load wins over a sync load in the same cycle.
  // The count is kept in two halves, and the high half steps on a registered
  // flag that says the low half is all ones, so no carry crosses all 64 bits
  // in one cycle. Every load sets the flag from the value it loads.
  assign any_load = register_load || sync_load;
  assign register_load_full = register_load_value[HalfBits-1:0] == '1;
  assign sync_load_full = sync_load_value[HalfBits-1:0] == '1;
  assign time_q = {time_high_q, time_low_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      time_low_q   <= '0;
      time_high_q  <= '0;
      low_full_q   <= 1'b0;
      time_valid_q <= 1'b0;
      time_load_q  <= 1'b0;
    end else begin
      time_load_q <= any_load;
      if (register_load) begin
        time_low_q  <= register_load_value[HalfBits-1:0];
        time_high_q <= register_load_value[TimeBits-1:HalfBits];
        low_full_q  <= register_load_full;
      end else if (sync_load) begin
        time_low_q  <= sync_load_value[HalfBits-1:0];
        time_high_q <= sync_load_value[TimeBits-1:HalfBits];
        low_full_q  <= sync_load_full;
      end else begin
        time_low_q <= time_low_q + 1'b1;
        if (low_full_q) time_high_q <= time_high_q + 1'b1;
        low_full_q <= time_low_q == LowLastStep;
      end
      if (register_load || sync_adopt || flood) time_valid_q <= 1'b1;
    end
  end

  // Commit at T: compared with T - 1 so the epoch flips on the edge into T
  assign commit_near = time_q == commit_last;
  assign commit_now  = armed_q && !any_load && commit_near;

  // Old-epoch heads in the router
  always_comb begin
    for (int epoch = 0; epoch < 2; epoch++) begin
      arrivals[epoch]   = '0;
      departures[epoch] = '0;
      for (int port = 0; port < PortCount; port++) begin
        if (arrive_valid_i[port] && arrive_epoch_i[port] == epoch[0]) begin
          arrivals[epoch] = arrivals[epoch] + 1'b1;
        end
        if (leave_valid_i[port] && leave_epoch_i[port] == epoch[0]) begin
          departures[epoch] = departures[epoch] + 1'b1;
        end
        if (drop_valid_i[port] && drop_epoch_i[port] == epoch[0]) begin
          departures[epoch] = departures[epoch] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      heads_q <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        heads_q[epoch] <= heads_q[epoch] + HeadCountBits'(arrivals[epoch]) -
            HeadCountBits'(departures[epoch]);
      end
    end
  end

  // Release needs the interval, an empty router and no arrival this cycle
  assign release_now = draining_q && (drain_left_q <= DrainLast) &&
      (heads_q[!epoch_q] == '0) && (arrivals[!epoch_q] == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q      <= 1'b0;
      commit_q     <= 1'b0;
      locked_q     <= 1'b0;
      armed_q      <= 1'b0;
      draining_q   <= 1'b0;
      released_q   <= 1'b0;
      drain_left_q <= '0;
    end else begin
      commit_q <= commit_now;
      if (drain_left_q != '0) drain_left_q <= drain_left_q - 1'b1;

      if (commit_now) begin
        epoch_q      <= !epoch_q;
        armed_q      <= 1'b0;
        draining_q   <= 1'b1;
        released_q   <= 1'b0;
        drain_left_q <= drain;
      end else if (release_now) begin
        draining_q <= 1'b0;
        released_q <= 1'b1;
      end

      if (arm) begin
        armed_q  <= 1'b1;
        locked_q <= 1'b1;
      end
      if (disarm) armed_q <= 1'b0;
      if (epoch_write) epoch_q <= epoch_value;
    end
  end

  // Outputs
  assign time_o              = time_q;
  assign time_valid_o        = time_valid_q;
  assign time_load_o         = time_load_q;
  assign epoch_o             = epoch_q;
  assign commit_o            = commit_q;
  assign old_bank_released_o = !draining_q;

  always_comb begin
    bank_live_o               = '0;
    bank_released_o           = '0;
    bank_live_o[epoch_q]      = locked_q;
    bank_live_o[!epoch_q]     = armed_q || draining_q;
    bank_released_o[!epoch_q] = released_q;
  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) low_full_q == (time_low_q == '1))
  else $error("lny_time: carry flag does not match the low half");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !any_load |=> time_q == $past(
      time_q
  ) + 1'b1)
  else $error("lny_time: time did not step by one");

  assert property (@(posedge clk_i) disable iff (!rst_ni) register_load |=> time_q == $past(
      register_load_value
  ))
  else $error("lny_time: register load lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) sync_load && !register_load |=>
      time_q == $past(
      sync_load_value
  ))
  else $error("lny_time: sync load lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(arm && (armed_q || draining_q)))
  else $error("lny_time: commit armed over an armed commit or a drain");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(armed_q && draining_q))
  else $error("lny_time: armed while the old bank drains");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(epoch_write && locked_q))
  else $error("lny_time: epoch written after a commit was armed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) commit_now |=> commit_o && time_o == $past(
      time_q
  ) + 1'b1)
  else $error("lny_time: commit off its time");

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_count_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        HeadCountBits'(departures[epoch]) <= heads_q[epoch] + HeadCountBits'(arrivals[epoch]))
    else $error("lny_time: head count below zero");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(bank_live_o[0] && bank_released_o[0]) ||
      armed_q)
  else $error("lny_time: bank live and released outside an arm");

endmodule
