// Reservation check: peak owned slots of each mesh output in any window
//
// We walk the four mesh tables of one bank in parallel, each around its own
// length, with a running count that adds the entry entering the window and
// drops the one leaving it. Two table reads per output and cycle come from
// the caller.

module lny_tdm_check
  import lny_pkg::*;
#(
    localparam int LengthBits = SlotBits + 1,
    localparam int WindowBits = 6,
    localparam int PeakBits   = 8,
    localparam int StepBits   = LengthBits + 1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  start_i,
    input logic [WindowBits-1:0] window_i,
    input logic [ OccBits-1:0]   limit_i,

    input logic [MeshPorts-1:0][LengthBits-1:0] length_i,

    // Entries at the two pointers of each output
    output logic [MeshPorts-1:0][SlotBits-1:0] add_entry_o,
    output logic [MeshPorts-1:0][SlotBits-1:0] drop_entry_o,
    input  logic [MeshPorts-1:0]               add_owned_i,
    input  logic [MeshPorts-1:0]               drop_owned_i,

    output logic                               busy_o,
    output logic                               done_o,
    output logic [MeshPorts-1:0]               fail_o,
    output logic [MeshPorts-1:0][PeakBits-1:0] peak_o
);

  localparam logic [StepBits-1:0] TwoSteps = 2;

  logic [ WindowBits-1:0]                     window_q;
  logic [  MeshPorts-1:0]                     running_q;
  logic [  MeshPorts-1:0][  StepBits-1:0]     step_q;
  logic [  MeshPorts-1:0][  SlotBits-1:0]     add_q;
  logic [  MeshPorts-1:0][  SlotBits-1:0]     drop_q;
  logic [  MeshPorts-1:0][  PeakBits-1:0]     count_q;
  logic [  MeshPorts-1:0][  PeakBits-1:0]     peak_q;
  logic                                       started_q;

  for (genvar port = 0; port < MeshPorts; port++) begin : g_port
    logic [PeakBits-1:0] count_next;
    logic                dropping;
    logic                counted;
    logic                last;

    // Window ends at step, so windows start at every slot by length + W - 2
    assign dropping = step_q[port] >= StepBits'(window_q);
    assign counted = step_q[port] >= StepBits'(window_q) - 1'b1;
    assign last = step_q[port] == StepBits'(length_i[port]) + StepBits'(window_q) - TwoSteps;
    assign count_next = count_q[port] + PeakBits'(add_owned_i[port]) -
        PeakBits'(dropping && drop_owned_i[port]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        running_q[port] <= 1'b0;
        step_q[port]    <= '0;
        add_q[port]     <= '0;
        drop_q[port]    <= '0;
        count_q[port]   <= '0;
        peak_q[port]    <= '0;
      end else if (start_i) begin
        running_q[port] <= 1'b1;
        step_q[port]    <= '0;
        add_q[port]     <= '0;
        drop_q[port]    <= '0;
        count_q[port]   <= '0;
        peak_q[port]    <= '0;
      end else if (running_q[port]) begin
        step_q[port]  <= step_q[port] + 1'b1;
        count_q[port] <= count_next;
        add_q[port]   <= (add_q[port] == SlotBits'(length_i[port] - 1'b1)) ? '0 :
            add_q[port] + 1'b1;
        if (dropping) begin
          drop_q[port] <= (drop_q[port] == SlotBits'(length_i[port] - 1'b1)) ? '0 :
              drop_q[port] + 1'b1;
        end
        if (counted && count_next > peak_q[port]) peak_q[port] <= count_next;
        if (last) running_q[port] <= 1'b0;
      end
    end

    assign add_entry_o[port]  = add_q[port];
    assign drop_entry_o[port] = drop_q[port];
    assign peak_o[port]       = peak_q[port];
    assign fail_o[port]       = done_o && (peak_q[port] > PeakBits'(limit_i));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q  <= '0;
      started_q <= 1'b0;
    end else if (start_i) begin
      window_q  <= window_i;
      started_q <= 1'b1;
    end
  end

  assign busy_o = running_q != '0;
  assign done_o = started_q && !busy_o;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> (window_i != '0))
  else $error("lny_tdm_check: empty window");

endmodule
