// Binds the replay properties into every lny_link_tx

bind lny_link_tx link_tx_check #(
    .SeqBits      (lny_pkg::SeqBits),
    .WindowSize   (lny_pkg::ReplayFlits),
    .SlotCount    (lny_link_pkg::SlotCount),
    .SlotIndexBits(lny_link_pkg::SlotIndexBits)
) u_link_tx_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (clear_i),
    .pause_i         (pause_i),
    .resume_i        (resume_i),
    .peer_train_i    (peer_train_i),
    .round_trip_i    (round_trip_i),
    .rewind          (rewind),
    .acked           (acked),
    .sequenced_launch(sequenced_launch),
    .replay_launch   (replay_launch),
    .next_seq_q      (next_seq_q),
    .ack_seq_q       (ack_seq_q),
    .replaying_q     (replaying_q),
    .replay_seq_q    (replay_seq_q),
    .ram_valid_q     (ram_valid_q),
    .ram_seq_q       (ram_seq_q),
    .tick_q          (tick_q),
    .slot_valid_q    (slot_valid_q),
    .slot_seq_q      (slot_seq_q)
);
