// Drop checks for one input port, and the dropped head's event and error
//
// The checks run in the input stage on both candidate heads of every VC at
// once, so they work beside the route arbiter instead of after it: released
// bank, U-turn, escape-to-escape turn, dead primary for a primary-only
// packet, and an empty port set, in that order. When lny_in removes a
// dropped head it hands us the head's data from the buffer one cycle later,
// and we raise the event and, for a request, hold the head for the NI.

module lny_guard
  import lny_pkg::*;
#(
    parameter  int InPort   = 0,
    localparam int TurnBits = MeshPorts * MeshPorts
) (
    input logic clk_i,
    input logic rst_ni,

    // Checks, for the front and second candidate of every VC
    input  logic          [          1:0][ VcCount-1:0] epoch_i,
    input  logic          [          1:0][ VcCount-1:0] ordered_i,
    input  route_t        [          1:0][ VcCount-1:0] route_i,
    input  logic          [MeshPorts-1:0]               dead_i,
    input  logic          [          1:0]               bank_released_i,
    input  logic          [          1:0][TurnBits-1:0] turn_mask_request_i,
    input  logic          [          1:0][TurnBits-1:0] turn_mask_response_i,
    output logic          [          1:0][ VcCount-1:0] drop_o,
    output event_reason_e [          1:0][ VcCount-1:0] reason_o,
    output port_set_t     [          1:0][ VcCount-1:0] port_set_o,
    output logic          [          1:0][ VcCount-1:0] primary_alive_o,
    output logic          [          1:0][ VcCount-1:0] primary_only_o,

    // Dropped head from the buffer
    input logic          capture_i,
    input event_reason_e capture_reason_i,
    input vc_t           capture_vc_i,
    input logic          capture_report_i,
    input data_t         capture_data_i,

    output log_event_t event_o,
    output logic       holding_o,
    output logic       error_valid_o,
    output head_t      error_head_o,
    input  logic       error_take_i
);

  localparam logic FromMesh = (InPort < MeshPorts);
  localparam port_e PortLimit = port_e'(PortCount);

  port_set_t  alive;
  head_t      capture_head;

  log_event_t event_q;
  logic       error_valid_q;
  head_t      error_head_q;

  // Live outputs
  assign alive = {1'b1, ~dead_i} & ~(FromMesh ? port_set_t'(1) << InPort : port_set_t'(0));

  // Checks per candidate, with the VC's class and kind fixed
  for (genvar position = 0; position < 2; position++) begin : g_position
    for (genvar vc = 0; vc < VcCount; vc++) begin : g_check_vc
      localparam logic Escape = vc_is_escape(vc_t'(vc));
      localparam logic PrimaryOnlyVc = vc_is_escape(vc_t'(vc)) || vc_is_sched(vc_t'(vc));
      localparam logic Response = vc_class(vc_t'(vc)) == CLASS_RSP;

      logic                turn_denied;
      logic                u_turn;
      logic [TurnBits-1:0] turn_mask;

      assign port_set_o[position][vc] = route_i[position][vc].port_set & alive;
      assign primary_alive_o[position][vc] = (route_i[position][vc].primary < PortLimit) ?
        alive[route_i[position][vc].primary] : 1'b0;
      assign primary_only_o[position][vc] = PrimaryOnlyVc || ordered_i[position][vc];

      // Turn rules, from the mask of the packet's own epoch
      assign turn_mask = Response ? turn_mask_response_i[epoch_i[position][vc]] :
          turn_mask_request_i[epoch_i[position][vc]];
      assign u_turn = FromMesh && (route_i[position][vc].primary == port_e'(InPort));
      assign turn_denied = FromMesh && Escape && (route_i[position][vc].primary != PORT_L) &&
        turn_mask[InPort*MeshPorts+int'(route_i[position][vc].primary[1:0])];

      // First rule that applies
      always_comb begin
        drop_o[position][vc]   = 1'b1;
        reason_o[position][vc] = EVENT_NONE;
        if (bank_released_i[epoch_i[position][vc]]) begin
          reason_o[position][vc] = EVENT_RELEASED_BANK;
        end else if (u_turn || turn_denied) begin
          reason_o[position][vc] = EVENT_TURN_DENIED;
        end else if (primary_only_o[position][vc] && !primary_alive_o[position][vc]) begin
          reason_o[position][vc] = EVENT_DEAD_OUTPUT;
        end else if (port_set_o[position][vc] == '0) begin
          reason_o[position][vc] = EVENT_EMPTY_SET;
        end else begin
          drop_o[position][vc] = 1'b0;
        end
      end
    end
  end

  // Event and error head
  assign capture_head = unpack_head(capture_data_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q <= '0;
    end else begin
      event_q.valid <= capture_i;
      if (capture_i) begin
        event_q.reason <= capture_reason_i;
        event_q.port   <= port_e'(InPort);
        event_q.vc     <= capture_vc_i;
        event_q.head   <= capture_head.base;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_valid_q <= 1'b0;
      error_head_q  <= '0;
    end else if (capture_i && capture_report_i) begin
      error_valid_q <= 1'b1;
      error_head_q  <= capture_head;
    end else if (error_take_i) begin
      error_valid_q <= 1'b0;
    end
  end

  assign event_o       = event_q;
  assign holding_o     = error_valid_q;
  assign error_valid_o = error_valid_q;
  assign error_head_o  = error_head_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(capture_i && capture_report_i && error_valid_q && !error_take_i))
  else $error("lny_guard: error head overwritten");

  assert property (@(posedge clk_i) disable iff (!rst_ni) error_take_i |-> error_valid_q)
  else $error("lny_guard: error head taken while empty");

endmodule
