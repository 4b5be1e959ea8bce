// Switch register block and routing tables, wired as in lny_switch

module route_regs_top
  import lny_pkg::*;
#(
    localparam int TurnBits  = MeshPorts * MeshPorts,
    localparam int TableBits = 3
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  reg_req_t                                 reg_req_i,
    output reg_rsp_t                                 reg_rsp_o,
    input  logic       [          1:0]               bank_live_i,
    input  logic       [MeshPorts-1:0]               dead_status_i,
    output occupancy_t [  VcCount-1:0]               reservation_o,
    output occupancy_t                               shared_size_o,
    output logic       [          1:0][TurnBits-1:0] turn_mask_request_o,
    output logic       [          1:0][TurnBits-1:0] turn_mask_response_o,
    output logic       [MeshPorts-1:0]               dead_mask_o,
    output logic       [          7:0]               age_limit_o
);

  logic                      table_bank;
  logic      [TableBits-1:0] table_select;
  logic      [ RectBits-1:0] table_entry;
  logic                      table_word;
  reg_data_t                 table_rdata;
  logic                      table_write;
  logic                      table_write_bank;
  logic      [TableBits-1:0] table_write_select;
  logic      [ RectBits-1:0] table_write_entry;
  logic                      table_write_word;
  reg_data_t                 table_wdata;

  lny_switch_regs u_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (reg_req_i),
      .reg_rsp_o           (reg_rsp_o),
      .bank_live_i         (bank_live_i),
      .dead_status_i       (dead_status_i),
      .reservation_o       (reservation_o),
      .shared_size_o       (shared_size_o),
      .turn_mask_request_o (turn_mask_request_o),
      .turn_mask_response_o(turn_mask_response_o),
      .dead_mask_o         (dead_mask_o),
      .age_limit_o         (age_limit_o),
      .table_bank_o        (table_bank),
      .table_select_o      (table_select),
      .table_entry_o       (table_entry),
      .table_word_o        (table_word),
      .table_rdata_i       (table_rdata),
      .table_write_o       (table_write),
      .table_write_bank_o  (table_write_bank),
      .table_write_select_o(table_write_select),
      .table_write_entry_o (table_write_entry),
      .table_write_word_o  (table_write_word),
      .table_wdata_o       (table_wdata)
  );

  // The lookup ports are tied off, so the lookups drop out of the proof. They
  // read the tables but not the register read path, and the tables are compared.
  lny_route u_route (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .tile_xy_i     ('0),
      .table_bank_i  (table_bank),
      .table_select_i(table_select),
      .table_entry_i (table_entry),
      .table_word_i  (table_word),
      .table_rdata_o (table_rdata),
      .table_write_i (table_write),
      .write_bank_i  (table_write_bank),
      .write_select_i(table_write_select),
      .write_entry_i (table_write_entry),
      .write_word_i  (table_write_word),
      .table_wdata_i (table_wdata),
      .lookup_dst_i  ('0),
      .lookup_epoch_i('0),
      .resolve_port_i('0),
      .route_o       (),
      .inject_dst_i  ('0),
      .inject_epoch_i('0),
      .inject_route_o(),
      .bypass_dst_i  ('0),
      .bypass_epoch_i('0),
      .bypass_route_o()
  );

endmodule
