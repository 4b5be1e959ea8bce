// 5x5 crossbar with registered outputs and a scheduled bypass per output
//
// A scheduled flit on the crossbar has been demoted, so its late mark (the
// tail bit) is set on the way out. A bypass flit takes the output register
// in a cycle that the allocator kept free for it.

module lny_xbar
  import lny_pkg::*;
#(
    parameter type flit_t = lny_pkg::flit_t
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic  [PortCount-1:0] in_valid_i,
    input  port_e [PortCount-1:0] in_port_i,
    input  flit_t [PortCount-1:0] in_flit_i,
    input  logic  [PortCount-1:0] bypass_valid_i,
    input  flit_t [PortCount-1:0] bypass_flit_i,
    output logic  [PortCount-1:0] out_valid_o,
    output flit_t [PortCount-1:0] out_flit_o
);

  logic  [PortCount-1:0][PortCount-1:0] select;
  logic  [PortCount-1:0]                out_valid_q;
  flit_t [PortCount-1:0]                out_flit_q;

  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_output
    flit_t flit;
    logic [$bits(flit_t)-1:0] flit_bits;

    for (genvar in_port = 0; in_port < PortCount; in_port++) begin : g_input
      assign select[out_port][in_port] = in_valid_i[in_port] &&
          (in_port_i[in_port] == port_e'(out_port));
    end

    // AND-OR mux, the select is one-hot
    always_comb begin
      flit_bits = '0;
      for (int in_port = 0; in_port < PortCount; in_port++) begin
        flit_bits |= $bits(flit_t)'(in_flit_i[in_port]) &
            {$bits(flit_t) {select[out_port][in_port]}};
      end
      flit = flit_t'(flit_bits);
      if (vc_is_sched(flit.vc)) flit.tail = 1'b1;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_valid_q[out_port] <= 1'b0;
      end else begin
        out_valid_q[out_port] <= |select[out_port] || bypass_valid_i[out_port];
      end
    end

    always_ff @(posedge clk_i) begin
      if (bypass_valid_i[out_port]) out_flit_q[out_port] <= bypass_flit_i[out_port];
      else if (|select[out_port]) out_flit_q[out_port] <= flit;
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_flit_o  = out_flit_q;

  // Assertions
  for (genvar out_port = 0; out_port < PortCount; out_port++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select[out_port]))
    else $error("lny_xbar: two inputs to output %0d", out_port);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(bypass_valid_i[out_port] && (|select[out_port])))
    else $error("lny_xbar: bypass and crossbar flit on output %0d", out_port);
  end

endmodule
