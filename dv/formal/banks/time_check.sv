// Epoch and commit properties of lny_time

module time_check
  import lny_pkg::*;
(
    input logic                clk_i,
    input logic                rst_ni,
    input reg_req_t            reg_req_i,
    input reg_rsp_t            reg_rsp_o,
    input logic [TimeBits-1:0] time_q,
    input logic                any_load,
    input logic                epoch_q,
    input logic                commit_o,
    input logic                armed_q,
    input logic                locked_q,
    input logic [TimeBits-1:0] commit_time_q,
    input logic [TimeBits-1:0] commit_last,
    input logic [TimeBits/2-1:0] time_low_q,
    input logic                low_full_q
);

  localparam int HalfBits = TimeBits / 2;
  localparam reg_addr_t EpochAddress = RegTimeBase + reg_addr_t'(9);

  // An EPOCH write as the bus presents it, taken before the first arm only
  logic epoch_access;

  assign epoch_access = reg_req_i.valid && reg_req_i.write && !reg_rsp_o.ready &&
      reg_req_i.addr == EpochAddress;

  // Last cycle's view
  logic                started_q;
  logic                epoch_past_q;
  logic                armed_past_q;
  logic                locked_past_q;
  logic                load_past_q;
  logic                epoch_access_past_q;
  logic [TimeBits-1:0] time_past_q;
  logic [TimeBits-1:0] commit_time_past_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q           <= 1'b0;
      epoch_past_q        <= 1'b0;
      armed_past_q        <= 1'b0;
      locked_past_q       <= 1'b0;
      load_past_q         <= 1'b0;
      epoch_access_past_q <= 1'b0;
      time_past_q         <= '0;
      commit_time_past_q  <= '0;
    end else begin
      started_q           <= 1'b1;
      epoch_past_q        <= epoch_q;
      armed_past_q        <= armed_q;
      locked_past_q       <= locked_q;
      load_past_q         <= any_load;
      epoch_access_past_q <= epoch_access;
      time_past_q         <= time_q;
      commit_time_past_q  <= commit_time_q;
    end
  end

  // The epoch moves only as the time steps from T - 1 to T under an armed
  // commit, or on an EPOCH write before the first arm, and such a step
  // always moves it and raises commit_o
  logic reached;
  logic flip_only_at_commit;
  logic flip_at_commit;

  assign reached = started_q && armed_past_q && !load_past_q && time_q == commit_time_q &&
      time_past_q + 1'b1 == time_q;
  assign flip_only_at_commit = epoch_q == epoch_past_q || reached ||
      (epoch_access_past_q && !locked_past_q);
  assign flip_at_commit = !reached || (epoch_q != epoch_past_q && commit_o);

  // Helpers: T holds still while armed, T - 1 follows it a cycle later,
  // and the carry flag of the time's low half is right
  logic helpers_ok;

  assign helpers_ok = (low_full_q == (time_low_q == '1)) &&
      (!armed_q || commit_time_q == commit_time_past_q) &&
      (!started_q || commit_last == commit_time_past_q - 1'b1) &&
      (!armed_q || locked_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (flip_only_at_commit);
      assert (flip_at_commit);
      assert (helpers_ok);
    end
  end

  // Reach: a commit taking effect
  always_comb begin
    if (rst_ni) cover (reached);
  end
`else
  cover property (@(posedge clk_i) disable iff (!rst_ni) reached);

  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_only_at_commit)
  else $error("time_check: epoch changed away from the commit time");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flip_at_commit)
  else $error("time_check: armed commit did not take effect at its time");

  assert property (@(posedge clk_i) disable iff (!rst_ni) helpers_ok)
  else $error("time_check: commit time or time carry inconsistent");
`endif

endmodule
