// Proof top: lny_time and lny_switch_regs of the small build on one
// register bus, with the sync flood free, reset first

module banks_top
  import lny_pkg::*;
(
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic                                    valid_i,
    input logic                                    select_switch_i,
    input logic                                    write_i,
    input reg_addr_t                               addr_i,
    input reg_data_t                               wdata_i,
    input logic          [PortCount-1:0]           arrive_valid_i,
    input logic          [PortCount-1:0]           arrive_epoch_i,
    input logic          [PortCount-1:0]           leave_valid_i,
    input logic          [PortCount-1:0]           leave_epoch_i,
    input logic          [PortCount-1:0]           drop_valid_i,
    input logic          [PortCount-1:0]           drop_epoch_i,
    input logic          [MeshPorts-1:0]           dead_status_i,
    input reg_data_t                               table_rdata_i
);

  logic     started_q = 1'b0;
  logic     waiting_q;
  logic     select_q;
  logic     write_q;
  reg_addr_t addr_q;
  reg_data_t wdata_q;
  reg_req_t switch_req;
  reg_req_t time_req;
  reg_rsp_t switch_rsp;
  reg_rsp_t time_rsp;
  logic     answered;
  logic [1:0] bank_live;

  assign switch_req = '{valid: valid_i && select_switch_i, write: write_i, addr: addr_i,
                        wdata: wdata_i};
  assign time_req = '{valid: valid_i && !select_switch_i, write: write_i, addr: addr_i,
                      wdata: wdata_i};
  assign answered = select_switch_i ? switch_rsp.ready : time_rsp.ready;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
    waiting_q <= rst_ni && valid_i && !answered;
    select_q  <= select_switch_i;
    write_q   <= write_i;
    addr_q    <= addr_i;
    wdata_q   <= wdata_i;
  end

  // The bus carries one access at a time to one target and holds it until
  // that target answers
  always_comb begin
    if (!started_q) assume (!rst_ni);
    if (started_q && waiting_q) begin
      assume (valid_i && select_switch_i == select_q && write_i == write_q && addr_i == addr_q &&
              wdata_i == wdata_q);
    end
  end

  lny_time u_time (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .time_o             (),
      .time_valid_o       (),
      .time_load_o        (),
      .epoch_o            (),
      .commit_o           (),
      .bank_live_o        (bank_live),
      .bank_released_o    (),
      .old_bank_released_o(),
      .link_up_i          ('0),
      .link_trained_i     ('0),
      .clock_offset_i     ('0),
      .pad_step_i         ('0),
      .latency_i          ('0),
      .sync_tx_valid_o    (),
      .sync_tx_msg_o      (),
      .sync_tx_ready_i    ('0),
      .sync_rx_valid_i    ('0),
      .sync_rx_msg_i      ('0),
      .pad_adjust_o       (),
      .arrive_valid_i     (arrive_valid_i),
      .arrive_epoch_i     (arrive_epoch_i),
      .leave_valid_i      (leave_valid_i),
      .leave_epoch_i      (leave_epoch_i),
      .drop_valid_i       (drop_valid_i),
      .drop_epoch_i       (drop_epoch_i),
      .ni_reg_req_i       ('0),
      .ni_reg_rsp_i       ('0),
      .reg_req_i          (time_req),
      .reg_rsp_o          (time_rsp)
  );

  lny_switch_regs u_switch_regs (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .reg_req_i           (switch_req),
      .reg_rsp_o           (switch_rsp),
      .bank_live_i         (bank_live),
      .dead_status_i       (dead_status_i),
      .reservation_o       (),
      .shared_size_o       (),
      .turn_mask_request_o (),
      .turn_mask_response_o(),
      .dead_mask_o         (),
      .age_limit_o         (),
      .table_bank_o        (),
      .table_select_o      (),
      .table_entry_o       (),
      .table_word_o        (),
      .table_rdata_i       (table_rdata_i),
      .table_write_o       (),
      .table_write_bank_o  (),
      .table_write_select_o(),
      .table_write_entry_o (),
      .table_write_word_o  (),
      .table_wdata_o       ()
  );

endmodule
