// Proof top: lny_ni_rx of the small build with 4 tags, reset first

module ni_rx_top
  import lny_pkg::*;
#(
    localparam int Tags   = 4,
    localparam int RspVcs = VcsPerClass
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic   [RspVcs-1:0]                  valid_i,
    input flit_t  [RspVcs-1:0]                  flit_i,
    input logic   [  Tags-1:0]                  read_waiting_i,
    input logic   [  Tags-1:0][GenBits-1:0]     read_gen_i,
    input logic   [  Tags-1:0]                  write_waiting_i,
    input logic   [  Tags-1:0][GenBits-1:0]     write_gen_i,
    input issue_t [  Tags-1:0]                  read_stamp_i,
    input issue_t [  Tags-1:0]                  write_stamp_i,
    input logic                                 read_inject_i,
    input logic                                 write_inject_i,
    input logic   [TagBits-1:0]                 inject_tag_i,
    input logic                                 age_check_i,
    input issue_t                               age_base_i
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // Responses name tags that exist
  always_comb begin
    if (!started_q) assume (!rst_ni);
    for (int vc = 0; vc < RspVcs; vc++) begin
      assume (int'(unpack_head(flit_i[vc].data).tag) < Tags);
    end
  end

  lny_ni_rx #(
      .Tags  (Tags),
      .RspVcs(RspVcs)
  ) u_rx (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .valid_i              (valid_i),
      .flit_i               (flit_i),
      .pop_o                (),
      .read_waiting_i       (read_waiting_i),
      .read_gen_i           (read_gen_i),
      .write_waiting_i      (write_waiting_i),
      .write_gen_i          (write_gen_i),
      .read_stamp_i         (read_stamp_i),
      .write_stamp_i        (write_stamp_i),
      .read_inject_i        (read_inject_i),
      .write_inject_i       (write_inject_i),
      .inject_tag_i         (inject_tag_i),
      .age_check_i          (age_check_i),
      .age_base_i           (age_base_i),
      .read_complete_o      (),
      .read_complete_tag_o  (),
      .read_complete_resp_o (),
      .write_complete_o     (),
      .write_complete_tag_o (),
      .write_complete_resp_o(),
      .read_hold_o          (),
      .error_o              (),
      .stale_o              (),
      .stale_head_o         (),
      .rob_write_o          (),
      .rob_address_o        (),
      .rob_data_o           ()
  );

endmodule
