// One mesh port: link transmit and receive, training, crossing and pad
//
// The TX side sequences and protects outbound words and replays them on a
// missing ack. The RX side checks inbound words as they leave the lny_meso
// crossing, and the pad in lny_meso makes every hop exactly L cycles. The
// training controller owns the link state and the numbers that training
// measures.

module lny_link
  import lny_pkg::*;
  import lny_link_pkg::*;
#(
    parameter port_e PORT = PORT_N,
    parameter type reg_req_t = lny_pkg::reg_req_t,
    parameter type reg_rsp_t = lny_pkg::reg_rsp_t
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            present_i,
    output link_wires_t                     tx_wires_o,
    output logic                            tx_clk_o,
    input  link_wires_t                     rx_wires_i,
    input  logic                            rx_clk_i,
    input  logic          [  PhaseBits-1:0] phase_i,
    input  logic                            tx_valid_i,
    input  flit_t                           tx_flit_i,
    output logic                            tx_ready_o,
    output logic                            tx_sent_o,
    output vc_t                             tx_sent_vc_o,
    input  credit_t                         credit_i,
    output credit_t                         credit_o,
    output logic                            rx_valid_o,
    output flit_t                           rx_flit_o,
    output logic                            rx_early_valid_o,
    output flit_t                           rx_early_flit_o,
    input  vc_occupancy_t                   occupancy_i,
    output logic                            reload_o,
    output vc_occupancy_t                   reload_occupancy_o,
    output logic                            link_up_o,
    output logic                            masked_o,
    input  logic                            sync_tx_valid_i,
    input  sync_msg_t                       sync_tx_msg_i,
    output logic                            sync_tx_ready_o,
    output logic                            sync_rx_valid_o,
    output sync_msg_t                       sync_rx_msg_o,
    input  logic          [            1:0] pad_adjust_i,
    output logic signed   [           15:0] clock_offset_o,
    output logic          [            7:0] round_trip_o,
    output logic signed   [PadStepBits-1:0] pad_step_o,
    output logic          [            4:0] latency_o,
    output logic                            trained_o,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    output log_event_t                      event_o
);

  localparam int SyncBits = $bits(sync_msg_t);

  // Registers
  logic                             enable;
  logic                             retrain;
  logic          [             4:0] latency;
  logic          [             7:0] retry_limit;

  // Training and state
  logic                             align;
  logic                             track;
  logic                             pad_load;
  logic          [     PadBits-1:0] pad_length_trained;
  tx_mode_e                         tx_mode;
  train_msg_t                       tx_train_msg;
  logic                             tx_train_invert;
  logic                             tx_reload_launch;
  wire_map_t                        tx_map;
  wire_map_t                        rx_map;
  logic                             discard;
  logic                             clear;
  logic                             pause;
  logic                             resume;
  logic                             credit_enable;
  logic                             ready_gate;
  logic                             rx_run;
  logic signed   [            15:0] flight;
  logic          [   PhaseBits-1:0] neighbour_phase;
  logic                             training;
  logic                             reloading;
  logic                             keep;
  logic          [             2:0] step;
  fail_reason_e                     fail_reason;
  logic                             event_down;
  logic                             event_retrain;
  logic                             event_fail;

  // Crossing and pad
  logic          [   PhaseBits-1:0] trained_phase;
  logic          [DistanceBits-1:0] read_point_distance;
  logic                             drift;
  logic                             crossing_running;
  link_wires_t                      read_wires;
  pad_word_t                        pad_word;
  logic                             pad_announce;
  logic                             pad_keep;
  logic          [     PadBits-1:0] pad_length;
  logic          [     PadBits-1:0] pad_out_length;
  logic          [     PadBits-1:0] pad_trained_q;
  logic          [             4:0] latency_trained_q;
  logic                             pad_empty;
  // The early sync bit has no user
  /* verilator lint_off UNUSEDSIGNAL */
  pad_word_t                        pad_early;
  /* verilator lint_on UNUSEDSIGNAL */
  pad_word_t                        pad_out;

  // Receive results
  logic                             poison_pending;
  logic                             rx_ack;
  logic                             peer_good;
  logic                             peer_ack;
  credit_t                          rx_credit;
  logic                             rx_bad;
  logic                             rx_reload_valid;
  vc_occupancy_t                    rx_reload_occupancy;
  logic                             rx_train_valid;
  logic                             rx_train_inverted;
  train_msg_t                       rx_train_msg;
  link_wires_t                      rx_wire_error;

  // Transmit results
  logic                             tx_queue_empty;
  logic                             rewind;
  logic                             retry_exceeded;
  logic                             crc_error;

  assign tx_clk_o = clk_i;

  lny_link_regs #(
      .PORT     (PORT),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .reg_req_i        (reg_req_i),
      .reg_rsp_o        (reg_rsp_o),
      .enable_o         (enable),
      .retrain_o        (retrain),
      .latency_o        (latency),
      .retry_limit_o    (retry_limit),
      .mask_set_i       (event_down),
      .mask_o           (masked_o),
      .up_i             (link_up_o),
      .training_i       (training),
      .reloading_i      (reloading),
      .keep_i           (keep),
      .step_i           (step),
      .fail_reason_i    (fail_reason),
      .round_trip_i     (round_trip_o),
      .pad_length_i     (pad_length),
      .flight_i         (flight),
      .trained_phase_i  (trained_phase),
      .phase_i          (phase_i),
      .neighbour_phase_i(neighbour_phase),
      .read_distance_i  (read_point_distance),
      .clock_offset_i   (clock_offset_o),
      .rx_map_i         (rx_map),
      .tx_map_i         (tx_map),
      .crc_error_i      (crc_error),
      .rewind_i         (rewind),
      .retrain_event_i  (event_retrain)
  );

  lny_link_train u_train (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .present_i            (present_i),
      .enable_i             (enable),
      .retrain_i            (retrain),
      .latency_i            (latency),
      .retry_exceeded_i     (retry_exceeded),
      .drift_i              (drift),
      .crossing_running_i   (crossing_running),
      .rx_train_valid_i     (rx_train_valid),
      .rx_train_inverted_i  (rx_train_inverted),
      .rx_train_msg_i       (rx_train_msg),
      .rx_wire_error_i      (rx_wire_error),
      .rx_bad_i             (rx_bad),
      .rx_reload_valid_i    (rx_reload_valid),
      .rx_reload_occupancy_i(rx_reload_occupancy),
      .trained_phase_i      (trained_phase),
      .read_distance_i      (read_point_distance),
      .tx_queue_empty_i     (tx_queue_empty),
      .poison_pending_i     (poison_pending),
      .align_o              (align),
      .track_o              (track),
      .pad_load_o           (pad_load),
      .pad_length_o         (pad_length_trained),
      .tx_mode_o            (tx_mode),
      .tx_train_msg_o       (tx_train_msg),
      .tx_train_invert_o    (tx_train_invert),
      .tx_reload_launch_o   (tx_reload_launch),
      .tx_map_o             (tx_map),
      .rx_map_o             (rx_map),
      .discard_o            (discard),
      .clear_o              (clear),
      .pause_o              (pause),
      .resume_o             (resume),
      .credit_enable_o      (credit_enable),
      .ready_gate_o         (ready_gate),
      .rx_run_o             (rx_run),
      .link_up_o            (link_up_o),
      .reload_o             (reload_o),
      .reload_occupancy_o   (reload_occupancy_o),
      .round_trip_o         (round_trip_o),
      .flight_o             (flight),
      .clock_offset_o       (clock_offset_o),
      .neighbour_phase_o    (neighbour_phase),
      .training_o           (training),
      .reloading_o          (reloading),
      .keep_o               (keep),
      .step_o               (step),
      .fail_reason_o        (fail_reason),
      .event_down_o         (event_down),
      .event_retrain_o      (event_retrain),
      .event_fail_o         (event_fail)
  );

  lny_link_tx u_tx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .tx_valid_i      (tx_valid_i),
      .tx_flit_i       (tx_flit_i),
      .tx_ready_o      (tx_ready_o),
      .credit_i        (credit_i),
      .credit_o        (credit_o),
      .rx_credit_i     (rx_credit),
      .ack_i           (rx_ack),
      .peer_good_i     (peer_good),
      .peer_ack_i      (peer_ack),
      .peer_train_i    (rx_train_valid),
      .mode_i          (tx_mode),
      .train_msg_i     (tx_train_msg),
      .train_invert_i  (tx_train_invert),
      .occupancy_i     (occupancy_i),
      .reload_launch_i (tx_reload_launch),
      .map_i           (tx_map),
      .round_trip_i    (round_trip_o[SlotIndexBits-1:0]),
      .discard_i       (discard),
      .clear_i         (clear),
      .pause_i         (pause),
      .resume_i        (resume),
      .credit_enable_i (credit_enable),
      .ready_gate_i    (ready_gate),
      .retry_limit_i   (retry_limit),
      .sync_tx_valid_i (sync_tx_valid_i),
      .sync_tx_msg_i   (sync_tx_msg_i),
      .sync_tx_ready_o (sync_tx_ready_o),
      .tx_wires_o      (tx_wires_o),
      .queue_empty_o   (tx_queue_empty),
      .sent_o          (tx_sent_o),
      .sent_vc_o       (tx_sent_vc_o),
      .rewind_o        (rewind),
      .retry_exceeded_o(retry_exceeded)
  );

  lny_meso u_meso (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rx_clk_i        (rx_clk_i),
      .rx_wires_i      (rx_wires_i),
      .phase_i         (phase_i),
      .align_i         (align),
      .track_i         (track),
      .trained_phase_o (trained_phase),
      .read_distance_o (read_point_distance),
      .drift_o         (drift),
      .running_o       (crossing_running),
      .read_wires_o    (read_wires),
      .pad_word_i      (pad_word),
      .pad_announce_i  (pad_announce),
      .pad_keep_i      (pad_keep),
      .pad_load_i      (pad_load),
      .pad_length_i    (pad_length_trained),
      .pad_adjust_i    (pad_adjust_i),
      .pad_length_o    (pad_length),
      .pad_out_length_o(pad_out_length),
      .pad_empty_o     (pad_empty),
      .early_o         (pad_early),
      .out_o           (pad_out)
  );

  lny_link_rx u_rx (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .read_wires_i      (read_wires),
      .map_i             (rx_map),
      .run_i             (rx_run),
      .clear_i           (clear),
      .pad_word_o        (pad_word),
      .pad_announce_o    (pad_announce),
      .pad_keep_o        (pad_keep),
      .pad_empty_i       (pad_empty),
      .pad_out_i         (pad_out),
      .occupancy_i       (occupancy_i),
      .poison_pending_o  (poison_pending),
      .ack_o             (rx_ack),
      .peer_good_o       (peer_good),
      .peer_ack_o        (peer_ack),
      .credit_o          (rx_credit),
      .bad_o             (rx_bad),
      .reload_valid_o    (rx_reload_valid),
      .reload_occupancy_o(rx_reload_occupancy),
      .train_valid_o     (rx_train_valid),
      .train_inverted_o  (rx_train_inverted),
      .train_msg_o       (rx_train_msg),
      .wire_error_o      (rx_wire_error)
  );

  // Router side of the pad
  assign rx_valid_o       = pad_out.valid;
  assign rx_flit_o        = pad_out.flit;
  assign rx_early_valid_o = pad_early.valid;
  assign rx_early_flit_o  = pad_early.flit;
  assign sync_rx_valid_o  = pad_out.sync;
  assign sync_rx_msg_o    = sync_msg_t'(pad_out.flit.data[SyncBits-1:0]);

  // Time base view. The pad step counts against the length that training
  // set, so that the time unit knows which edge a sync arrived on.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pad_trained_q     <= PadBits'(1);
      latency_trained_q <= 5'(LatencyMax);
    end else if (pad_load) begin
      pad_trained_q     <= pad_length_trained;
      latency_trained_q <= latency;
    end
  end

  assign pad_step_o = signed'({1'b0, pad_out_length}) - signed'({1'b0, pad_trained_q});
  assign latency_o  = latency_trained_q;
  assign trained_o  = resume || reload_o;

  // Events, most severe first. Training messages from a neighbour that has
  // started a retrain are not CRC errors.
  assign crc_error  = rx_bad && !rx_train_valid && rx_run;

  always_comb begin
    event_o = '0;
    event_o.port = PORT;
    event_o.vc = '0;
    event_o.reason = EVENT_NONE;
    if (present_i) begin
      if (event_down) event_o.reason = EVENT_LINK_DOWN;
      else if (event_fail) event_o.reason = EVENT_TRAIN_FAIL;
      else if (event_retrain) event_o.reason = EVENT_RETRAIN;
      else if (rewind) event_o.reason = EVENT_REWIND;
      else if (crc_error) event_o.reason = EVENT_CRC_ERROR;
    end
    event_o.valid = (event_o.reason != EVENT_NONE);
  end

  // Assertions
`ifndef SYNTHESIS
  // Words accepted before a link-down leave the pad within PadMax + 1 cycles
  logic [4:0] down_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) down_cycles_q <= '0;
    else if (link_up_o) down_cycles_q <= '0;
    else if (down_cycles_q != '1) down_cycles_q <= down_cycles_q + 1'b1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_valid_o && int'(down_cycles_q) > PadMax + 1 |-> rx_flit_o.head && rx_flit_o.tail)
  else $error("lny_link: flit presented while down that is not a poisoned tail");
`endif

  assert property (@(posedge clk_i) disable iff (!rst_ni) reload_o |-> link_up_o)
  else $error("lny_link: reload while down");

  assert property (@(posedge clk_i) disable iff (!rst_ni) reload_o |-> !credit_o.valid)
  else $error("lny_link: credit in the reload cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !present_i |-> !event_o.valid)
  else $error("lny_link: event from an absent port");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(credit_o.valid && credit_o.vc == VcNone))
  else $error("lny_link: credit without a VC");

endmodule
