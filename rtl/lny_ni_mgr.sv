// Manager side of the network interface
//
// Request packets are taken from the request VCs one packet at a time.
// Writes are buffered whole, so a poisoned packet can be dropped before
// it touches SRAM, and then queued as commands. Commands are issued in
// order with several reads and writes in flight. An atomic is taken aside:
// it waits for every earlier write's B, reads, and writes its word, while
// later commands go on unless they touch that word. One more atomic can
// wait aside behind it. Responses are built into one staging queue, one
// packet at a time.


module lny_ni_mgr
  import lny_pkg::*;
#(
    parameter int ReqVcs   = 3,
    parameter int MgrSlots = 2
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic                    active_i,
    input  tile_xy_t                tile_xy_i,
    // Age limit: a request whose stamp is not earlier than the base is
    // dropped unperformed
    input  logic                    age_check_i,
    input  issue_t                  age_base_i,
    output logic                    stale_valid_o,
    output head_base_t              stale_head_o,
    // Request VCs of the ejection buffer
    input  logic       [ReqVcs-1:0] valid_i,
    input  flit_t      [ReqVcs-1:0] flit_i,
    output logic       [ReqVcs-1:0] pop_o,
    // SRAM channels
    output logic                    mem_aw_valid_o,
    output axi_aw_t                 mem_aw_o,
    input  logic                    mem_aw_ready_i,
    output logic                    mem_w_valid_o,
    output axi_w_t                  mem_w_o,
    input  logic                    mem_w_ready_i,
    input  logic                    mem_b_valid_i,
    input  axi_b_t                  mem_b_i,
    output logic                    mem_b_ready_o,
    output logic                    mem_ar_valid_o,
    output axi_ar_t                 mem_ar_o,
    input  logic                    mem_ar_ready_i,
    input  logic                    mem_r_valid_i,
    input  axi_r_t                  mem_r_i,
    output logic                    mem_r_ready_o,
    // Requests dropped by the guard
    input  logic                    guard_valid_i,
    input  head_t                   guard_head_i,
    output logic                    guard_ready_o,
    // Response packets
    output logic                    rsp_valid_o,
    output flit_t                   rsp_flit_o,
    input  logic                    rsp_pop_i,
    // Poisoned requests
    output logic                    poison_valid_o,
    output head_base_t              poison_head_o,
    output vc_t                     poison_vc_o,
    input  logic                    poison_ready_i,
    output logic                    error_sent_o
);

  localparam int MgrSlotBits = (MgrSlots > 1) ? $clog2(MgrSlots) : 1;
  localparam int SlotCountBits = $clog2(MgrSlots + 1);
  localparam int BufferBeats = MgrSlots * MaxBurst;
  localparam int BufferAddrBits = $clog2(BufferBeats);
  localparam int VcIndexBits = (ReqVcs > 1) ? $clog2(ReqVcs) : 1;
  localparam int OperandBits = 128;
  localparam int BeatOffsetBits = $clog2(StrbBits);
  localparam int QueueDepth = 4;

  localparam logic [SlotCountBits-1:0] AllSlots = SlotCountBits'(MgrSlots);
  localparam axi_addr_t BeatMask = {AddrBits{1'b1}} << BeatOffsetBits;

  typedef logic [MgrSlotBits-1:0] slot_t;
  typedef logic [LenBits-1:0] beat_t;
  typedef logic [VcIndexBits-1:0] vc_index_t;
  typedef logic [OperandBits-1:0] operand_t;
  typedef logic [BeatsPerStrbFlit-1:0][StrbBits-1:0] strobe_flit_t;

  typedef enum logic [1:0] {
    CMD_READ,
    CMD_WRITE,
    CMD_ATOMIC,
    CMD_ERROR
  } command_e;

  typedef struct packed {
    command_e command;
    head_t    head;
    slot_t    slot;
    operand_t operand;
  } command_t;

  typedef struct packed {
    head_t head;
    logic  atomic;
  } record_t;

  typedef struct packed {
    logic  atomic;
    slot_t slot;
    beat_t len;
    logic  strobed;
  } wjob_t;

  function automatic axi_addr_t sram_address(logic [OffsetBits-1:0] offset);
    return axi_addr_t'(offset);
  endfunction


  // ---------------------------------------------------------------------
  // Request intake
  // ---------------------------------------------------------------------

  typedef enum logic [1:0] {
    TAKE_READ,
    TAKE_WRITE,
    TAKE_ATOMIC,
    TAKE_DROP
  } take_e;

  logic      [       ReqVcs-1:0] vc_grant;
  logic                          vc_granted;
  vc_index_t                     grant_index;
  logic                          open_q;
  vc_index_t                     open_vc_q;
  take_e                         take_q;
  head_t                         take_head_q;
  logic                          poisoned_q;
  logic      [              1:0] strobe_left_q;
  logic                          strobe_index_q;
  beat_t                         beat_q;
  operand_t                      operand_q;
  vc_index_t                     current_vc;
  logic                          current_valid;
  // verilator lint_off UNUSEDSIGNAL
  flit_t                         flit;
  // verilator lint_on UNUSEDSIGNAL
  head_t                         flit_head;
  logic                          take;

  logic      [SlotCountBits-1:0] slots_used_q;
  slot_t                         slot_fill_q;
  logic                          slot_free;
  logic                          slot_done;

  logic                          command_full;
  logic                          command_empty;
  logic                          command_push;
  command_t                      command_in;
  logic      [              2:0] command_count;
  logic      [              2:0] read_record_count;
  logic      [              2:0] write_record_count;
  logic      [              1:0] wjob_count;
  command_t                      command;
  logic                          command_pop;

  lny_rr_arb #(
      .Count(ReqVcs)
  ) u_vc_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (valid_i),
      .priority_i('0),
      .advance_i (take && !open_q),
      .grant_o   (vc_grant),
      .granted_o (vc_granted)
  );

  always_comb begin
    grant_index = '0;
    for (int vc = 0; vc < ReqVcs; vc++) begin
      if (vc_grant[vc]) grant_index |= vc_index_t'(vc);
    end
  end

  // Padded to a power of two so that every index is in range
  localparam int VcSlots = 2 ** VcIndexBits;
  logic  [VcSlots-1:0] valid_slots;
  flit_t [VcSlots-1:0] flit_slots;

  always_comb begin
    valid_slots             = '0;
    flit_slots              = '0;
    valid_slots[ReqVcs-1:0] = valid_i;
    flit_slots[ReqVcs-1:0]  = flit_i;
  end

  // Age of the head waiting on each VC, worked out beside the VC choice
  logic [VcSlots-1:0] aged_slots;
  logic               aged;

  for (genvar vc = 0; vc < VcSlots; vc++) begin : g_aged
    issue_t waiting_stamp;
    assign waiting_stamp = issue_t'(flit_slots[vc].data[HeadBits-1-:IssueBits]);
    assign aged_slots[vc] = age_check_i && !issued_before(age_base_i, waiting_stamp);
  end

  assign current_vc    = open_q ? open_vc_q : grant_index;
  assign current_valid = open_q ? valid_slots[open_vc_q] : vc_granted;
  assign flit          = flit_slots[current_vc];
  assign flit_head     = unpack_head(flit.data);
  assign slot_free     = slots_used_q != AllSlots;
  assign aged          = !open_q && flit.head && aged_slots[current_vc] &&
      (flit_head.base.kind inside {KIND_READ_REQ, KIND_WRITE_REQ, KIND_ATOMIC_REQ});

  // What the current flit needs before it can be taken
  logic closing;
  logic needs_command;
  logic needs_event;
  logic starts_write;
  logic poison_close;

  always_comb begin
    closing       = 1'b0;
    needs_command = 1'b0;
    needs_event   = 1'b0;
    starts_write  = 1'b0;
    poison_close  = 1'b0;
    command_in    = '0;
    if (!open_q) begin
      if (flit.head && flit.tail && flit_head.base.kind == KIND_READ_REQ && !aged) begin
        needs_command      = 1'b1;
        needs_event        = flit_head.poison;
        command_in.command = flit_head.poison ? CMD_ERROR : CMD_READ;
        command_in.head    = flit_head;
      end else if (flit.head && !flit.tail && flit_head.base.kind == KIND_WRITE_REQ && !aged) begin
        starts_write = 1'b1;
      end
    end else if (flit.head) begin
      poison_close       = 1'b1;
      closing            = 1'b1;
      needs_command      = (take_q != TAKE_DROP);
      needs_event        = (take_q != TAKE_DROP);
      command_in.command = CMD_ERROR;
      command_in.head    = take_head_q;
    end else if (flit.tail) begin
      closing            = 1'b1;
      needs_command      = (take_q != TAKE_DROP);
      needs_event        = poisoned_q && (take_q != TAKE_DROP);
      command_in.head    = take_head_q;
      command_in.slot    = slot_fill_q;
      command_in.operand = (take_q == TAKE_ATOMIC) ? operand_t'(flit.data) : operand_q;
      if (poisoned_q) command_in.command = CMD_ERROR;
      else if (take_q == TAKE_ATOMIC) command_in.command = CMD_ATOMIC;
      else command_in.command = CMD_WRITE;
    end
  end

  assign take = active_i && current_valid && !(needs_command && command_full) &&
      !(needs_event && !poison_ready_i) && !(starts_write && !slot_free);
  assign command_push = take && needs_command;

  always_comb begin
    pop_o = '0;
    if (take) pop_o[current_vc] = 1'b1;
  end

  // Requests dropped for their age
  assign stale_valid_o = take && aged;
  assign stale_head_o  = flit_head.base;

  // Poisoned request events
  assign poison_valid_o = active_i && current_valid && needs_event &&
      !(needs_command && command_full);
  assign poison_head_o = command_in.head.base;
  assign poison_vc_o = vc_t'(current_vc);

  // Strobes and data of buffered writes
  strobe_flit_t [MgrSlots-1:0][1:0] strobe_q;
  logic write_beat;
  logic write_slot_release;

  assign write_beat = take && open_q && !flit.head && (take_q == TAKE_WRITE) &&
      (strobe_left_q == '0);
  assign write_slot_release = take && open_q && closing && (take_q == TAKE_WRITE) &&
      (poison_close || poisoned_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      open_vc_q      <= '0;
      take_q         <= TAKE_DROP;
      take_head_q    <= '0;
      poisoned_q     <= 1'b0;
      strobe_left_q  <= '0;
      strobe_index_q <= 1'b0;
      beat_q         <= '0;
      operand_q      <= '0;
      slot_fill_q    <= '0;
      strobe_q       <= '0;
    end else if (take) begin
      if (!open_q) begin
        if (flit.head && !flit.tail) begin
          open_q         <= 1'b1;
          open_vc_q      <= grant_index;
          take_head_q    <= flit_head;
          poisoned_q     <= flit_head.poison;
          beat_q         <= '0;
          strobe_index_q <= 1'b0;
          strobe_left_q  <= !flit_head.strobed ? 2'd0 : (flit_head.len[LenBits-1] ? 2'd2 : 2'd1);
          case (flit_head.base.kind)
            KIND_WRITE_REQ:  take_q <= aged ? TAKE_DROP : TAKE_WRITE;
            KIND_ATOMIC_REQ: take_q <= aged ? TAKE_DROP : TAKE_ATOMIC;
            default:         take_q <= TAKE_DROP;
          endcase
        end
      end else begin
        if (take_q == TAKE_WRITE && !flit.head && strobe_left_q != '0) begin
          strobe_q[slot_fill_q][strobe_index_q] <= strobe_flit_t'(flit.data);
          strobe_left_q <= strobe_left_q - 1'b1;
          strobe_index_q <= 1'b1;
        end
        if (write_beat) beat_q <= beat_q + 1'b1;
        if (take_q == TAKE_ATOMIC && !flit.head) operand_q <= operand_t'(flit.data);
        if (closing) begin
          open_q <= 1'b0;
          if (take_q == TAKE_WRITE && !write_slot_release) begin
            slot_fill_q <= (slot_fill_q == slot_t'(MgrSlots - 1)) ? '0 : slot_fill_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slots_used_q <= '0;
    end else begin
      slots_used_q <= slots_used_q + SlotCountBits'(take && starts_write) -
          SlotCountBits'(write_slot_release) - SlotCountBits'(slot_done);
    end
  end

  logic                       buffer_read;
  logic  [BufferAddrBits-1:0] buffer_read_address;
  data_t                      buffer_read_data;

  lny_ram #(
      .Depth(BufferBeats),
      .Width(DataBits)
  ) u_write_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (write_beat),
      .write_address_i({slot_fill_q, beat_q}),
      .write_data_i   (flit.data),
      .read_enable_i  (buffer_read),
      .read_address_i (buffer_read_address),
      .read_data_o    (buffer_read_data)
  );

  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(command_t)
  ) u_commands (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (command_push),
      .data_i (command_in),
      .full_o (command_full),
      .pop_i  (command_pop),
      .data_o (command),
      .empty_o(command_empty),
      .count_o(command_count)
  );

  // ---------------------------------------------------------------------
  // Command issue
  // ---------------------------------------------------------------------

  typedef enum logic [2:0] {
    ATOMIC_IDLE,
    ATOMIC_DRAIN,
    ATOMIC_READ,
    ATOMIC_WRITE,
    ATOMIC_WAIT
  } atomic_state_e;

  localparam int BeatIndexBits = OffsetBits - BeatOffsetBits;
  typedef logic [BeatIndexBits-1:0] beat_index_t;

  atomic_state_e atomic_q;
  logic     [2:0] earlier_writes_q;
  logic           waiting_valid_q;
  head_t          waiting_head_q;
  operand_t       waiting_operand_q;
  logic     [2:0] waiting_writes_q;
  logic           promote;
  logic     ar_valid_q;
  axi_ar_t  ar_q;
  logic     aw_valid_q;
  axi_aw_t  aw_q;
  logic     ar_free;
  logic     aw_free;

  logic     read_record_full;
  logic     read_record_empty;
  logic     read_record_push;
  record_t  read_record_in;
  record_t  read_record;
  logic     read_record_pop;
  logic     write_record_full;
  logic     write_record_empty;
  logic     write_record_push;
  record_t  write_record_in;
  record_t  write_record;
  logic     write_record_pop;
  logic     wjob_full;
  logic     wjob_empty;
  logic     wjob_push;
  wjob_t    wjob_in;
  wjob_t    wjob;
  logic     wjob_pop;
  logic     error_full;
  logic     error_push_command;

  // Atomic in progress
  head_t    atomic_head_q;
  operand_t atomic_operand_q;
  logic     atomic_read_done;
  logic     atomic_read_ok;
  logic     atomic_write_done;
  data_t    atomic_data;
  strb_t    atomic_strobe;

  assign ar_free = !ar_valid_q || mem_ar_ready_i;
  assign aw_free = !aw_valid_q || mem_aw_ready_i;

  // Later requests that touch the word of the atomic in progress, or of
  // the one waiting behind it, wait for that atomic's write's B
  beat_index_t command_beat;
  beat_index_t atomic_distance;
  beat_index_t waiting_distance;
  logic        word_blocked;

  assign command_beat = command.head.addr[OffsetBits-1:BeatOffsetBits];
  assign atomic_distance = atomic_head_q.addr[OffsetBits-1:BeatOffsetBits] - command_beat;
  assign waiting_distance = waiting_head_q.addr[OffsetBits-1:BeatOffsetBits] - command_beat;
  assign word_blocked =
      ((atomic_q != ATOMIC_IDLE) && (atomic_distance <= beat_index_t'(command.head.len))) ||
      (waiting_valid_q && (waiting_distance <= beat_index_t'(command.head.len)));

  logic issue_read;
  logic issue_write;
  logic take_atomic;
  logic issue_error;
  logic issue_atomic_read;
  logic issue_atomic_write;

  // The atomic's own AR and AW go ahead of later commands on their
  // channel. An atomic with no earlier write left reads as it moves in.
  head_t read_head;

  assign read_head = promote ? waiting_head_q : atomic_head_q;
  assign issue_atomic_read = ((atomic_q == ATOMIC_DRAIN && earlier_writes_q == '0) ||
      (promote && waiting_writes_q == '0)) && ar_free && !read_record_full;
  assign issue_atomic_write = ((atomic_q == ATOMIC_WRITE) ||
      (atomic_q == ATOMIC_READ && atomic_read_done && atomic_read_ok)) && aw_free &&
      !write_record_full && !wjob_full;

  assign issue_read = !command_empty && command.command == CMD_READ && !word_blocked &&
      ar_free && !read_record_full && !issue_atomic_read;
  assign issue_write = !command_empty && command.command == CMD_WRITE && !word_blocked &&
      aw_free && !write_record_full && !wjob_full && !issue_atomic_write;
  assign take_atomic = !command_empty && command.command == CMD_ATOMIC && !waiting_valid_q;
  assign promote = waiting_valid_q && (atomic_q == ATOMIC_IDLE);
  assign issue_error = !command_empty && command.command == CMD_ERROR && !error_full;

  assign command_pop = issue_read || issue_write || take_atomic || issue_error;
  assign error_push_command = issue_error;

  assign read_record_push = issue_read || issue_atomic_read;
  assign read_record_in = issue_atomic_read ?
      '{head: read_head, atomic: 1'b1} :
      '{head: command.head, atomic: 1'b0};
  assign write_record_push = issue_write || issue_atomic_write;
  assign write_record_in = issue_atomic_write ?
      '{head: atomic_head_q, atomic: 1'b1} :
      '{head: command.head, atomic: 1'b0};
  assign wjob_push = issue_write || issue_atomic_write;
  assign wjob_in = issue_atomic_write ?
      '{atomic: 1'b1, slot: '0, len: '0, strobed: 1'b0} :
      '{atomic: 1'b0, slot: command.slot, len: command.head.len, strobed: command.head.strobed};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_q          <= ATOMIC_IDLE;
      earlier_writes_q  <= '0;
      waiting_valid_q   <= 1'b0;
      waiting_head_q    <= '0;
      waiting_operand_q <= '0;
      waiting_writes_q  <= '0;
      ar_valid_q        <= 1'b0;
      ar_q              <= '0;
      aw_valid_q        <= 1'b0;
      aw_q              <= '0;
      atomic_head_q     <= '0;
      atomic_operand_q  <= '0;
    end else begin
      if (mem_ar_ready_i) ar_valid_q <= 1'b0;
      if (mem_aw_ready_i) aw_valid_q <= 1'b0;

      if (issue_read) begin
        ar_valid_q <= 1'b1;
        ar_q <= '{
            id: '0,
            addr: sram_address(command.head.addr[OffsetBits-1:0]),
            len: 8'(command.head.len),
            size: SizeFull,
            burst: BurstIncr
        };
      end

      if (issue_write) begin
        aw_valid_q <= 1'b1;
        aw_q <= '{
            id: '0,
            addr: sram_address(command.head.addr[OffsetBits-1:0]),
            len: 8'(command.head.len),
            size: SizeFull,
            burst: BurstIncr,
            user: ATOMIC_NONE
        };
      end

      // An atomic waits aside until the one in progress has finished.
      // Writes in flight when it is taken are its earlier ones, and their
      // B responses come back ahead of any later write's.
      if (take_atomic) begin
        waiting_valid_q   <= 1'b1;
        waiting_head_q    <= command.head;
        waiting_operand_q <= command.operand;
        waiting_writes_q  <= write_record_count - 3'(write_record_pop);
      end else if (write_record_pop && waiting_writes_q != '0) begin
        waiting_writes_q <= waiting_writes_q - 1'b1;
      end

      if (promote) begin
        waiting_valid_q  <= 1'b0;
        waiting_writes_q <= '0;
        atomic_head_q    <= waiting_head_q;
        atomic_operand_q <= waiting_operand_q;
        earlier_writes_q <= waiting_writes_q -
            3'(write_record_pop && waiting_writes_q != '0);
        atomic_q         <= ATOMIC_DRAIN;
      end else if (write_record_pop && earlier_writes_q != '0) begin
        earlier_writes_q <= earlier_writes_q - 1'b1;
      end

      if (issue_atomic_read) begin
        ar_valid_q <= 1'b1;
        ar_q <= '{
            id: '0,
            addr: sram_address(read_head.addr[OffsetBits-1:0]) & BeatMask,
            len: '0,
            size: SizeFull,
            burst: BurstIncr
        };
        atomic_q <= ATOMIC_READ;
      end

      if (atomic_read_done) begin
        atomic_q <= atomic_read_ok ? ATOMIC_WRITE : ATOMIC_IDLE;
      end

      if (issue_atomic_write) begin
        aw_valid_q <= 1'b1;
        aw_q <= '{
            id: '0,
            addr: sram_address(atomic_head_q.addr[OffsetBits-1:0]) & BeatMask,
            len: '0,
            size: SizeFull,
            burst: BurstIncr,
            user: ATOMIC_NONE
        };
        atomic_q <= ATOMIC_WAIT;
      end

      if (atomic_write_done) atomic_q <= ATOMIC_IDLE;
    end
  end

  assign mem_ar_valid_o = ar_valid_q;
  assign mem_ar_o       = ar_q;
  assign mem_aw_valid_o = aw_valid_q;
  assign mem_aw_o       = aw_q;

  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(record_t)
  ) u_read_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (read_record_push),
      .data_i (read_record_in),
      .full_o (read_record_full),
      .pop_i  (read_record_pop),
      .data_o (read_record),
      .empty_o(read_record_empty),
      .count_o(read_record_count)
  );

  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(record_t)
  ) u_write_records (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (write_record_push),
      .data_i (write_record_in),
      .full_o (write_record_full),
      .pop_i  (write_record_pop),
      .data_o (write_record),
      .empty_o(write_record_empty),
      .count_o(write_record_count)
  );

  lny_fifo #(
      .Depth (2),
      .data_t(wjob_t)
  ) u_wjobs (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wjob_push),
      .data_i (wjob_in),
      .full_o (wjob_full),
      .pop_i  (wjob_pop),
      .data_o (wjob),
      .empty_o(wjob_empty),
      .count_o(wjob_count)
  );

  // ---------------------------------------------------------------------
  // W beats
  // ---------------------------------------------------------------------

  beat_t wbeat_q;
  logic wissue;
  logic wissue_last;
  logic wpipe_valid_q;
  logic wpipe_ram_q;
  axi_w_t wpipe_q;
  axi_w_t w_push;
  logic [2:0] w_count;
  logic w_full;
  logic w_empty;

  assign wissue = !wjob_empty && (int'(w_count) + int'(wpipe_valid_q) < QueueDepth);
  assign wissue_last = wissue && (wbeat_q == wjob.len);
  assign wjob_pop = wissue_last;
  assign slot_done = wissue_last && !wjob.atomic;
  assign buffer_read = wissue && !wjob.atomic;
  assign buffer_read_address = {wjob.slot, wbeat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbeat_q       <= '0;
      wpipe_valid_q <= 1'b0;
      wpipe_ram_q   <= 1'b0;
      wpipe_q       <= '0;
    end else begin
      wpipe_valid_q <= wissue;
      if (wissue) begin
        wbeat_q      <= wissue_last ? '0 : wbeat_q + 1'b1;
        wpipe_ram_q  <= !wjob.atomic;
        wpipe_q.last <= wissue_last;
        if (wjob.atomic) begin
          wpipe_q.data <= atomic_data;
          wpipe_q.strb <= atomic_strobe;
        end else begin
          wpipe_q.data <= '0;
          wpipe_q.strb <= wjob.strobed ? strobe_q[wjob.slot][wbeat_q[LenBits-1]][wbeat_q[LenBits-2:0]] : '1;
        end
      end
    end
  end

  always_comb begin
    w_push = wpipe_q;
    if (wpipe_ram_q) w_push.data = buffer_read_data;
  end

  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(axi_w_t)
  ) u_w_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (wpipe_valid_q),
      .data_i (w_push),
      .full_o (w_full),
      .pop_i  (mem_w_valid_o && mem_w_ready_i),
      .data_o (mem_w_o),
      .empty_o(w_empty),
      .count_o(w_count)
  );

  assign mem_w_valid_o = !w_empty;

  // Responses
  lny_ni_mgr_rsp u_rsp (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .active_i             (active_i),
      .tile_xy_i            (tile_xy_i),
      .read_record_valid_i  (!read_record_empty),
      .read_record_head_i   (read_record.head),
      .read_record_atomic_i (read_record.atomic),
      .read_record_pop_o    (read_record_pop),
      .write_record_valid_i (!write_record_empty),
      .write_record_head_i  (write_record.head),
      .write_record_atomic_i(write_record.atomic),
      .write_record_pop_o   (write_record_pop),
      .mem_b_valid_i        (mem_b_valid_i),
      .mem_b_i              (mem_b_i),
      .mem_r_i              (mem_r_i),
      .mem_b_ready_o        (mem_b_ready_o),
      .mem_r_valid_i        (mem_r_valid_i),
      .mem_r_ready_o        (mem_r_ready_o),
      .atomic_read_wait_i   (atomic_q == ATOMIC_READ),
      .atomic_write_wait_i  (atomic_q == ATOMIC_WAIT),
      .atomic_head_i        (atomic_head_q),
      .atomic_operand_i     (atomic_operand_q),
      .atomic_read_done_o   (atomic_read_done),
      .atomic_read_ok_o     (atomic_read_ok),
      .atomic_write_done_o  (atomic_write_done),
      .atomic_data_o        (atomic_data),
      .atomic_strobe_o      (atomic_strobe),
      .error_push_i         (error_push_command),
      .error_head_i         (command.head),
      .error_full_o         (error_full),
      .guard_valid_i        (guard_valid_i),
      .guard_head_i         (guard_head_i),
      .guard_ready_o        (guard_ready_o),
      .rsp_valid_o          (rsp_valid_o),
      .rsp_flit_o           (rsp_flit_o),
      .rsp_pop_i            (rsp_pop_i),
      .error_sent_o         (error_sent_o)
  );

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(command_count) <= QueueDepth && int'(read_record_count) <= QueueDepth)
  else $error("lny_ni_mgr: queue past its depth");

  // A W job leaves before its write's B, so every job has a record
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(wjob_count) <= int'(write_record_count))
  else $error("lny_ni_mgr: W job without a write in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(earlier_writes_q) <= int'(write_record_count))
  else $error("lny_ni_mgr: atomic waits for more writes than are in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      atomic_q == ATOMIC_IDLE |-> earlier_writes_q == '0)
  else $error("lny_ni_mgr: earlier-write count left over");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(waiting_writes_q) <= int'(write_record_count) && (!waiting_valid_q -> waiting_writes_q == '0))
  else $error("lny_ni_mgr: waiting atomic counts writes that are not in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(pop_o))
  else $error("lny_ni_mgr: more than one VC popped");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_o & ~valid_i) == '0)
  else $error("lny_ni_mgr: pop of an empty VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(slots_used_q) <= MgrSlots)
  else $error("lny_ni_mgr: write slots overused");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wpipe_valid_q |-> !w_full)
  else $error("lny_ni_mgr: W queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_ar_valid_o && !mem_ar_ready_i |=>
      mem_ar_valid_o && $stable(
      mem_ar_o
  ))
  else $error("lny_ni_mgr: AR changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mem_aw_valid_o && !mem_aw_ready_i |=>
      mem_aw_valid_o && $stable(
      mem_aw_o
  ))
  else $error("lny_ni_mgr: AW changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      open_q && take && write_beat |-> beat_q <= take_head_q.len)
  else $error("lny_ni_mgr: write packet longer than its length");

endmodule
