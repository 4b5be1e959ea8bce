// Link receive side: checks each word in the crossing read cycle
//
// In the read cycle we un-remap the word, check its CRC and sequence number
// and decide its ack, and the pad captures the result on the read edge.
// Training messages are voted from the raw wires in the same cycle. After a
// link-down we close every open best-effort packet with a poisoned tail once
// the pad has drained and the VC's buffer is empty.

module lny_link_rx
  import lny_pkg::*;
  import lny_link_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  link_wires_t   read_wires_i,
    input  wire_map_t     map_i,
    input  logic          run_i,
    input  logic          clear_i,
    output pad_word_t     pad_word_o,
    output logic          pad_hint_o,
    input  logic          pad_empty_i,
    // Only the flit half of the pad output is tracked
    /* verilator lint_off UNUSEDSIGNAL */
    input  pad_word_t     pad_out_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  vc_occupancy_t occupancy_i,
    output logic          poison_pending_o,
    output logic          ack_o,
    output logic          peer_good_o,
    output logic          peer_ack_o,
    output credit_t       credit_o,
    output logic          bad_o,
    output logic          reload_valid_o,
    output vc_occupancy_t reload_occupancy_o,
    output logic          train_valid_o,
    output logic          train_inverted_o,
    output train_msg_t    train_msg_o,
    output link_wires_t   wire_error_o
);

  localparam int CrcWidth = WordBits - 16;
  localparam int ReloadBits = $bits(reload_msg_t);
  localparam int VcSlots = 2 ** VcBits;

  link_word_t                  word;
  logic          [       15:0] crc;
  logic                        crc_ok;
  ctrl_kind_e                  kind;
  logic                        sequenced;
  logic          [SeqBits-1:0] seq_difference;
  logic                        in_order;
  logic                        behind;
  logic                        accept;
  logic                        is_sync;
  logic                        is_reload;
  logic                        sync_kind;
  logic                        reload_kind;
  vc_occupancy_t               reload_occupancy;
  train_msg_t                  voted;
  logic                        voted_ok;
  logic                        voted_inverted_ok;
  train_msg_t                  train_msg;
  logic                        train_inverted;
  logic          [SeqBits-1:0] expected_q;
  pad_word_t                   checked;
  pad_word_t                   poison_word;

  logic          [VcSlots-1:0] open_q;
  logic          [VcCount-1:0] sent_q;
  logic                        armed_q;
  logic          [        1:0] empty_cycles_q;
  logic          [VcCount-1:0] drained;
  logic          [VcCount-1:0] candidates;
  logic          [VcCount-1:0] issue_onehot;
  logic                        issue;
  vc_t                         issue_vc;

  // Read cycle: un-remap and CRC
  assign word = unmap_word(read_wires_i, map_i);

  lny_crc16 #(
      .Width(CrcWidth)
  ) u_crc (
      .data_i({word.sideband[15:0], word.data}),
      .crc_o (crc)
  );

  // The reload is the one sequenced control word
  assign crc_ok = (crc == word.sideband.crc);
  assign kind = ctrl_kind_e'(word.data[3:0]);
  assign sync_kind = word.sideband.ctrl && (kind == CTRL_SYNC);
  assign reload_kind = word.sideband.ctrl && (kind == CTRL_RELOAD);
  assign sequenced = !word.sideband.ctrl || reload_kind;
  assign seq_difference = word.sideband.seq - expected_q;
  assign in_order = (seq_difference == '0);
  assign behind = seq_difference[SeqBits-1];
  assign accept = run_i && crc_ok && sequenced && in_order;
  assign is_sync = run_i && crc_ok && sync_kind;
  assign is_reload = accept && reload_kind;
  assign reload_occupancy = vc_occupancy_t'(word.data[ReloadBits-1:4]);

  // Read cycle: training vote
  assign voted = vote_train(read_wires_i);
  assign voted_ok = train_ok(voted);
  assign voted_inverted_ok = train_ok(~voted);
  assign train_inverted = !voted_ok;
  assign train_msg = voted_ok ? voted : ~voted;

  // Word for the pad. Only the valid and sync bits wait for the CRC, so the
  // check does not fan out over the data. A sync keeps its message in the
  // low data bits, and the rest of its word is zero.
  assign checked.valid = accept && !word.sideband.ctrl && (word.sideband.vc != VcNone);
  assign checked.sync = is_sync;
  assign checked.flit.vc = word.sideband.vc;
  assign checked.flit.head = word.sideband.head;
  assign checked.flit.tail = word.sideband.tail;
  assign checked.flit.data = word.data;

  assign poison_word = '{
          valid: 1'b1,
          sync: 1'b0,
          flit: '{vc: issue_vc, head: 1'b1, tail: 1'b1, data: '0}
      };
  assign pad_word_o = issue ? poison_word : checked;

  // The same valid without the CRC, for the early output of an empty pad
  assign pad_hint_o = issue || (run_i && sequenced && in_order && !word.sideband.ctrl &&
      (word.sideband.vc != VcNone));

  // Sequence state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (clear_i) begin
      expected_q <= '0;
    end else if (accept) begin
      expected_q <= expected_q + 1'b1;
    end
  end

  // Results of the read, registered on the read edge
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_o            <= 1'b0;
      peer_good_o      <= 1'b0;
      peer_ack_o       <= 1'b0;
      credit_o         <= '{valid: 1'b0, vc: VcNone};
      bad_o            <= 1'b0;
      reload_valid_o   <= 1'b0;
      train_valid_o    <= 1'b0;
      train_inverted_o <= 1'b0;
    end else begin
      ack_o            <= run_i && crc_ok && sequenced && (in_order || behind);
      peer_good_o      <= crc_ok;
      peer_ack_o       <= word.sideband.ack;
      credit_o.valid   <= accept && !word.sideband.ctrl && (word.sideband.credit != VcNone);
      credit_o.vc      <= word.sideband.credit;
      bad_o            <= !crc_ok;
      reload_valid_o   <= is_reload;
      train_valid_o    <= !crc_ok && (voted_ok || voted_inverted_ok);
      train_inverted_o <= train_inverted;
    end
  end

  always_ff @(posedge clk_i) begin
    reload_occupancy_o <= reload_occupancy;
    train_msg_o        <= train_msg;
    wire_error_o       <= read_wires_i ^ replicate_train(train_msg) ^ {WireCount{train_inverted}};
  end

  // Open packets, as presented to the router
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (pad_out_i.valid && !vc_is_sched(pad_out_i.flit.vc)) begin
      if (pad_out_i.flit.tail) open_q[pad_out_i.flit.vc] <= 1'b0;
      else if (pad_out_i.flit.head) open_q[pad_out_i.flit.vc] <= 1'b1;
    end
  end

  // Poisoned tails
  for (genvar vc = 0; vc < VcCount; vc++) begin : g_drained
    assign drained[vc] = (occupancy_i[vc] == '0);
  end

  assign candidates   = open_q[VcCount-1:0] & ~sent_q & drained;
  assign issue_onehot = candidates & (~candidates + {{(VcCount - 1) {1'b0}}, 1'b1});
  assign issue        = armed_q && (empty_cycles_q == 2'd2) && (|candidates);

  always_comb begin
    issue_vc = '0;
    for (int vc = 0; vc < VcCount; vc++) begin
      if (issue_onehot[vc]) issue_vc = vc_t'(vc);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      armed_q        <= 1'b0;
      sent_q         <= '0;
      empty_cycles_q <= '0;
    end else if (clear_i) begin
      armed_q        <= 1'b1;
      sent_q         <= '0;
      empty_cycles_q <= '0;
    end else begin
      if (!pad_empty_i || issue) empty_cycles_q <= '0;
      else if (empty_cycles_q != 2'd2) empty_cycles_q <= empty_cycles_q + 1'b1;
      if (issue) sent_q <= sent_q | issue_onehot;
      if (armed_q && (empty_cycles_q == 2'd2) && !(|open_q)) armed_q <= 1'b0;
    end
  end

  assign poison_pending_o = armed_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(issue && (checked.valid || checked.sync)))
  else $error("lny_link_rx: poisoned tail collides with a received word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_word_o.valid |-> pad_word_o.flit.vc != VcNone && int'(pad_word_o.flit.vc) < VcCount)
  else $error("lny_link_rx: flit on an unknown VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pad_word_o.valid && !run_i |-> issue)
  else $error("lny_link_rx: flit accepted while down");

  assert property (@(posedge clk_i) disable iff (!rst_ni) is_reload |-> word.sideband.seq == '0)
  else $error("lny_link_rx: reload with a sequence number other than 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue_onehot))
  else $error("lny_link_rx: two poisoned tails at once");

endmodule
