// Free stand-in for lny_time_sync in the bank proof: every output is left
// undriven, so the proof lets the sync flood load any time in any cycle

module lny_time_sync
  import lny_pkg::*;
(
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic          [      TimeBits-1:0]      time_i,
    input  logic                                    time_valid_i,
    input  logic                                    other_load_i,
    input  logic                                    root_i,
    input  logic                                    flood_i,
    input  logic          [ PhaseFineBits-1:0]      cut_i,
    input  logic          [     MeshPorts-1:0]      link_up_i,
    input  logic          [     MeshPorts-1:0]      link_trained_i,
    input  clock_offset_t [     MeshPorts-1:0]      clock_offset_i,
    input  pad_step_t     [     MeshPorts-1:0]      pad_step_i,
    input  logic          [     MeshPorts-1:0][4:0] latency_i,
    output logic          [     MeshPorts-1:0]      sync_tx_valid_o,
    output sync_msg_t     [     MeshPorts-1:0]      sync_tx_msg_o,
    input  logic          [     MeshPorts-1:0]      sync_tx_ready_i,
    input  logic          [     MeshPorts-1:0]      sync_rx_valid_i,
    input  sync_msg_t     [     MeshPorts-1:0]      sync_rx_msg_i,
    output logic          [     MeshPorts-1:0][1:0] pad_adjust_o,
    output logic                                    load_o,
    output logic          [      TimeBits-1:0]      load_value_o,
    output logic                                    adopt_o,
    output logic signed   [ PhaseFineBits-1:0]      phase_o,
    output logic          [               2:0]      parent_o,
    output logic          [GenerationBits-1:0]      generation_o,
    output logic                                    received_o,
    output logic                                    lost_o,
    output logic                                    stepped_o
);
endmodule
