// Request side of the network interface subordinate port
//
// AR and AW are registered with their handshake time, decoded and given
// tags. A read becomes a one-flit request at once. Write bursts are
// buffered whole in one of four slots, so the packet can carry its strobe
// flits ahead of the data and leave without gaps, and two slots can hold
// parked writes while the ordering decision lets others pass. Requests
// that cannot enter the network complete locally through the tag tables.


module lny_ni_req
  import lny_pkg::*;
#(
    parameter  int WriteSlots     = 4,
    parameter  int TimeoutBits    = 25,
    localparam int ReadInfoBits   = $bits(tile_xy_t) + 1 + TagBits + 8,
    localparam int WriteInfoBits  = $bits(tile_xy_t),
    localparam int ReadCountBits  = $clog2(ReadTags + 1),
    localparam int WriteCountBits = $clog2(WriteTags + 1),
    localparam int IdCount        = 2 ** IdBits
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              active_i,
    input  logic                                              quiet_hold_i,
    input  tile_xy_t                                          tile_xy_i,
    input  tile_xy_t                                          mesh_max_i,
    input  logic                                              epoch_i,
    input  logic      [   TimeoutBits-1:0]                    now_i,
    input  issue_t                                            stamp_i,
    // Core channels
    input  logic                                              ar_valid_i,
    input  axi_ar_t                                           ar_i,
    output logic                                              ar_ready_o,
    input  logic                                              aw_valid_i,
    input  axi_aw_t                                           aw_i,
    output logic                                              aw_ready_o,
    input  logic                                              w_valid_i,
    input  axi_w_t                                            w_i,
    output logic                                              w_ready_o,
    // Read tags
    output logic                                              read_alloc_o,
    output logic      [        IdBits-1:0]                    read_alloc_id_o,
    output logic      [  ReadInfoBits-1:0]                    read_alloc_info_o,
    output logic                                              read_alloc_network_o,
    output logic      [   TimeoutBits-1:0]                    read_alloc_start_o,
    output issue_t                                            read_alloc_stamp_o,
    input  logic                                              read_alloc_ready_i,
    input  logic      [       TagBits-1:0]                    read_tag_i,
    input  logic      [       GenBits-1:0]                    read_gen_i,
    input  logic      [ ReadCountBits-1:0]                    read_in_use_i,
    output logic      [               1:0]                    read_complete_o,
    output logic      [               1:0][      TagBits-1:0] read_complete_tag_o,
    output axi_resp_e [               1:0]                    read_complete_resp_o,
    // Write tags
    output logic                                              write_alloc_o,
    output logic      [        IdBits-1:0]                    write_alloc_id_o,
    output logic      [ WriteInfoBits-1:0]                    write_alloc_info_o,
    output logic                                              write_alloc_network_o,
    output logic      [   TimeoutBits-1:0]                    write_alloc_start_o,
    output issue_t                                            write_alloc_stamp_o,
    input  logic                                              write_alloc_ready_i,
    input  logic      [       TagBits-1:0]                    write_tag_i,
    input  logic      [       GenBits-1:0]                    write_gen_i,
    input  logic      [WriteCountBits-1:0]                    write_in_use_i,
    output logic                                              write_complete_o,
    output logic      [       TagBits-1:0]                    write_complete_tag_o,
    output axi_resp_e                                         write_complete_resp_o,
    input  logic      [     WriteTags-1:0]                    write_done_i,
    input  logic      [     WriteTags-1:0][       IdBits-1:0] write_ids_i,
    input  tile_xy_t  [     WriteTags-1:0]                    write_dsts_i,
    input  logic      [       IdCount-1:0]                    write_id_live_i,
    input  logic      [               1:0]                    write_answered_i,
    input  logic      [               1:0][      TagBits-1:0] write_answered_tag_i,
    // Request packets
    output logic                                              read_valid_o,
    output head_t                                             read_head_o,
    input  logic                                              read_pop_i,
    output logic                                              write_valid_o,
    output flit_t                                             write_flit_o,
    input  logic                                              write_pop_i,
    input  logic                                              write_sent_i,
    // Ordering status
    output logic      [               1:0]                    ordered_open_o,
    output logic      [               1:0][ReadCountBits-1:0] ordered_count_o,
    output logic                                              parked_o
);

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [LenBits-1:0] beat_t;

  typedef struct packed {
    tile_xy_t   dst;
    logic       atomic;
    tag_t       write_tag;
    logic [7:0] len;
  } read_info_t;

  typedef struct packed {
    head_t     head;
    tag_t      write_tag;
    tag_t      read_tag;
    logic      atomic;
    axi_resp_e resp;
  } aw_entry_t;

  localparam int WriteSlotBits = (WriteSlots > 1) ? $clog2(WriteSlots) : 1;
  localparam int BufferBeats = WriteSlots * MaxBurst;
  localparam int BufferAddrBits = $clog2(BufferBeats);
  localparam int StagingDepth = 4;
  localparam int HighAddrBits = AddrBits - OffsetBits - 2 * CoordBits;

  localparam logic [7:0] MaxLen = 8'(MaxBurst - 1);

  typedef logic [WriteSlotBits-1:0] slot_t;
  typedef logic [BeatsPerStrbFlit-1:0][StrbBits-1:0] strobe_flit_t;

  typedef struct packed {
    head_t head;
    tag_t  tag;
    slot_t slot;
  } ready_entry_t;

  // Address decode
  function automatic logic addr_outside(logic [HighAddrBits-1:0] high, tile_xy_t tile,
                                        tile_xy_t mesh_max);
    return (high != '0) || (tile.x > mesh_max.x) || (tile.y > mesh_max.y);
  endfunction

  function automatic logic burst_unsupported(logic [7:0] len, logic [2:0] size, logic [1:0] burst);
    return (len > MaxLen) || (size != SizeFull) || (burst != BurstIncr);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  logic       [                     1:0] read_queue_count;
  logic       [                     1:0] aw_wait_count;
  logic                                  ready_full;
  logic       [$clog2(WriteSlots+1)-1:0] ready_count;
  // verilator lint_on UNUSEDSIGNAL

  // AR stage
  axi_ar_t                               ar_q;
  logic                                  ar_valid_q;
  issue_t                                ar_stamp_q;
  logic                                  ar_epoch_q;
  logic       [         TimeoutBits-1:0] ar_start_q;
  axi_resp_e                             ar_resp;
  logic                                  ar_go;
  logic                                  read_full;
  logic                                  read_empty;
  head_t                                 read_head;
  read_info_t                            ar_info;

  // AW stage
  axi_aw_t                               aw_q;
  logic                                  aw_valid_q;
  issue_t                                aw_stamp_q;
  logic                                  aw_epoch_q;
  logic       [         TimeoutBits-1:0] aw_start_q;
  logic                                  aw_atomic;
  axi_resp_e                             aw_resp;
  logic                                  aw_go;
  logic                                  aw_wait_full;
  logic                                  aw_wait_empty;
  aw_entry_t                             aw_entry;
  aw_entry_t                             aw_wait;
  read_info_t                            atomic_info;

  tile_xy_t                              ar_dst;
  tile_xy_t                              aw_dst;

  assign ar_dst = tile_xy_t'(ar_q.addr[OffsetBits+:2*CoordBits]);
  assign aw_dst = tile_xy_t'(aw_q.addr[OffsetBits+:2*CoordBits]);

  always_comb begin
    if (addr_outside(ar_q.addr[AddrBits-1-:HighAddrBits], ar_dst, mesh_max_i))
      ar_resp = RESP_DECERR;
    else if (burst_unsupported(ar_q.len, ar_q.size, ar_q.burst)) ar_resp = RESP_SLVERR;
    else ar_resp = RESP_OKAY;
  end

  assign ar_go = ar_valid_q && read_alloc_ready_i && (ar_resp != RESP_OKAY || !read_full);

  // Any AWUSER but ATOMIC_NONE is answered as an atomic, the reserved
  // code 3 included, because the core will be waiting for an R beat.
  assign aw_atomic = aw_q.user != ATOMIC_NONE;

  always_comb begin
    if (addr_outside(aw_q.addr[AddrBits-1-:HighAddrBits], aw_dst, mesh_max_i))
      aw_resp = RESP_DECERR;
    else if (burst_unsupported(
            aw_q.len, aw_q.size, aw_q.burst
        ) || (aw_q.user != ATOMIC_NONE && aw_q.len != '0) || (aw_q.user == atomic_e'(2'd3)))
      aw_resp = RESP_SLVERR;
    else aw_resp = RESP_OKAY;
  end

  // An atomic takes its read tag after any AR already in the AR stage,
  // and holds off new ARs until it has it, so the read order of an ID
  // follows the handshake order.
  assign aw_go = aw_valid_q && write_alloc_ready_i && !aw_wait_full &&
      (!aw_atomic || (read_alloc_ready_i && !ar_valid_q));

  // Tag claims. A request in the AR or AW stage counts as holding its
  // tags, so a handshake happens only while a tag is left for it.
  typedef logic [ReadCountBits+1:0] read_claims_t;
  typedef logic [WriteCountBits:0] write_claims_t;

  localparam read_claims_t ReadLimit = read_claims_t'(ReadTags);
  localparam write_claims_t WriteLimit = write_claims_t'(WriteTags);

  read_claims_t  read_claims;
  write_claims_t write_claims;
  logic          read_tag_left;
  logic          write_tag_left;
  logic          order_stopped;

  assign read_claims = read_claims_t'(read_in_use_i) + read_claims_t'(ar_valid_q) +
      read_claims_t'(aw_valid_q && aw_atomic);
  assign write_claims = write_claims_t'(write_in_use_i) + write_claims_t'(aw_valid_q);
  assign read_tag_left = read_claims < ReadLimit;
  assign write_tag_left = write_claims < WriteLimit;

  // Neither ready looks at a valid. An atomic taken while no read tag is
  // left waits in the AW stage for one, and ARs wait behind it. A quiet
  // drain takes no request, so nothing of the new epoch is sent before
  // the old bank is released. While the ordering decision is stopped on a
  // full park buffer no AW is taken either, so no deadline starts behind it.
  assign ar_ready_o = active_i && !quiet_hold_i && (!ar_valid_q || ar_go) && read_tag_left &&
      !(aw_valid_q && aw_atomic && !aw_go);
  assign aw_ready_o = active_i && !quiet_hold_i && (!aw_valid_q || aw_go) && write_tag_left &&
      !order_stopped;

  // The deadline, the stamp and the epoch are taken at the handshake
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_q       <= '0;
      ar_stamp_q <= '0;
      ar_epoch_q <= 1'b0;
      ar_start_q <= '0;
      aw_valid_q <= 1'b0;
      aw_q       <= '0;
      aw_stamp_q <= '0;
      aw_epoch_q <= 1'b0;
      aw_start_q <= '0;
    end else begin
      if (ar_ready_o) begin
        ar_valid_q <= ar_valid_i;
        if (ar_valid_i) begin
          ar_q       <= ar_i;
          ar_stamp_q <= stamp_i;
          ar_epoch_q <= epoch_i;
          ar_start_q <= now_i;
        end
      end else if (ar_go) begin
        ar_valid_q <= 1'b0;
      end
      if (aw_ready_o) begin
        aw_valid_q <= aw_valid_i;
        if (aw_valid_i) begin
          aw_q       <= aw_i;
          aw_stamp_q <= stamp_i;
          aw_epoch_q <= epoch_i;
          aw_start_q <= now_i;
        end
      end else if (aw_go) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // Read tag allocation
  assign ar_info = '{dst: ar_dst, atomic: 1'b0, write_tag: '0, len: ar_q.len};
  assign atomic_info = '{dst: aw_dst, atomic: 1'b1, write_tag: write_tag_i, len: '0};

  assign read_alloc_o = ar_go || (aw_go && aw_atomic);
  assign read_alloc_id_o = ar_valid_q ? ar_q.id : aw_q.id;
  assign read_alloc_info_o = ar_valid_q ? ar_info : atomic_info;
  assign read_alloc_network_o = ar_valid_q ? (ar_resp == RESP_OKAY) : (aw_resp == RESP_OKAY);
  assign read_alloc_start_o = ar_valid_q ? ar_start_q : aw_start_q;
  assign read_alloc_stamp_o = ar_valid_q ? ar_stamp_q : aw_stamp_q;

  assign read_complete_o[0] = ar_go && (ar_resp != RESP_OKAY);
  assign read_complete_tag_o[0] = read_tag_i;
  assign read_complete_resp_o[0] = ar_resp;

  // Read request packets
  always_comb begin
    read_head            = '0;
    read_head.base.kind  = KIND_READ_REQ;
    read_head.base.epoch = ar_epoch_q;
    read_head.base.src   = tile_xy_i;
    read_head.base.dst   = ar_dst;
    read_head.id         = ar_q.id;
    read_head.tag        = read_tag_i;
    read_head.gen        = read_gen_i;
    read_head.len        = beat_t'(ar_q.len);
    read_head.addr       = ar_q.addr[OffsetBits-1:0];
    read_head.stamp      = ar_stamp_q;
  end

  lny_fifo #(
      .Depth (2),
      .data_t(head_t)
  ) u_read_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (ar_go && (ar_resp == RESP_OKAY)),
      .data_i (read_head),
      .full_o (read_full),
      .pop_i  (read_pop_i),
      .data_o (read_head_o),
      .empty_o(read_empty),
      .count_o(read_queue_count)
  );

  assign read_valid_o          = !read_empty;

  // Write tag allocation
  assign write_alloc_o         = aw_go;
  assign write_alloc_id_o      = aw_q.id;
  assign write_alloc_info_o    = aw_dst;
  assign write_alloc_network_o = (aw_resp == RESP_OKAY) && !aw_atomic;
  assign write_alloc_start_o   = aw_start_q;
  assign write_alloc_stamp_o   = aw_stamp_q;

  always_comb begin
    aw_entry                 = '0;
    aw_entry.head.base.kind  = aw_atomic ? KIND_ATOMIC_REQ : KIND_WRITE_REQ;
    aw_entry.head.base.epoch = aw_epoch_q;
    aw_entry.head.base.src   = tile_xy_i;
    aw_entry.head.base.dst   = aw_dst;
    aw_entry.head.id         = aw_q.id;
    aw_entry.head.tag        = aw_atomic ? read_tag_i : write_tag_i;
    aw_entry.head.gen        = aw_atomic ? read_gen_i : write_gen_i;
    aw_entry.head.len        = aw_atomic ? '0 : beat_t'(aw_q.len);
    aw_entry.head.atomic_op  = aw_atomic ? aw_q.user : ATOMIC_NONE;
    aw_entry.head.addr       = aw_q.addr[OffsetBits-1:0];
    aw_entry.head.stamp      = aw_stamp_q;
    aw_entry.write_tag       = write_tag_i;
    aw_entry.read_tag        = read_tag_i;
    aw_entry.atomic          = aw_atomic;
    aw_entry.resp            = aw_resp;
  end

  // Bursts waiting for W
  logic w_fire;
  logic w_store;
  logic w_done;

  lny_fifo #(
      .Depth (2),
      .data_t(aw_entry_t)
  ) u_aw_wait (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (aw_go),
      .data_i (aw_entry),
      .full_o (aw_wait_full),
      .pop_i  (w_done),
      .data_o (aw_wait),
      .empty_o(aw_wait_empty),
      .count_o(aw_wait_count)
  );

  // W beats. A burst takes the lowest free slot with its first beat, and
  // slots come back in any order because parked writes leave late.
  logic [WriteSlots-1:0] slot_used_q;
  slot_t slot_fill_q;
  slot_t slot_pick;
  slot_t slot_fill;
  slot_t slot_done;
  logic slot_free;
  beat_t beat_q;
  logic strobe_full_q;
  strobe_flit_t [WriteSlots-1:0][1:0] strobe_q;
  logic slot_release;
  logic burst_strobed;

  always_comb begin
    slot_pick = '0;
    for (int slot = WriteSlots - 1; slot >= 0; slot--) begin
      if (!slot_used_q[slot]) slot_pick = slot_t'(slot);
    end
  end

  assign slot_free = !(&slot_used_q);
  assign slot_fill = (beat_q == '0) ? slot_pick : slot_fill_q;

  assign w_store = aw_wait.resp == RESP_OKAY;
  assign w_ready_o = active_i && !aw_wait_empty && (!w_store || beat_q != '0 || slot_free);
  assign w_fire = w_valid_i && w_ready_o;
  assign w_done = w_fire && w_i.last;
  assign burst_strobed = !aw_wait.atomic && !(strobe_full_q && (&w_i.strb));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_used_q   <= '0;
      slot_fill_q   <= '0;
      beat_q        <= '0;
      strobe_full_q <= 1'b1;
      strobe_q      <= '0;
    end else begin
      if (slot_release) slot_used_q[slot_done] <= 1'b0;
      if (w_fire && w_store) begin
        strobe_q[slot_fill][beat_q[LenBits-1]][beat_q[LenBits-2:0]] <= w_i.strb;
        beat_q <= beat_q + 1'b1;
        strobe_full_q <= strobe_full_q && (&w_i.strb);
        if (beat_q == '0) begin
          slot_used_q[slot_pick] <= 1'b1;
          slot_fill_q <= slot_pick;
        end
      end
      if (w_done) begin
        beat_q        <= '0;
        strobe_full_q <= 1'b1;
      end
    end
  end

  logic  [BufferAddrBits-1:0] buffer_read_address;
  logic                       buffer_read;
  data_t                      buffer_read_data;

  lny_ram #(
      .Depth(BufferBeats),
      .Width(DataBits)
  ) u_write_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (w_fire && w_store),
      .write_address_i({slot_fill, beat_q}),
      .write_data_i   (w_i.data),
      .read_enable_i  (buffer_read),
      .read_address_i (buffer_read_address),
      .read_data_o    (buffer_read_data)
  );

  // Local completion of bursts that never enter the network
  assign write_complete_o        = w_done && !w_store && !aw_wait.atomic;
  assign write_complete_tag_o    = aw_wait.write_tag;
  assign write_complete_resp_o   = aw_wait.resp;
  assign read_complete_o[1]      = w_done && !w_store && aw_wait.atomic;
  assign read_complete_tag_o[1]  = aw_wait.read_tag;
  assign read_complete_resp_o[1] = aw_wait.resp;

  // Bursts ready for the ordering decision, in AW order
  ready_entry_t ready_push;
  ready_entry_t ready_head;
  logic         ready_empty;
  logic         ready_pop;

  always_comb begin
    ready_push              = '{head: aw_wait.head, tag: aw_wait.write_tag, slot: slot_fill};
    ready_push.head.strobed = burst_strobed;
  end

  lny_fifo #(
      .Depth (WriteSlots),
      .data_t(ready_entry_t)
  ) u_ready (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (w_done && w_store),
      .data_i (ready_push),
      .full_o (ready_full),
      .pop_i  (ready_pop),
      .data_o (ready_head),
      .empty_o(ready_empty),
      .count_o(ready_count)
  );

  logic  go_valid;
  head_t go_head;
  slot_t go_slot;

  lny_ni_order #(
      .BufferSlotBits(WriteSlotBits),
      .Depth         (WriteSlots)
  ) u_order (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_i        (aw_go),
      .alloc_network_i(aw_resp == RESP_OKAY),
      .alloc_tag_i    (write_tag_i),
      .alloc_id_i     (aw_q.id),
      .alloc_dst_i    (aw_dst),
      .done_i         (write_done_i),
      .id_i           (write_ids_i),
      .dst_i          (write_dsts_i),
      .id_live_i      (write_id_live_i),
      .answered_i     (write_answered_i),
      .answered_tag_i (write_answered_tag_i),
      .burst_valid_i  (!ready_empty),
      .burst_head_i   (ready_head.head),
      .burst_tag_i    (ready_head.tag),
      .burst_slot_i   (ready_head.slot),
      .burst_pop_o    (ready_pop),
      .go_valid_o     (go_valid),
      .go_head_o      (go_head),
      .go_slot_o      (go_slot),
      .go_pop_i       (slot_release),
      .sent_i         (write_sent_i),
      .ordered_open_o (ordered_open_o),
      .ordered_count_o(ordered_count_o),
      .parked_o       (parked_o),
      .stopped_o      (order_stopped)
  );

  assign slot_done = go_slot;

  // Packet builder: head, strobe flits, then data read from the buffer
  typedef enum logic [1:0] {
    STEP_HEAD,
    STEP_STROBE,
    STEP_DATA
  } step_e;

  step_e step_q;
  beat_t index_q;
  logic issue;
  logic issue_last;
  logic out_valid_q;
  logic out_data_q;
  flit_t out_flit_q;
  flit_t out_flit;
  logic [2:0] staging_count;
  logic staging_full;
  logic staging_empty;
  strobe_flit_t strobe_flit;
  logic last_strobe;

  assign issue = go_valid && (int'(staging_count) + int'(out_valid_q) < StagingDepth);
  assign issue_last = issue && (step_q == STEP_DATA) && (index_q == go_head.len);
  assign slot_release = issue_last;
  assign buffer_read = issue && (step_q == STEP_DATA);
  assign buffer_read_address = {go_slot, index_q};
  assign last_strobe = (index_q != '0) || !go_head.len[LenBits-1];

  // Strobes of beats past the burst are sent as zero
  always_comb begin
    strobe_flit = strobe_q[go_slot][index_q[0]];
    for (int beat = 0; beat < BeatsPerStrbFlit; beat++) begin
      if ({index_q[0], 3'(beat)} > go_head.len) strobe_flit[beat] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q      <= STEP_HEAD;
      index_q     <= '0;
      out_valid_q <= 1'b0;
      out_data_q  <= 1'b0;
      out_flit_q  <= '0;
    end else begin
      out_valid_q <= issue;
      out_data_q  <= issue && (step_q == STEP_DATA);
      if (issue) begin
        out_flit_q <= '0;
        case (step_q)
          STEP_HEAD: begin
            out_flit_q.head <= 1'b1;
            out_flit_q.data <= pack_head(go_head);
            index_q         <= '0;
            step_q          <= go_head.strobed ? STEP_STROBE : STEP_DATA;
          end
          STEP_STROBE: begin
            out_flit_q.data <= data_t'(strobe_flit);
            if (last_strobe) begin
              index_q <= '0;
              step_q  <= STEP_DATA;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
          default: begin
            out_flit_q.tail <= issue_last;
            if (issue_last) begin
              index_q <= '0;
              step_q  <= STEP_HEAD;
            end else begin
              index_q <= index_q + 1'b1;
            end
          end
        endcase
      end
    end
  end

  always_comb begin
    out_flit = out_flit_q;
    if (out_data_q) out_flit.data = buffer_read_data;
  end

  lny_fifo #(
      .Depth (StagingDepth),
      .data_t(flit_t)
  ) u_ordered_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (out_valid_q),
      .data_i (out_flit),
      .full_o (staging_full),
      .pop_i  (write_pop_i),
      .data_o (write_flit_o),
      .empty_o(staging_empty),
      .count_o(staging_count)
  );

  assign write_valid_o = !staging_empty;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(read_queue_count) <= 2 && int'(aw_wait_count) <= 2)
  else $error("lny_ni_req: queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(ready_count) <= WriteSlots)
  else $error("lny_ni_req: ready queue past its depth");

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_done && w_store |-> !ready_full)
  else $error("lny_ni_req: ready queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) slot_release |-> slot_used_q[slot_done])
  else $error("lny_ni_req: write slot released while free");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire && w_store && beat_q == '0 |-> !slot_used_q[slot_pick])
  else $error("lny_ni_req: burst started in a used slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_i && !ar_ready_o |=>
      ar_valid_i && $stable(
      ar_i
  ))
  else $error("lny_ni_req: AR dropped or changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_i && !aw_ready_o |=>
      aw_valid_i && $stable(
      aw_i
  ))
  else $error("lny_ni_req: AW dropped or changed before its handshake");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_fire && w_store |-> (w_i.last == (beat_q == aw_wait.head.len)))
  else $error("lny_ni_req: WLAST does not match AWLEN");

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_q |-> !staging_full)
  else $error("lny_ni_req: staging overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_pop_i |-> !read_empty)
  else $error("lny_ni_req: read queue popped while empty");

endmodule
