// Proof top: lny_link_tx with free inputs, reset first, and the replay RAM
// left free because the properties do not read its data

module link_tx_top
  import lny_pkg::*;
  import lny_link_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          tx_valid_i,
    input flit_t         tx_flit_i,
    input credit_t       credit_i,
    input credit_t       rx_credit_i,
    input logic          ack_i,
    input logic          peer_good_i,
    input logic          peer_ack_i,
    input logic          peer_train_i,
    input tx_mode_e      mode_i,
    input train_msg_t    train_msg_i,
    input logic          train_invert_i,
    input vc_occupancy_t occupancy_i,
    input logic          reload_launch_i,
    input wire_map_t     map_i,
    input logic          discard_i,
    input logic          clear_i,
    input logic          pause_i,
    input logic          resume_i,
    input logic          credit_enable_i,
    input logic          ready_gate_i,
    input logic [7:0]    retry_limit_i,
    input logic [4:0]    round_trip_i,
    input logic          sync_tx_valid_i,
    input sync_msg_t     sync_tx_msg_i
);

  logic started_q = 1'b0;
  logic fresh_q = 1'b1;
  logic paused;
  logic peer_training;
  logic [SlotIndexBits-1:0] round_trip_q;

  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    round_trip_q <= round_trip_i;
    if (!rst_ni || clear_i) fresh_q <= 1'b1;
    else if (u_tx.sequenced_launch) fresh_q <= 1'b0;
  end

  // Training fixes the round trip before the link runs. Once the reload
  // has gone out the link stays in reload or run until a clear or a pause.
  // A pause is followed by no sequenced word until the resume, but a resume
  // may come in any cycle and mode, with or without a pause before it. Once
  // the peer's training messages arrive they go on until our own retrain
  // pauses or resumes. The reload is the first sequenced word after a clear.
  // The pause and the peer's training are followed by the property block
  assign paused        = !u_tx.u_link_tx_check.expecting_q;
  assign peer_training = u_tx.u_link_tx_check.peer_training_q;

  always_comb begin
    if (!started_q) assume (!rst_ni);
    assume (int'(round_trip_i) <= RoundTripMax);
    assume (!started_q || round_trip_i == round_trip_q);
    assume (!pause_i || mode_i == TX_RUN);
    assume (!paused || (mode_i != TX_RUN && mode_i != TX_RELOAD));
    assume (paused || fresh_q || mode_i == TX_RUN || mode_i == TX_RELOAD);
    assume (!peer_training || peer_train_i);
    assume (!reload_launch_i || (mode_i == TX_RELOAD && u_tx.new_slot && fresh_q &&
                                 !u_tx.data_launch));
  end

  // Nothing has been sent since the clear
  always_comb begin
    if (rst_ni && fresh_q) begin
      assert (u_tx.next_seq_q == '0 && u_tx.ack_seq_q == '0 && !u_tx.replaying_q &&
              !u_tx.ram_valid_q);
    end
  end

  lny_link_tx u_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tx_valid_i      (tx_valid_i),
      .tx_flit_i       (tx_flit_i),
      .tx_ready_o      (),
      .credit_i        (credit_i),
      .credit_o        (),
      .rx_credit_i     (rx_credit_i),
      .ack_i           (ack_i),
      .peer_good_i     (peer_good_i),
      .peer_ack_i      (peer_ack_i),
      .peer_train_i    (peer_train_i),
      .mode_i          (mode_i),
      .train_msg_i     (train_msg_i),
      .train_invert_i  (train_invert_i),
      .occupancy_i     (occupancy_i),
      .reload_launch_i (reload_launch_i),
      .map_i           (map_i),
      .round_trip_i    (round_trip_i),
      .discard_i       (discard_i),
      .clear_i         (clear_i),
      .pause_i         (pause_i),
      .resume_i        (resume_i),
      .credit_enable_i (credit_enable_i),
      .ready_gate_i    (ready_gate_i),
      .retry_limit_i   (retry_limit_i),
      .sync_tx_valid_i (sync_tx_valid_i),
      .sync_tx_msg_i   (sync_tx_msg_i),
      .sync_tx_ready_o (),
      .tx_wires_o      (),
      .queue_empty_o   (),
      .rewind_o        (),
      .retry_exceeded_o()
  );

endmodule

// Replay RAM with free read data
module lny_ram #(
    parameter  int Depth    = 64,
    parameter  int Width    = 64,
    localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_enable_i,
    input  logic [AddrBits-1:0] write_address_i,
    input  logic [   Width-1:0] write_data_i,
    input  logic                read_enable_i,
    input  logic [AddrBits-1:0] read_address_i,
    output logic [   Width-1:0] read_data_o
);

  (* anyseq *) logic [Width-1:0] free_data;

  assign read_data_o = free_data;

endmodule
