// Core-side responses of the network interface
//
// Holds the 1,024-beat reorder buffer and streams whole R bursts of the
// tags the read table offers, one beat per cycle, through a small output
// queue. B responses are taken from the write table the same way. When
// an atomic's read tag is taken, its write tag completes with it.


module lny_ni_resp
  import lny_pkg::*;
#(
    parameter  int Tags         = 64,
    localparam int ReadInfoBits = $bits(tile_xy_t) + 1 + TagBits + 8,
    localparam int RobAddrBits  = TagBits + LenBits
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Reorder buffer write
    input  logic                         rob_write_i,
    input  logic      [ RobAddrBits-1:0] rob_address_i,
    input  data_t                        rob_data_i,
    // Read tags ready to return
    input  logic                         read_valid_i,
    input  logic      [     TagBits-1:0] read_tag_i,
    input  logic      [      IdBits-1:0] read_id_i,
    input  axi_resp_e                    read_resp_i,
    input  logic      [ReadInfoBits-1:0] read_info_i,
    output logic                         read_take_o,
    output logic      [        Tags-1:0] read_hold_o,
    // Atomic write tags completed with their read tag
    output logic                         write_complete_o,
    output logic      [     TagBits-1:0] write_complete_tag_o,
    output axi_resp_e                    write_complete_resp_o,
    // Write tags ready to return
    input  logic                         write_valid_i,
    input  logic      [      IdBits-1:0] write_id_i,
    input  axi_resp_e                    write_resp_i,
    output logic                         write_take_o,
    // Core R and B
    output logic                         r_valid_o,
    output axi_r_t                       r_o,
    input  logic                         r_ready_i,
    output logic                         b_valid_o,
    output axi_b_t                       b_o,
    input  logic                         b_ready_i
);

  typedef logic [TagBits-1:0] tag_t;

  typedef struct packed {
    tile_xy_t   dst;
    logic       atomic;
    tag_t       write_tag;
    logic [7:0] len;
  } read_info_t;

  localparam int RDepth = 4;
  localparam logic [7:0] MaxLen = 8'(MaxBurst - 1);

  // The destination is kept for timeout events only
  // verilator lint_off UNUSEDSIGNAL
  read_info_t read_info;
  // verilator lint_on UNUSEDSIGNAL
  assign read_info = read_info_t'(read_info_i);

  // Burst being streamed
  logic            active_q;
  tag_t            tag_q;
  logic [Tags-1:0] hold_q;

  localparam logic [Tags-1:0] TagOne = 1;
  axi_id_t         id_q;
  axi_resp_e       resp_q;
  logic      [7:0] beat_q;
  logic      [7:0] len_q;
  logic            at_last_q;
  logic            issue;
  logic            issue_last;
  logic            start;
  logic      [2:0] r_count;
  logic            r_full;
  logic            r_empty;

  // Beat read from the buffer
  logic            pipe_valid_q;
  axi_id_t         pipe_id_q;
  axi_resp_e       pipe_resp_q;
  logic            pipe_last_q;
  data_t           rob_read_data;
  axi_r_t          r_push;

  assign issue = active_q && (int'(r_count) + int'(pipe_valid_q) < RDepth);
  // The last beat is flagged a cycle ahead, because beat_q drives every
  // ROB macro and would reach the tag tables' stream pick too late
  assign issue_last = issue && at_last_q;
  assign start = read_valid_i && (!active_q || issue_last);
  assign read_take_o = start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      tag_q        <= '0;
      hold_q       <= '0;
      id_q         <= '0;
      resp_q       <= RESP_OKAY;
      beat_q       <= '0;
      len_q        <= '0;
      at_last_q    <= 1'b0;
      pipe_valid_q <= 1'b0;
      pipe_id_q    <= '0;
      pipe_resp_q  <= RESP_OKAY;
      pipe_last_q  <= 1'b0;
    end else begin
      pipe_valid_q <= issue;
      if (issue) begin
        pipe_id_q   <= id_q;
        pipe_resp_q <= resp_q;
        pipe_last_q <= issue_last;
        beat_q      <= beat_q + 1'b1;
        at_last_q   <= (beat_q + 1'b1) == len_q;
        if (issue_last) begin
          active_q <= 1'b0;
          hold_q   <= '0;
        end
      end
      if (start) begin
        active_q  <= 1'b1;
        tag_q     <= read_tag_i;
        hold_q    <= TagOne << read_tag_i;
        id_q      <= read_id_i;
        resp_q    <= read_resp_i;
        beat_q    <= '0;
        len_q     <= read_info.len;
        at_last_q <= read_info.len == '0;
      end
    end
  end

  lny_ram #(
      .Depth(Tags * MaxBurst),
      .Width(DataBits)
  ) u_rob (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (rob_write_i),
      .write_address_i(rob_address_i),
      .write_data_i   (rob_data_i),
      .read_enable_i  (issue && (resp_q == RESP_OKAY)),
      .read_address_i ({tag_q, beat_q[LenBits-1:0]}),
      .read_data_o    (rob_read_data)
  );

  // Error beats carry zero data
  always_comb begin
    r_push.id   = pipe_id_q;
    r_push.data = (pipe_resp_q == RESP_OKAY) ? rob_read_data : '0;
    r_push.resp = pipe_resp_q;
    r_push.last = pipe_last_q;
  end

  lny_fifo #(
      .Depth (RDepth),
      .data_t(axi_r_t)
  ) u_r_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (pipe_valid_q),
      .data_i (r_push),
      .full_o (r_full),
      .pop_i  (r_valid_o && r_ready_i),
      .data_o (r_o),
      .empty_o(r_empty),
      .count_o(r_count)
  );

  assign r_valid_o = !r_empty;

  // Held as its own one-hot flops, because tag_q fans out to every ROB
  // macro and the free-list pick should not wait on that net
  assign read_hold_o = hold_q;

  // An atomic's B completes when its R burst starts. The completion is
  // registered so that the read-tag pick does not run on into the write
  // tags' update, and it still lands before the R beat is queued.
  logic      complete_q;
  tag_t      complete_tag_q;
  axi_resp_e complete_resp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q      <= 1'b0;
      complete_tag_q  <= '0;
      complete_resp_q <= RESP_OKAY;
    end else begin
      complete_q <= start && read_info.atomic;
      if (start) begin
        complete_tag_q  <= read_info.write_tag;
        complete_resp_q <= read_resp_i;
      end
    end
  end

  assign write_complete_o      = complete_q;
  assign write_complete_tag_o  = complete_tag_q;
  assign write_complete_resp_o = complete_resp_q;

  // B
  logic b_full;
  logic [1:0] b_count;
  logic b_empty;
  axi_b_t b_push;

  assign b_push       = '{id: write_id_i, resp: write_resp_i};
  assign write_take_o = write_valid_i && !b_full;

  lny_fifo #(
      .Depth (2),
      .data_t(axi_b_t)
  ) u_b_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (write_take_o),
      .data_i (b_push),
      .full_o (b_full),
      .pop_i  (b_valid_o && b_ready_i),
      .data_o (b_o),
      .empty_o(b_empty),
      .count_o(b_count)
  );

  assign b_valid_o = !b_empty;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(b_count) <= 2)
  else $error("lny_ni_resp: B queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q == (active_q ? TagOne << tag_q : '0))
  else $error("lny_ni_resp: hold flops disagree with the burst being streamed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> at_last_q == (beat_q == len_q))
  else $error("lny_ni_resp: last-beat flag out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pipe_valid_q |-> !r_full)
  else $error("lny_ni_resp: R queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start && read_resp_i == RESP_OKAY |-> read_info.len <= MaxLen)
  else $error("lny_ni_resp: burst longer than its buffer slots");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_o && !r_ready_i |=>
      r_valid_o && $stable(
      r_o
  ))
  else $error("lny_ni_resp: R changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_o && !b_ready_i |=>
      b_valid_o && $stable(
      b_o
  ))
  else $error("lny_ni_resp: B changed before its handshake");

endmodule
