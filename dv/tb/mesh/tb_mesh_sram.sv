// Tile SRAM behind the NI's AXI4 manager port

module tb_mesh_sram
  import lny_pkg::*;
  import tb_mesh_pkg::*;
  import tb_mesh_agent_pkg::*;
(
    input  int       tile_i,
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  sram_agent agent;
  axi_req_t  seen_req;
  axi_rsp_t  agent_rsp;
  bit        hold_reads;

  // A test can hold read data: the model sees R not taken and the NI sees
  // no R. The hold is set and cleared between bursts.
  always_comb begin
    hold_reads = sram_hold_reads.exists(tile_i);
    seen_req   = req_i;
    rsp_o      = agent_rsp;
    if (hold_reads) begin
      seen_req.r_ready = 1'b0;
      rsp_o.r_valid    = 1'b0;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (agent == null) agent = new(tile_i);
    agent_rsp <= agent.step(rst_ni, seen_req, agent_rsp);
  end

  // Requests the SRAM has taken
  always @(posedge clk_i) begin
    if (rst_ni && req_i.ar_valid && rsp_o.ar_ready) sram_reads_taken[tile_i]++;
    if (rst_ni && req_i.aw_valid && rsp_o.aw_ready) sram_writes_taken[tile_i]++;
  end

  always @(posedge clk_i) if (agent != null) agent.trace(rst_ni, seen_req, agent_rsp);

endmodule
