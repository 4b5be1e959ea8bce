// AXI4 manager and scheduled-stream sender standing in for one tile's core

module tb_mesh_core
  import lny_pkg::*;
  import tb_mesh_pkg::*;
  import tb_mesh_agent_pkg::*;
(
    input  int                  tile_i,
    input  logic                clk_i,
    input  logic                rst_ni,
    output axi_req_t            req_o,
    input  axi_rsp_t            rsp_i,
    input  logic [TimeBits-1:0] time_i,
    output logic                sched_tx_valid_o,
    output sched_tx_t           sched_tx_o,
    input  logic                sched_tx_ready_i
);

  core_agent   agent;
  sched_sender sender;

  always @(posedge clk_i or negedge rst_ni) begin
    if (agent == null) agent = new(tile_i);
    req_o <= agent.step(rst_ni, req_o, rsp_i);
  end

  always @(posedge clk_i) if (agent != null) agent.trace(rst_ni, req_o, rsp_i);

  initial begin
    sched_tx_valid_o = 1'b0;
    sched_tx_o = '0;
  end

  always @(posedge clk_i) begin
    if (clocks_ready) begin
      if (sender == null) sender = new(tile_i);
      {sched_tx_valid_o, sched_tx_o} <= sender.step(sched_tx_ready_i, time_i,
                                                    {sched_tx_valid_o, sched_tx_o});
    end
  end

endmodule
