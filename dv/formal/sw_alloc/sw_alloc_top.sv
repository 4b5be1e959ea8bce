// Proof top: lny_sw_alloc of the small build with free requests, reset first

module sw_alloc_top
  import lny_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input logic      [PortCount-1:0][VcCount-1:0] request_i,
    input logic      [PortCount-1:0]              out_open_i,
    input logic      [PortCount-1:0]              in_block_i,
    input logic      [PortCount-1:0][VcCount-1:0] nonspec_i,
    input logic      [PortCount-1:0][VcCount-1:0] drop_i,
    input logic      [PortCount-1:0][VcCount-1:0] aged_i,
    input port_set_t [PortCount-1:0][VcCount-1:0] port_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Every request names one output, as the route gives it
  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int in_port = 0; in_port < PortCount; in_port++) begin
      for (int vc = 0; vc < VcCount; vc++) begin
        assume (port_i[in_port][vc] != '0 &&
                (port_i[in_port][vc] & (port_i[in_port][vc] - 1'b1)) == '0);
      end
    end
  end

  lny_sw_alloc u_sw_alloc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .request_i   (request_i),
      .out_open_i  (out_open_i),
      .in_block_i  (in_block_i),
      .nonspec_i   (nonspec_i),
      .drop_i      (drop_i),
      .aged_i      (aged_i),
      .port_i      (port_i),
      .pick_valid_o(),
      .pick_o      (),
      .success_o   ()
  );

endmodule
