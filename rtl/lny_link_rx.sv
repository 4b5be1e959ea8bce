// Link receive side: checks each word in the crossing read cycle
//
// In the read cycle we un-remap the word, compute its CRC syndrome and check
// its sequence number. The read edge registers the syndrome beside the
// CRC-free results, and the pass or fail of the CRC is applied to them after
// that edge, so no decision fans out from the CRC inside the crossing path.
// Training messages are voted from the raw wires in the read cycle, and the
// polarity and the wire compare follow in the cycle after. After a link-down we
// close every open best-effort packet with a poisoned tail once the pad has
// drained and the VC's buffer is empty.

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
    output logic          pad_announce_o,
    output logic          pad_keep_o,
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
  ctrl_kind_e                  kind;
  logic                        sequenced;
  logic          [SeqBits-1:0] expected;
  logic          [SeqBits-1:0] seq_difference;
  logic                        in_order;
  logic                        behind;
  logic                        taken;
  logic                        sync_kind;
  logic                        reload_kind;
  vc_occupancy_t               reload_occupancy;
  train_msg_t                  voted;
  logic                        voted_ok;
  logic                        voted_inverted_ok;
  logic                        train_inverted;
  pad_word_t                   checked;
  pad_word_t                   poison_word;

  // Read results, registered on the read edge
  logic          [       15:0] syndrome_q;
  logic                        taken_q;
  logic                        ack_hint_q;
  logic                        credit_hint_q;
  vc_t                         credit_vc_q;
  logic                        reload_hint_q;
  logic                        vote_valid_q;
  train_msg_t                  vote_q;
  logic                        poison_q;
  logic                        cleared_q;
  logic                        collide_q;
  logic                        flit_hint_q;
  vc_t                         flit_vc_q;
  link_wires_t                 read_wires_q;
  logic                        crc_good;
  logic                        accepted;
  logic          [SeqBits-1:0] expected_q;

  logic          [VcSlots-1:0] open_q;
  logic          [VcCount-1:0] sent_q;
  logic                        armed_q;
  logic          [        1:0] empty_cycles_q;
  logic          [VcCount-1:0] drained;
  logic          [VcCount-1:0] candidates;
  logic          [VcCount-1:0] issue_onehot;
  logic                        issue;
  vc_t                         issue_vc;

  // Read cycle: un-remap and CRC syndrome
  assign word = unmap_word(read_wires_i, map_i);

  lny_crc16 #(
      .Width(CrcWidth)
  ) u_crc (
      .data_i({word.sideband[15:0], word.data}),
      .crc_o (crc)
  );

  // Read cycle: sequence check. The expected number still lacks the word
  // read one cycle earlier, whose CRC is only judged now.
  assign kind = ctrl_kind_e'(word.data[3:0]);
  assign sync_kind = word.sideband.ctrl && (kind == CTRL_SYNC);
  assign reload_kind = word.sideband.ctrl && (kind == CTRL_RELOAD);
  assign sequenced = !word.sideband.ctrl || reload_kind;
  assign expected = expected_q + SeqBits'(accepted);
  assign seq_difference = word.sideband.seq - expected;
  assign in_order = (seq_difference == '0);
  assign behind = seq_difference[SeqBits-1];
  assign taken = run_i && sequenced && in_order;
  assign reload_occupancy = vc_occupancy_t'(word.data[ReloadBits-1:4]);

  // Read cycle: training vote
  assign voted = vote_train(read_wires_i);
  assign voted_ok = train_ok(voted);
  assign voted_inverted_ok = train_ok(~voted);
  assign train_inverted = !voted_ok;

  // Word for the pad, with the valid and sync bits before the CRC. The pad
  // drops them after the read edge when pad_keep_o is low. A sync keeps its
  // message in the low data bits, and the rest of its word is zero.
  assign checked.valid = taken && !word.sideband.ctrl && (word.sideband.vc != VcNone);
  assign checked.sync = run_i && sync_kind;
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

  // Words that may enter the pad as a flit, from state alone
  assign pad_announce_o = run_i || issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      syndrome_q       <= '0;
      taken_q          <= 1'b0;
      ack_hint_q       <= 1'b0;
      peer_ack_o       <= 1'b0;
      credit_hint_q    <= 1'b0;
      credit_vc_q      <= VcNone;
      reload_hint_q    <= 1'b0;
      vote_valid_q     <= 1'b0;
      train_inverted_o <= 1'b0;
      poison_q         <= 1'b0;
      cleared_q        <= 1'b0;
      collide_q        <= 1'b0;
      flit_hint_q      <= 1'b0;
      flit_vc_q        <= VcNone;
    end else begin
      syndrome_q       <= crc ^ word.sideband.crc;
      taken_q          <= taken;
      ack_hint_q       <= run_i && sequenced && (in_order || behind);
      peer_ack_o       <= word.sideband.ack;
      credit_hint_q    <= taken && !word.sideband.ctrl && (word.sideband.credit != VcNone);
      credit_vc_q      <= word.sideband.credit;
      reload_hint_q    <= taken && reload_kind;
      vote_valid_q     <= voted_ok || voted_inverted_ok;
      train_inverted_o <= train_inverted;
      poison_q         <= issue;
      cleared_q        <= clear_i;
      collide_q        <= issue && (checked.valid || checked.sync);
      flit_hint_q      <= checked.valid;
      flit_vc_q        <= word.sideband.vc;
    end
  end

  always_ff @(posedge clk_i) begin
    reload_occupancy_o <= reload_occupancy;
    vote_q             <= voted;
    read_wires_q       <= read_wires_i;
  end

  // After the read edge: the CRC verdict on the registered results
  assign crc_good = (syndrome_q == '0);
  assign accepted = taken_q && crc_good && !cleared_q;
  assign ack_o = ack_hint_q && crc_good;
  assign peer_good_o = crc_good;
  assign credit_o = '{valid: credit_hint_q && crc_good, vc: credit_vc_q};
  assign bad_o = !crc_good;
  assign reload_valid_o = reload_hint_q && crc_good;
  assign train_valid_o = vote_valid_q && !crc_good;
  assign pad_keep_o = poison_q || crc_good;

  // Polarity and wires against the vote, a cycle after the read, to keep
  // the select and the compare off the crossing path
  assign train_msg_o = train_inverted_o ? ~vote_q : vote_q;
  assign wire_error_o = read_wires_q ^ replicate_train(train_msg_o) ^ {WireCount{train_inverted_o}};

  // Sequence state, one accepted word behind
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (clear_i) begin
      expected_q <= '0;
    end else begin
      expected_q <= expected;
    end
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(collide_q && crc_good))
  else $error("lny_link_rx: poisoned tail collides with a received word");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flit_hint_q && crc_good && !poison_q |-> flit_vc_q != VcNone && int'(flit_vc_q) < VcCount)
  else $error("lny_link_rx: flit on an unknown VC");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pad_word_o.valid && !run_i |-> issue)
  else $error("lny_link_rx: flit accepted while down");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      run_i && sequenced && reload_kind && crc == word.sideband.crc && in_order |->
      word.sideband.seq == '0)
  else $error("lny_link_rx: reload with a sequence number other than 0");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(issue_onehot))
  else $error("lny_link_rx: two poisoned tails at once");

endmodule
