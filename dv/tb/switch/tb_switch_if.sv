// Switch ports as seen by the testbench classes

interface tb_switch_if (
    input logic clk_i
);
  import lny_pkg::*;

  logic rst_n;
  tile_xy_t tile_xy;
  tile_xy_t mesh_max;

  // Mesh ports
  logic [MeshPorts-1:0] in_valid;
  flit_t [MeshPorts-1:0] in_flit;
  logic [MeshPorts-1:0] out_valid;
  flit_t [MeshPorts-1:0] out_flit;
  logic [MeshPorts-1:0] out_ready;
  credit_t [MeshPorts-1:0] credit_out;
  credit_t [MeshPorts-1:0] credit_in;
  vc_occupancy_t [MeshPorts-1:0] occupancy;
  logic [MeshPorts-1:0] reload;
  vc_occupancy_t [MeshPorts-1:0] reload_occupancy;
  logic [MeshPorts-1:0] link_up;
  logic [MeshPorts-1:0] link_masked;

  // Local port
  logic inject_valid;
  flit_t inject_flit;
  credit_t inject_credit;
  logic eject_valid;
  flit_t eject_flit;
  credit_t eject_credit;

  // Dropped requests
  logic guard_error_valid;
  head_t guard_error_head;
  logic guard_error_ready;

  logic [1:0] bank_live;
  logic [1:0] bank_released;
  reg_req_t reg_req;
  reg_rsp_t reg_rsp;
  log_event_t [PortCount-1:0] events;

  // Scheduled traffic
  logic [MeshPorts-1:0] early_valid;
  flit_t [MeshPorts-1:0] early_flit;
  logic [TimeBits-1:0] time_value;
  logic time_valid;
  logic time_load;
  logic epoch;
  reg_req_t slot_reg_req;
  reg_rsp_t slot_reg_rsp;
  log_event_t [PortCount-1:0] sched_events;
endinterface
