// Output and VC class choice for the candidate heads of one input
//
// The front and the second head of every VC get their output at once, from
// the port set that the guard left and the previous cycle's credit summary.
// A primary-only head takes its primary port on the escape VC. Any other
// head takes the adaptive port with the highest credit level, falls back to
// the escape VC on its primary port, or else waits on its best port. A
// fall-back is flagged, so the request can hold it for the escape wait.

module lny_in_choice
  import lny_pkg::*;
#(
    localparam int LevelBits  = 4,
    localparam int ClassCount = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // Candidates, with the guard's view of them
    input route_t    [1:0][VcCount-1:0] route_i,
    input port_set_t [1:0][VcCount-1:0] port_set_i,
    input logic      [1:0][VcCount-1:0] primary_alive_i,
    input logic      [1:0][VcCount-1:0] primary_only_i,

    // Previous cycle's output credit summary
    input logic [ClassCount-1:0][PortCount-1:0]                adaptive_free_i,
    input logic [ClassCount-1:0][PortCount-1:0]                escape_free_i,
    input logic [ClassCount-1:0][PortCount-1:0][LevelBits-1:0] level_i,

    output logic      [1:0][VcCount-1:0] escape_o,
    output logic      [1:0][VcCount-1:0] fallback_o,
    output port_set_t [1:0][VcCount-1:0] port_onehot_o,
    output port_e     [1:0][VcCount-1:0] port_o
);

  localparam port_e PortLimit = port_e'(PortCount);

  typedef logic [PortCount-1:0][PortCount-1:0] level_order_t;
  typedef logic [$bits(port_e)-1:0] port_bits_t;

  level_order_t [ClassCount-1:0] level_ge;

  // Level compares between every pair of outputs
  always_comb begin
    for (int class_index = 0; class_index < ClassCount; class_index++) begin
      for (int port = 0; port < PortCount; port++) begin
        for (int other = 0; other < PortCount; other++) begin
          level_ge[class_index][port][other] =
              level_i[class_index][port] >= level_i[class_index][other];
        end
      end
    end
  end

  // Best candidate as a one-hot port: a port whose level is at least every
  // other candidate's. The primary port wins a tie, else the lowest number.
  function automatic port_set_t best_port(port_set_t candidates, port_set_t primary,
                                          level_order_t level_ge_class);
    port_set_t tied;
    for (int port = 0; port < PortCount; port++) begin
      tied[port] = candidates[port];
      for (int other = 0; other < PortCount; other++) begin
        if (candidates[other] && !level_ge_class[port][other]) tied[port] = 1'b0;
      end
    end
    return ((tied & primary) != '0) ? primary : (tied & (~tied + port_set_t'(1)));
  endfunction

  function automatic port_e port_number(port_set_t onehot);
    port_bits_t number;
    number = '0;
    for (int port = 0; port < PortCount; port++) begin
      number |= onehot[port] ? port_bits_t'(port) : '0;
    end
    return port_e'(number);
  endfunction

  // Choice per candidate
  for (genvar position = 0; position < 2; position++) begin : g_position
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_vc
      localparam int Class = int'(vc_class(vc_t'(vc)));

      port_e     primary_port;
      port_set_t primary;
      port_set_t adaptive_ready;
      logic      escape_ready;
      port_set_t chosen;

      assign primary_port = route_i[position][vc].primary;
      assign primary = (primary_port < PortLimit) ? port_set_t'(1) << primary_port : '0;
      assign adaptive_ready = port_set_i[position][vc] & adaptive_free_i[Class];
      assign escape_ready = primary_alive_i[position][vc] &&
          ((primary & escape_free_i[Class]) != '0);

      always_comb begin
        chosen = primary;
        escape_o[position][vc] = 1'b1;
        fallback_o[position][vc] = 1'b0;
        if (!primary_only_i[position][vc]) begin
          if (adaptive_ready != '0) begin
            chosen = best_port(adaptive_ready, primary, level_ge[Class]);
            escape_o[position][vc] = 1'b0;
          end else if (!escape_ready) begin
            chosen = best_port(port_set_i[position][vc], primary, level_ge[Class]);
            escape_o[position][vc] = 1'b0;
          end else begin
            fallback_o[position][vc] = 1'b1;
          end
        end
      end

      assign port_onehot_o[position][vc] = chosen;
      assign port_o[position][vc] = port_number(chosen);
    end
  end

  // Assertions
  for (genvar position = 0; position < 2; position++) begin : g_check_position
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_check_vc
      assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(port_onehot_o[position][vc]))
      else $error("lny_in_choice: candidate %0d of VC %0d has more than one output", position, vc);
    end
  end

endmodule
