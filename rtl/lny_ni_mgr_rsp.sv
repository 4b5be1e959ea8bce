// Response builder of the network interface manager side
//
// Turns SRAM responses and error requests into response packets, one
// packet at a time, in a staging queue for the injection arbiter. It also
// runs the arithmetic of the atomic in progress a cycle after its read
// beat, and returns the old word once the write's B is back.

module lny_ni_mgr_rsp
  import lny_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             active_i,
    input  tile_xy_t         tile_xy_i,
    // Reads and writes in flight on SRAM
    input  logic             read_record_valid_i,
    input  head_t            read_record_head_i,
    input  logic             read_record_atomic_i,
    output logic             read_record_pop_o,
    input  logic             write_record_valid_i,
    input  head_t            write_record_head_i,
    input  logic             write_record_atomic_i,
    output logic             write_record_pop_o,
    // SRAM responses
    input  logic             mem_b_valid_i,
    // SRAM responses come back in order on ID 0, so their IDs are unused
    // verilator lint_off UNUSEDSIGNAL
    input  axi_b_t           mem_b_i,
    input  axi_r_t           mem_r_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic             mem_b_ready_o,
    input  logic             mem_r_valid_i,
    output logic             mem_r_ready_o,
    // Atomic in progress
    input  logic             atomic_read_wait_i,
    input  logic             atomic_write_wait_i,
    input  head_t            atomic_head_i,
    input  logic     [127:0] atomic_operand_i,
    output logic             atomic_read_done_o,
    output logic             atomic_read_ok_o,
    output logic             atomic_write_done_o,
    output data_t            atomic_data_o,
    output strb_t            atomic_strobe_o,
    // Error responses
    input  logic             error_push_i,
    input  head_t            error_head_i,
    output logic             error_full_o,
    input  logic             guard_valid_i,
    input  head_t            guard_head_i,
    output logic             guard_ready_o,
    // Response packets
    output logic             rsp_valid_o,
    output flit_t            rsp_flit_o,
    input  logic             rsp_pop_i,
    output logic             error_sent_o
);

  localparam int OperandBits = 128;
  localparam int WordBits64 = 64;
  localparam int LaneCount = StrbBits / 8;
  localparam int LaneBits = (LaneCount > 1) ? $clog2(LaneCount) : 1;
  localparam int BeatOffsetBits = $clog2(StrbBits);
  localparam int QueueDepth = 4;

  typedef logic [WordBits64-1:0] word_t;
  typedef word_t [LaneCount-1:0] lanes_t;

  // A response copies only some of the request's head fields
  // verilator lint_off UNUSEDSIGNAL
  function automatic head_t response_head(kind_e kind, head_t request, axi_resp_e resp,
                                          tile_xy_t tile);
    head_t head;
    head           = '0;
    head.base.epoch = request.base.epoch;
    head.base.kind = kind;
    head.base.src  = tile;
    head.base.dst  = request.base.src;
    head.id        = request.id;
    head.tag       = request.tag;
    head.gen       = request.gen;
    head.stamp     = request.stamp;
    head.atomic_op = request.atomic_op;
    head.resp      = resp;
    if (kind == KIND_READ_RSP) head.len = request.len;
    // The requester tells a write's error from a read's by this bit,
    // because writes can travel adaptive
    if (kind == KIND_ERROR_RSP) begin
      head.ordered = request.base.kind inside {KIND_WRITE_REQ, KIND_ATOMIC_REQ};
    end
    return head;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  head_t                       atomic_head_q;
  logic      [OperandBits-1:0] atomic_operand_q;
  word_t                       atomic_old_q;
  data_t                       atomic_data_q;
  strb_t                       atomic_strobe_q;
  logic                        reply_valid_q;
  axi_resp_e                   reply_resp_q;
  word_t                       reply_old_q;
  head_t                       reply_head_q;
  logic                        beat_done;
  logic                        atomic_read_done;
  logic                        atomic_write_done;
  logic                        atomic_reply_sent;
  logic                        error_full;
  logic      [            1:0] error_count;
  logic      [            2:0] rsp_count;

  assign atomic_head_q    = atomic_head_i;
  assign atomic_operand_q = atomic_operand_i;

  // Atomic arithmetic, a cycle after the read beat because the beat
  // arrives late from SRAM and the add takes most of a cycle. The new word
  // is copied to every lane, and the strobes pick its own.
  logic   [LaneBits-1:0] lane;
  word_t                 old_word;
  word_t                 new_word;
  data_t                 new_data;
  lanes_t                read_lanes;
  logic                  beat_valid_q;
  logic                  beat_ok_q;
  word_t                 beat_word_q;

  assign read_lanes = lanes_t'(mem_r_i.data);
  assign lane = LaneBits'(atomic_head_q.addr[BeatOffsetBits-1:3]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_ok_q    <= 1'b0;
      beat_word_q  <= '0;
    end else begin
      // A failed read's reply waits here while the last atomic's reply
      // is still queued
      beat_valid_q <= atomic_read_done || (beat_valid_q && !beat_done);
      if (atomic_read_done) begin
        beat_ok_q   <= mem_r_i.resp == RESP_OKAY;
        beat_word_q <= read_lanes[lane];
      end
    end
  end

  always_comb begin
    old_word = beat_word_q;
    if (atomic_head_q.atomic_op == ATOMIC_FETCH_ADD) begin
      new_word = old_word + atomic_operand_q[WordBits64-1:0];
    end else if (old_word == atomic_operand_q[WordBits64-1:0]) begin
      new_word = atomic_operand_q[OperandBits-1:WordBits64];
    end else begin
      new_word = old_word;
    end
    new_data = data_t'({LaneCount{new_word}});
  end

  // The reply has registers of its own, so the next atomic can start
  // while it waits for the response queue
  assign beat_done = beat_valid_q && (beat_ok_q || !reply_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_old_q    <= '0;
      atomic_data_q   <= '0;
      atomic_strobe_q <= '0;
      reply_valid_q   <= 1'b0;
      reply_resp_q    <= RESP_OKAY;
      reply_old_q     <= '0;
      reply_head_q    <= '0;
    end else begin
      if (atomic_reply_sent) reply_valid_q <= 1'b0;
      if (beat_done) begin
        atomic_old_q    <= old_word;
        atomic_data_q   <= new_data;
        atomic_strobe_q <= strb_t'(8'hFF) << {lane, 3'b000};
        if (!beat_ok_q) begin
          reply_valid_q <= 1'b1;
          reply_resp_q  <= RESP_SLVERR;
          reply_old_q   <= '0;
          reply_head_q  <= atomic_head_q;
        end
      end
      if (atomic_write_done) begin
        reply_valid_q <= 1'b1;
        reply_resp_q  <= (mem_b_i.resp == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
        reply_old_q   <= atomic_old_q;
        reply_head_q  <= atomic_head_q;
      end
    end
  end


  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_READ,
    SEND_DRAIN,
    SEND_ATOMIC
  } send_e;

  localparam int SourceRead = 0;
  localparam int SourceWrite = 1;
  localparam int SourceError = 2;
  localparam int SourceAtomic = 3;

  send_e       send_q;
  logic  [3:0] source_request;
  logic  [3:0] source_grant;
  logic        source_granted;
  logic        rsp_full;
  logic        rsp_empty;
  logic        rsp_push;
  flit_t       rsp_flit;
  logic        error_empty;
  head_t       error_head;
  logic        error_pop;
  logic        error_push;
  head_t       error_in;
  logic        start;

  // Guard heads that are not requests are taken and not answered
  assign guard_ready_o = active_i && !error_full && !error_push_i;
  assign error_push = error_push_i || (guard_valid_i && guard_ready_o && kind_class(
      guard_head_i.base.kind
  ) == CLASS_REQ);
  assign error_in = error_push_i ? error_head_i : guard_head_i;

  lny_fifo #(
      .Depth (2),
      .data_t(head_t)
  ) u_errors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (error_push),
      .data_i (error_in),
      .full_o (error_full),
      .pop_i  (error_pop),
      .data_o (error_head),
      .empty_o(error_empty),
      .count_o(error_count)
  );

  assign atomic_read_done = atomic_read_wait_i && read_record_valid_i &&
      read_record_atomic_i && mem_r_valid_i;
  assign atomic_write_done = atomic_write_wait_i && write_record_valid_i &&
      write_record_atomic_i && mem_b_valid_i && !reply_valid_q;

  assign source_request[SourceRead] = read_record_valid_i && !read_record_atomic_i && mem_r_valid_i;
  assign source_request[SourceWrite] = write_record_valid_i && !write_record_atomic_i && mem_b_valid_i;
  assign source_request[SourceError] = !error_empty;
  assign source_request[SourceAtomic] = reply_valid_q;

  assign start = (send_q == SEND_IDLE) && source_granted && !rsp_full;

  lny_rr_arb #(
      .Count(4)
  ) u_source_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (source_request),
      .priority_i('0),
      .advance_i (start),
      .grant_o   (source_grant),
      .granted_o (source_granted)
  );

  always_comb begin
    rsp_push           = 1'b0;
    rsp_flit           = '0;
    mem_r_ready_o      = 1'b0;
    mem_b_ready_o      = 1'b0;
    read_record_pop_o  = 1'b0;
    write_record_pop_o = 1'b0;
    error_pop          = 1'b0;
    atomic_reply_sent  = 1'b0;

    if (atomic_read_done) begin
      mem_r_ready_o = 1'b1;
      read_record_pop_o = 1'b1;
    end
    if (atomic_write_done) begin
      mem_b_ready_o    = 1'b1;
      write_record_pop_o = 1'b1;
    end

    case (send_q)
      SEND_IDLE: begin
        if (start) begin
          rsp_push      = 1'b1;
          rsp_flit.head = 1'b1;
          if (source_grant[SourceRead]) begin
            rsp_flit.data =
                pack_head(response_head(KIND_READ_RSP, read_record_head_i, RESP_OKAY, tile_xy_i));
          end else if (source_grant[SourceWrite]) begin
            rsp_flit.tail = 1'b1;
            rsp_flit.data = pack_head(
              response_head(
                KIND_WRITE_RSP,
                write_record_head_i,
                (mem_b_i.resp == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR,
                tile_xy_i)
            );
            mem_b_ready_o = 1'b1;
            write_record_pop_o = 1'b1;
          end else if (source_grant[SourceError]) begin
            rsp_flit.tail = 1'b1;
            rsp_flit.data =
                pack_head(response_head(KIND_ERROR_RSP, error_head, RESP_SLVERR, tile_xy_i));
            error_pop = 1'b1;
          end else begin
            rsp_flit.data =
                pack_head(response_head(KIND_READ_RSP, reply_head_q, reply_resp_q, tile_xy_i));
          end
        end
      end
      SEND_READ: begin
        if (mem_r_valid_i && !rsp_full) begin
          rsp_push      = 1'b1;
          mem_r_ready_o = 1'b1;
          if (mem_r_i.resp == RESP_OKAY) begin
            rsp_flit.tail = mem_r_i.last;
            rsp_flit.data = mem_r_i.data;
          end else begin
            // Poisoned tail: the requester completes with SLVERR
            rsp_flit.head = 1'b1;
            rsp_flit.tail = 1'b1;
          end
          read_record_pop_o = mem_r_i.last;
        end
      end
      SEND_DRAIN: begin
        mem_r_ready_o = mem_r_valid_i;
        read_record_pop_o = mem_r_valid_i && mem_r_i.last;
      end
      default: begin
        if (!rsp_full) begin
          rsp_push          = 1'b1;
          rsp_flit.tail     = 1'b1;
          rsp_flit.data     = data_t'(reply_old_q);
          atomic_reply_sent = 1'b1;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_q <= SEND_IDLE;
    end else begin
      case (send_q)
        SEND_IDLE: begin
          if (start && source_grant[SourceRead]) send_q <= SEND_READ;
          else if (start && source_grant[SourceAtomic]) send_q <= SEND_ATOMIC;
        end
        SEND_READ: begin
          if (mem_r_valid_i && !rsp_full) begin
            if (mem_r_i.last) send_q <= SEND_IDLE;
            else if (mem_r_i.resp != RESP_OKAY) send_q <= SEND_DRAIN;
          end
        end
        SEND_DRAIN: begin
          if (mem_r_valid_i && mem_r_i.last) send_q <= SEND_IDLE;
        end
        default: begin
          if (!rsp_full) send_q <= SEND_IDLE;
        end
      endcase
    end
  end

  assign error_sent_o = error_pop;

  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(flit_t)
  ) u_rsp_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (rsp_push),
      .data_i (rsp_flit),
      .full_o (rsp_full),
      .pop_i  (rsp_pop_i),
      .data_o (rsp_flit_o),
      .empty_o(rsp_empty),
      .count_o(rsp_count)
  );

  assign rsp_valid_o         = !rsp_empty;

  assign error_full_o        = error_full;
  assign atomic_read_done_o  = beat_done;
  assign atomic_read_ok_o    = beat_ok_q;
  assign atomic_write_done_o = atomic_write_done;
  assign atomic_data_o       = atomic_data_q;
  assign atomic_strobe_o     = atomic_strobe_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(error_count) <= 2 && int'(rsp_count) <= QueueDepth)
  else $error("lny_ni_mgr_rsp: queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_r_valid_i |-> read_record_valid_i)
  else $error("lny_ni_mgr_rsp: R beat without a read in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_b_valid_i |-> write_record_valid_i)
  else $error("lny_ni_mgr_rsp: B without a write in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_push |-> !rsp_full)
  else $error("lny_ni_mgr_rsp: response queue overflow");

endmodule
