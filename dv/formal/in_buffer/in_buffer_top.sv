// Proof top: lny_in_buffer of the small build with narrow flits, reset first

module in_buffer_top
  import lny_pkg::*;
(
    input logic               clk_i,
    input logic               rst_ni,
    input logic               in_valid_i,
    input vc_t                in_vc_i,
    input logic               in_head_i,
    input logic               in_tail_i,
    input logic [        3:0] in_data_i,
    input logic               in_cancel_i,
    input logic [        1:0] arrive_meta_i,
    input logic               read_enable_i,
    input logic [BufferBits-1:0] read_slot_i,
    input logic               pop_i,
    input logic [VcCount-1:0] pop_vc_i
);

  typedef logic [1:0] meta_t;

  typedef struct packed {
    vc_t        vc;
    logic       head;
    logic       tail;
    logic [3:0] data;
  } flit_t;

  typedef struct packed {
    logic       head;
    logic       tail;
    logic [3:0] data;
  } stored_t;

  typedef struct packed {
    logic [BufferBits-1:0] slot;
    logic                  first;
    logic                  last;
    meta_t                 meta;
  } entry_t;

  logic  started_q = 1'b0;
  flit_t in_flit;

  assign in_flit = '{vc: in_vc_i, head: in_head_i, tail: in_tail_i, data: in_data_i};

  always_ff @(posedge clk_i) started_q <= 1'b1;

  // The upstream router sends only with a credit and on a VC that exists,
  // and the input stage pops one VC that holds a flit
  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (!(in_valid_i && !in_cancel_i) || (u_buffer.free_count_q != '0 &&
                                              int'(in_vc_i) < VcCount));
    assume (!pop_i || (pop_vc_i != '0 && (pop_vc_i & (pop_vc_i - 1'b1)) == '0));
    for (int vc = 0; vc < VcCount; vc++) begin
      assume (!(pop_i && pop_vc_i[vc]) || u_buffer.count_q[vc] != '0);
    end
  end

  lny_in_buffer #(
      .flit_t  (flit_t),
      .meta_t  (meta_t),
      .entry_t (entry_t),
      .stored_t(stored_t)
  ) u_buffer (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .in_valid_i   (in_valid_i),
      .in_flit_i    (in_flit),
      .in_cancel_i  (in_cancel_i),
      .arrive_meta_i(arrive_meta_i),
      .read_enable_i(read_enable_i),
      .read_slot_i  (read_slot_i),
      .read_request_i(VcCount'(read_enable_i)),
      .read_data_o  (),
      .pop_i        (pop_i),
      .pop_vc_i     (pop_vc_i),
      .held_o       (),
      .filled_o     (),
      .entry_o      (),
      .open_o       ()
  );

endmodule
