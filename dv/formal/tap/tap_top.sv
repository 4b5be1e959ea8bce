// Proof top: lny_cfg_tap with free pins, TRST_N low first

module tap_top (
    input logic               tck_i,
    input logic               trst_ni,
    input logic               tms_i,
    input logic               tdi_i,
    input logic               core_rst_ni,
    input logic               acknowledge_i,
    input lny_pkg::reg_data_t answer_data_i,
    input logic               answer_fault_i,
    input logic               fault_i
);

  logic started_q = 1'b0;

  always_ff @(posedge tck_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!trst_ni);

  lny_cfg_tap u_tap (
      .tck_i        (tck_i),
      .trst_ni      (trst_ni),
      .tms_i        (tms_i),
      .tdi_i        (tdi_i),
      .tdo_o        (),
      .core_rst_ni  (core_rst_ni),
      .ready_o      (),
      .request_o    (),
      .write_o      (),
      .addr_o       (),
      .wdata_o      (),
      .parity_ok_o  (),
      .acknowledge_i (acknowledge_i),
      .answer_data_i (answer_data_i),
      .answer_fault_i(answer_fault_i),
      .fault_i       (fault_i)
  );

endmodule
