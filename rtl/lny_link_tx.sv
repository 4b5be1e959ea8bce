// Link transmit side: word choice, sequencing, replay, CRC and remap
//
// Every cycle the TX register launches one word: a sync, an idle word, a
// replayed word, a new flit (with a credit riding along), a credit alone, the
// credit reload or a training message. Sequenced words go into the replay RAM
// and into a slot ring indexed by launch cycle. R cycles later the reverse
// word carries their positional ack, and a missing ack rewinds TX to that
// word. After a link-down the reload is the first sequenced word.

module lny_link_tx
  import lny_pkg::*;
  import lny_link_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic                              tx_valid_i,
    input  flit_t                             tx_flit_i,
    output logic                              tx_ready_o,
    input  credit_t                           credit_i,
    output credit_t                           credit_o,
    input  credit_t                           rx_credit_i,
    input  logic                              ack_i,
    input  logic                              peer_good_i,
    input  logic                              peer_ack_i,
    input  logic                              peer_train_i,
    input  tx_mode_e                          mode_i,
    input  train_msg_t                        train_msg_i,
    input  logic                              train_invert_i,
    input  vc_occupancy_t                     occupancy_i,
    input  logic                              reload_launch_i,
    input  wire_map_t                         map_i,
    input  logic          [SlotIndexBits-1:0] round_trip_i,
    input  logic                              discard_i,
    input  logic                              clear_i,
    input  logic                              pause_i,
    input  logic                              resume_i,
    input  logic                              credit_enable_i,
    input  logic                              ready_gate_i,
    input  logic          [              7:0] retry_limit_i,
    input  logic                              sync_tx_valid_i,
    input  sync_msg_t                         sync_tx_msg_i,
    output logic                              sync_tx_ready_o,
    output link_wires_t                       tx_wires_o,
    output logic                              queue_empty_o,
    output logic                              sent_o,
    output vc_t                               sent_vc_o,
    output logic                              rewind_o,
    output logic                              retry_exceeded_o
);

  localparam int QueueDepth = 4;
  localparam int QueueCountBits = $clog2(QueueDepth + 1);
  localparam int CrcWidth = WordBits - 16;
  localparam int SyncBits = $bits(sync_msg_t);
  localparam int EntryBits = $bits(replay_entry_t);
  localparam int GapBits = $clog2(SyncGap + 1);
  localparam int VcSlots = 2 ** VcBits;
  localparam logic [SeqBits-1:0] WindowSize = SeqBits'(ReplayFlits);
  localparam logic [QueueCountBits-1:0] QueueCountOne = QueueCountBits'(1);
  localparam logic [GapBits-1:0] GapOne = GapBits'(1);

  // Input queue
  logic                               queue_push;
  logic                               queue_pop;
  logic                               queue_full;
  logic                               queue_empty;
  flit_t                              queue_flit;
  logic          [QueueCountBits-1:0] queue_count;
  logic          [QueueCountBits-1:0] queue_count_next;
  logic                               ready_q;

  // Word choice
  logic                               run;
  logic                               sequencing;
  logic                               sync_take;
  logic                               slot_free;
  logic                               replay_launch;
  logic                               new_slot;
  logic                               window_open;
  flit_t                              candidate;
  logic                               candidate_valid;
  logic                               discard_flit;
  logic                               send_flit;
  logic                               send_credit_only;
  logic                               data_launch;
  logic                               sequenced_launch;
  logic                               credit_used;
  vc_t                                credit_vc;
  logic                               credit_from_input;
  logic                               best_effort;
  logic                               queue_best_effort;
  link_word_t                         word;
  link_word_t                         word_with_crc;
  logic          [              15:0] crc;
  link_wires_t                        wires_next;
  link_wires_t                        wires_q;
  replay_entry_t                      launched_entry;

  // Sequencing and replay
  logic          [       SeqBits-1:0] next_seq_q;
  logic          [       SeqBits-1:0] ack_seq_q;
  logic          [       SeqBits-1:0] outstanding;
  logic                               replaying_q;
  logic          [       SeqBits-1:0] replay_seq_q;
  logic                               ram_valid_q;
  logic          [       SeqBits-1:0] ram_seq_q;
  logic                               ram_reload;
  logic                               read_issue;
  logic                               replay_done;
  logic          [       SeqBits-1:0] replay_start;
  replay_entry_t                      ram_entry;
  logic          [     EntryBits-1:0] ram_read_data;

  // Slot ring
  logic          [     SlotCount-1:0] slot_valid_q;
  logic          [       SeqBits-1:0] slot_seq_q        [SlotCount];
  logic          [ SlotIndexBits-1:0] tick_q;
  logic          [ SlotIndexBits-1:0] check_index;
  logic                               check_valid;
  logic                               acked;
  logic                               rewind;
  logic                               peer_ack;
  logic                               forget_slots;
  logic          [               7:0] retry_count_q;

  // Credits and packets
  logic          [       OccBits-1:0] credit_count_q    [  VcCount];
  logic          [       VcCount-1:0] credit_waiting;
  logic          [       VcCount-1:0] credit_grant;
  logic                               credit_granted;
  logic          [       VcSlots-1:0] open_q;
  logic          [       VcSlots-1:0] cut_q;
  logic          [       VcSlots-1:0] open_next;
  logic          [       VcSlots-1:0] cut_next;
  logic          [       GapBits-1:0] gap_q;
  logic                               sync_ready_q;
  logic                               sent_q;
  vc_t                                sent_vc_q;

  // New flits and credits only leave on an up link. While reloading, TX
  // launches the reload word and replays it until it is acknowledged.
  assign run = (mode_i == TX_RUN);
  assign sequencing = run || (mode_i == TX_RELOAD);

  // Input queue. Discards only come from the queue, so credit_o does not
  // depend on tx_valid_i in the same cycle.
  lny_fifo #(
      .Depth (QueueDepth),
      .data_t(flit_t)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (queue_push),
      .data_i (tx_flit_i),
      .full_o (queue_full),
      .pop_i  (queue_pop),
      .data_o (queue_flit),
      .empty_o(queue_empty),
      .count_o(queue_count)
  );

  assign candidate_valid = !queue_empty || tx_valid_i;
  assign candidate = queue_empty ? tx_flit_i : queue_flit;

  // Packet tracking covers the best-effort VCs, whose packets can span a
  // link-down. The scheduled VC has one-flit packets with tail as the late mark.
  assign best_effort = !vc_is_sched(candidate.vc) && (candidate.vc != VcNone);
  assign queue_best_effort = !vc_is_sched(queue_flit.vc) && (queue_flit.vc != VcNone);

  assign discard_flit = !queue_empty && !rx_credit_i.valid &&
      (discard_i || (queue_best_effort && cut_q[queue_flit.vc]));

  // Word slots, in priority order
  assign sync_take = sync_tx_valid_i && sync_tx_ready_o;
  assign slot_free = sequencing && !sync_take && (gap_q == '0);
  assign replay_launch = slot_free && ram_valid_q;
  assign new_slot = slot_free && !replaying_q;
  assign outstanding = next_seq_q - ack_seq_q;
  assign window_open = (outstanding < WindowSize);

  assign send_flit = run && new_slot && window_open && candidate_valid && !discard_i &&
      !(best_effort && cut_q[candidate.vc]);
  assign send_credit_only = run && new_slot && window_open && !send_flit &&
      (credit_granted || (credit_i.valid && credit_enable_i));
  assign data_launch = send_flit || send_credit_only;
  assign sequenced_launch = data_launch || reload_launch_i;

  assign queue_push = tx_valid_i && !(queue_empty && send_flit);
  assign queue_pop = !queue_empty && (send_flit || discard_flit);

  // Credits: queued counts first, round robin, then the one arriving now
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_credit_waiting
    assign credit_waiting[vc] = (credit_count_q[vc] != '0);
  end

  lny_rr_arb #(
      .Count(VcCount)
  ) u_credit_arb (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .request_i (credit_waiting),
      .priority_i('0),
      .advance_i (data_launch),
      .grant_o   (credit_grant),
      .granted_o (credit_granted)
  );

  always_comb begin
    credit_vc = VcNone;
    credit_from_input = 1'b0;
    for (int vc = 0; vc < VcCount; vc++) begin
      if (credit_grant[vc]) credit_vc = vc_t'(vc);
    end
    if (!credit_granted && credit_i.valid && credit_enable_i) begin
      credit_vc = credit_i.vc;
      credit_from_input = 1'b1;
    end
  end

  assign credit_used = data_launch && (credit_granted || credit_from_input);

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_credit_count
    logic arrive;
    logic leave;

    assign arrive = credit_i.valid && credit_enable_i && (credit_i.vc == vc_t'(vc)) &&
        !(credit_used && credit_from_input);
    assign leave = credit_used && credit_granted && credit_grant[vc];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_count_q[vc] <= '0;
      end else if (clear_i) begin
        credit_count_q[vc] <= '0;
      end else if (arrive && !leave) begin
        credit_count_q[vc] <= credit_count_q[vc] + 1'b1;
      end else if (leave && !arrive) begin
        credit_count_q[vc] <= credit_count_q[vc] - 1'b1;
      end
    end
  end

  // Word
  always_comb begin
    word = '0;
    word.sideband.vc = VcNone;
    word.sideband.credit = VcNone;
    word.sideband.ack = ack_i;
    word.sideband.ctrl = 1'b1;
    word.data[3:0] = CTRL_IDLE;
    launched_entry = '0;

    if (sync_take && run) begin
      word.data = data_t'(SyncBits'(sync_tx_msg_i));
      word.data[3:0] = CTRL_SYNC;
    end else if (replay_launch) begin
      word.sideband.ctrl = ram_reload;
      word.sideband.seq = ram_seq_q;
      word.sideband.vc = ram_entry.vc;
      word.sideband.head = ram_entry.head;
      word.sideband.tail = ram_entry.tail || vc_is_sched(ram_entry.vc);
      word.sideband.credit = ram_entry.credit;
      word.data = ram_entry.data;
    end else if (sequenced_launch) begin
      word.sideband.ctrl = 1'b0;
      word.sideband.seq = next_seq_q;
      word.sideband.credit = credit_vc;
      word.data = '0;
      if (reload_launch_i) begin
        word.sideband.ctrl = 1'b1;
        word.sideband.credit = VcNone;
        word.data = data_t'(reload_msg_t'{occupancy: occupancy_i, kind: CTRL_RELOAD});
      end else if (send_flit) begin
        word.sideband.vc = candidate.vc;
        word.sideband.head = candidate.head;
        word.sideband.tail = candidate.tail || (vc_is_sched(candidate.vc) && !queue_empty);
        word.data = candidate.data;
      end
      launched_entry.credit = word.sideband.credit;
      launched_entry.vc = word.sideband.vc;
      launched_entry.head = word.sideband.head;
      launched_entry.tail = word.sideband.tail;
      launched_entry.data = word.data;
    end
  end

  lny_crc16 #(
      .Width(CrcWidth)
  ) u_crc (
      .data_i({word.sideband[15:0], word.data}),
      .crc_o (crc)
  );

  always_comb begin
    word_with_crc = word;
    word_with_crc.sideband.crc = crc;
  end

  always_comb begin
    case (mode_i)
      TX_QUIET: wires_next = '0;
      TX_TRAIN: wires_next = replicate_train(train_msg_i) ^ {WireCount{train_invert_i}};
      default:  wires_next = remap_word(word_with_crc, map_i);
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wires_q <= '0;
    end else begin
      wires_q <= wires_next;
    end
  end

  assign tx_wires_o = wires_q;

  // Replay RAM
  lny_ram #(
      .Depth(ReplayFlits),
      .Width(EntryBits)
  ) u_replay (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .write_enable_i (sequenced_launch),
      .write_address_i(next_seq_q[ReplayBits-1:0]),
      .write_data_i   (launched_entry),
      .read_enable_i  (read_issue),
      .read_address_i (replay_seq_q[ReplayBits-1:0]),
      .read_data_o    (ram_read_data)
  );

  // The reload is the only sequenced word with neither a flit nor a credit
  assign ram_entry  = replay_entry_t'(ram_read_data);
  assign ram_reload = (ram_entry.vc == VcNone) && (ram_entry.credit == VcNone);

  assign read_issue  = replaying_q && (replay_seq_q != next_seq_q) && (!ram_valid_q || replay_launch);
  assign replay_done = replaying_q && (replay_seq_q == next_seq_q) && (!ram_valid_q || replay_launch);

  // Slot ring and acks
  assign check_index = tick_q - round_trip_i - 1'b1;
  // A valid training message in the ack slot means the neighbour has started
  // a keep retrain. We neither free nor rewind, because our own retrain
  // follows within a few cycles, forgets the slots and replays.
  assign check_valid = sequencing && slot_valid_q[check_index] && !peer_train_i;
  assign peer_ack = peer_good_i && peer_ack_i;
  assign acked = check_valid && peer_ack;
  assign rewind = check_valid && !peer_ack;
  assign forget_slots = rewind || resume_i || pause_i || clear_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_q       <= '0;
      slot_valid_q <= '0;
    end else begin
      tick_q <= tick_q + 1'b1;
      if (forget_slots) begin
        slot_valid_q <= '0;
      end else begin
        slot_valid_q[tick_q] <= sequenced_launch || replay_launch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slot_seq_q[tick_q] <= replay_launch ? ram_seq_q : next_seq_q;
  end

  // A resume can meet an ack when no pause came first. The replay then starts
  // behind the acked word, and the slots go like on a rewind, so no later
  // ack can name a word that is about to be replayed.
  assign replay_start = ack_seq_q + SeqBits'(acked);

  // Sequence numbers and replay state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q    <= '0;
      ack_seq_q     <= '0;
      replaying_q   <= 1'b0;
      replay_seq_q  <= '0;
      ram_valid_q   <= 1'b0;
      ram_seq_q     <= '0;
      retry_count_q <= '0;
    end else if (clear_i) begin
      next_seq_q    <= '0;
      ack_seq_q     <= '0;
      replaying_q   <= 1'b0;
      replay_seq_q  <= '0;
      ram_valid_q   <= 1'b0;
      retry_count_q <= '0;
    end else begin
      if (sequenced_launch) next_seq_q <= next_seq_q + 1'b1;
      if (acked) ack_seq_q <= ack_seq_q + 1'b1;

      if (acked) retry_count_q <= '0;
      else if (rewind && retry_count_q != '1) retry_count_q <= retry_count_q + 1'b1;

      if (rewind || resume_i) begin
        replaying_q  <= rewind || (replay_start != next_seq_q) || sequenced_launch;
        replay_seq_q <= replay_start;
        ram_valid_q  <= 1'b0;
      end else if (pause_i) begin
        replaying_q <= 1'b0;
        ram_valid_q <= 1'b0;
      end else begin
        if (read_issue) begin
          replay_seq_q <= replay_seq_q + 1'b1;
          ram_seq_q    <= replay_seq_q;
          ram_valid_q  <= 1'b1;
        end else if (replay_launch) begin
          ram_valid_q <= 1'b0;
        end
        if (replay_done && !read_issue) replaying_q <= 1'b0;
      end
    end
  end

  assign rewind_o = rewind;
  assign retry_exceeded_o = (retry_count_q > retry_limit_i);

  // Packets cut by a link-down are discarded to their tail. A flit sent in
  // the cycle of the clear is lost with the replay buffer, so the clear
  // takes the packet state after that flit.
  always_comb begin
    open_next = open_q;
    cut_next  = cut_q;
    if (send_flit && best_effort) begin
      if (candidate.tail) open_next[candidate.vc] = 1'b0;
      else if (candidate.head) open_next[candidate.vc] = 1'b1;
    end
    if (discard_flit && queue_best_effort) begin
      if (queue_flit.tail) cut_next[queue_flit.vc] = 1'b0;
      else if (queue_flit.head) cut_next[queue_flit.vc] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      cut_q  <= '0;
    end else if (clear_i) begin
      open_q <= '0;
      cut_q  <= cut_next | open_next;
    end else begin
      open_q <= open_next;
      cut_q  <= cut_next;
    end
  end

  // Credits to the router: received ones first, then discards
  always_comb begin
    credit_o = rx_credit_i;
    if (!rx_credit_i.valid && discard_flit) credit_o = '{valid: 1'b1, vc: queue_flit.vc};
  end

  // Ready, sync gap
  assign queue_count_next = queue_count + QueueCountBits'(queue_push) - QueueCountBits'(queue_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      gap_q        <= '0;
      sync_ready_q <= 1'b0;
    end else begin
      ready_q <= !ready_gate_i && (queue_count_next <= QueueCountOne);
      if (sync_take) gap_q <= GapBits'(SyncGap);
      else if (gap_q != '0) gap_q <= gap_q - 1'b1;
      sync_ready_q <= !sync_take && (gap_q <= GapOne);
    end
  end

  // Flits on their first launch, for the flit counters. Replays and
  // flits discarded on a down link are not sent.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q    <= 1'b0;
      sent_vc_q <= VcNone;
    end else begin
      sent_q    <= send_flit;
      sent_vc_q <= candidate.vc;
    end
  end

  assign sent_o          = sent_q;
  assign sent_vc_o       = sent_vc_q;
  assign tx_ready_o      = ready_q;
  assign sync_tx_ready_o = sync_ready_q && run;
  assign queue_empty_o   = queue_empty;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding <= WindowSize)
  else $error("lny_link_tx: replay window exceeded");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(queue_push && queue_full))
  else $error("lny_link_tx: flit while the input queue is full");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      check_valid |-> slot_seq_q[check_index] == ack_seq_q)
  else $error("lny_link_tx: ack slot is not the oldest word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      tx_valid_i |-> int'(tx_flit_i.vc) < VcCount)
  else $error("lny_link_tx: flit on an unknown VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(replay_launch && sequenced_launch))
  else $error("lny_link_tx: replay and new word in one slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(rewind && acked))
  else $error("lny_link_tx: ack and rewind together");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reload_launch_i |-> mode_i == TX_RELOAD && new_slot && next_seq_q == '0 && !data_launch)
  else $error("lny_link_tx: reload is not the first sequenced word");

  assert property (@(posedge clk_i) disable iff (!rst_ni) data_launch |-> run)
  else $error("lny_link_tx: flit or credit launched on a link that is not up");

  for (genvar vc = 0; vc < VcCount; vc++) begin : g_credit_range
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(credit_count_q[vc]) <= BufferFlits)
    else $error("lny_link_tx: queued credits past the buffer size");
  end

endmodule
