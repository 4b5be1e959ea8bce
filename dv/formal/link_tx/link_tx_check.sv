// Replay window and sequence order of lny_link_tx
//
// The proof needs the slot ring spelled out: the slots still to be checked
// hold the unacknowledged words in launch order, oldest first, and the
// next word to launch follows the newest of them. We check that in
// simulation too.

module link_tx_check #(
    parameter int SeqBits       = 6,
    parameter int WindowSize    = 32,
    parameter int SlotCount     = 32,
    parameter int SlotIndexBits = 5
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     clear_i,
    input logic                     pause_i,
    input logic                     resume_i,
    input logic                     peer_train_i,
    input logic [SlotIndexBits-1:0] round_trip_i,
    input logic                     rewind,
    input logic                     acked,
    input logic                     sequenced_launch,
    input logic                     replay_launch,
    input logic [      SeqBits-1:0] next_seq_q,
    input logic [      SeqBits-1:0] ack_seq_q,
    input logic                     replaying_q,
    input logic [      SeqBits-1:0] replay_seq_q,
    input logic                     ram_valid_q,
    input logic [      SeqBits-1:0] ram_seq_q,
    input logic [SlotIndexBits-1:0] tick_q,
    input logic [    SlotCount-1:0] slot_valid_q,
    input logic [      SeqBits-1:0] slot_seq_q    [SlotCount]
);

  // Sequence number of the word on the wire, and the one it must carry.
  // After a rewind or a resume the words run again from the oldest
  // unacknowledged one, which is behind a word acked in that same cycle. A
  // pause stops the count until the resume, and a training message from the
  // peer leaves the ring alone until our own retrain pauses or resumes.
  logic               launch;
  logic [SeqBits-1:0] launch_seq;
  logic [SeqBits-1:0] unacked;
  logic               expecting_q;
  logic [SeqBits-1:0] expected_q;
  logic               peer_training_q;
  logic               window_ok;
  logic               order_ok;
  logic               replay_ok;
  logic               ring_ok;
  logic               state_ok;

  assign launch     = sequenced_launch || replay_launch;
  assign launch_seq = replay_launch ? ram_seq_q : next_seq_q;
  assign unacked    = next_seq_q - ack_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expecting_q     <= 1'b1;
      expected_q      <= '0;
      peer_training_q <= 1'b0;
    end else begin
      if (clear_i) begin
        expecting_q <= 1'b1;
        expected_q  <= '0;
      end else if (rewind || resume_i) begin
        expecting_q <= 1'b1;
        expected_q  <= ack_seq_q + SeqBits'(acked);
      end else if (pause_i) begin
        expecting_q <= 1'b0;
      end else if (launch) begin
        expected_q <= launch_seq + 1'b1;
      end
      if (clear_i || pause_i || resume_i) peer_training_q <= 1'b0;
      else if (peer_train_i) peer_training_q <= 1'b1;
    end
  end

  assign window_ok = int'(unacked) <= WindowSize;
  assign order_ok  = !(launch && expecting_q) || (launch_seq == expected_q);
  assign replay_ok = !replay_launch || ((ram_seq_q - ack_seq_q) < unacked);

  // Slots up to the round trip old are still to be checked
  always_comb begin
    logic [SeqBits-1:0] running;
    running = ack_seq_q;
    ring_ok = 1'b1;
    for (int age = SlotCount - 1; age >= 0; age--) begin
      logic [SlotIndexBits-1:0] slot;
      slot = tick_q - SlotIndexBits'(age) - 1'b1;
      if (age <= int'(round_trip_i) && slot_valid_q[slot]) begin
        if (slot_seq_q[slot] != running) ring_ok = 1'b0;
        running = running + 1'b1;
      end
    end
    if (expecting_q && running != expected_q) ring_ok = 1'b0;
    if (peer_training_q) ring_ok = 1'b1;
    if (!expecting_q && slot_valid_q != '0) ring_ok = 1'b0;
  end

  // The next word comes from the replay while it runs, else it is new
  assign state_ok = !expecting_q ? (!replaying_q && !ram_valid_q) :
      (((expected_q - ack_seq_q) <= unacked) &&
       (replaying_q ? ((replay_seq_q - ack_seq_q) <= unacked &&
                       (ram_valid_q ? (ram_seq_q + 1'b1 == replay_seq_q && expected_q == ram_seq_q)
                                    : expected_q == replay_seq_q))
                    : (!ram_valid_q && expected_q == next_seq_q)));


`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      assert (window_ok);
      assert (order_ok);
      assert (replay_ok);
      assert (ring_ok);
      assert (state_ok);
    end
  end
`else
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_ok)
  else $error("link_tx_check: %0d words unacknowledged", unacked);

  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok)
  else $error("link_tx_check: word %0d launched, %0d expected", launch_seq, expected_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_ok)
  else $error("link_tx_check: replayed word %0d is not unacknowledged", ram_seq_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_ok)
  else $error("link_tx_check: slots to be checked are not the unacknowledged words in order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_ok)
  else $error("link_tx_check: replay state disagrees with the next word %0d", expected_q);
`endif

endmodule
