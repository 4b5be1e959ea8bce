// Tile SRAM behind the NI's AXI4 manager port

module tb_mesh_sram
  import lny_pkg::*;
  import tb_mesh_agent_pkg::*;
(
    input  int       tile_i,
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  sram_agent agent;

  always @(posedge clk_i or negedge rst_ni) begin
    if (agent == null) agent = new(tile_i);
    rsp_o <= agent.step(rst_ni, req_i, rsp_o);
  end

  always @(posedge clk_i) if (agent != null) agent.trace(rst_ni, req_i, rsp_o);

endmodule
