// Link state and training controller
//
// The link is off, training, failed, settling, reloading credits or up.
// Training walks both ends through five steps in lockstep: wire patterns,
// the bad-wire map, the round trip, the phase codes and done. Each side
// advances when its own work is done and the neighbour has said ready. A
// keep retrain (drift or register request) leaves the replay state alone,
// while a full one follows a link-down and ends with the credit reload.

module lny_link_train
  import lny_pkg::*;
  import lny_link_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             present_i,
    input  logic                             enable_i,
    input  logic                             retrain_i,
    input  logic          [             4:0] latency_i,
    input  logic                             retry_exceeded_i,
    input  logic                             drift_i,
    input  logic                             crossing_running_i,
    input  logic                             rx_train_valid_i,
    input  logic                             rx_train_inverted_i,
    // The check field was verified by the receiver
    /* verilator lint_off UNUSEDSIGNAL */
    input  train_msg_t                       rx_train_msg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  link_wires_t                      rx_wire_error_i,
    input  logic                             rx_bad_i,
    input  logic                             rx_reload_valid_i,
    input  vc_occupancy_t                    rx_reload_occupancy_i,
    input  logic          [   PhaseBits-1:0] trained_phase_i,
    input  logic          [DistanceBits-1:0] read_distance_i,
    input  logic                             tx_queue_empty_i,
    input  logic                             poison_pending_i,
    output logic                             align_o,
    output logic                             track_o,
    output logic                             pad_load_o,
    output logic          [     PadBits-1:0] pad_length_o,
    output tx_mode_e                         tx_mode_o,
    output train_msg_t                       tx_train_msg_o,
    output logic                             tx_train_invert_o,
    output logic                             tx_reload_launch_o,
    output wire_map_t                        tx_map_o,
    output wire_map_t                        rx_map_o,
    output logic                             discard_o,
    output logic                             clear_o,
    output logic                             pause_o,
    output logic                             resume_o,
    output logic                             credit_enable_o,
    output logic                             ready_gate_o,
    output logic                             rx_run_o,
    output logic                             link_up_o,
    output logic                             reload_o,
    output vc_occupancy_t                    reload_occupancy_o,
    output logic          [             7:0] round_trip_o,
    output logic signed   [            15:0] flight_o,
    output logic signed   [            15:0] clock_offset_o,
    output logic          [   PhaseBits-1:0] neighbour_phase_o,
    output logic                             training_o,
    output logic                             reloading_o,
    output logic                             keep_o,
    output logic          [             2:0] step_o,
    output fail_reason_e                     fail_reason_o,
    output logic                             event_down_o,
    output logic                             event_retrain_o,
    output logic                             event_fail_o
);

  typedef enum logic [2:0] {
    STATE_OFF,
    STATE_TRAIN,
    STATE_FAIL,
    STATE_SETTLE,
    STATE_RELOAD,
    STATE_UP
  } state_e;

  typedef struct packed {
    group_map_t map;
    logic       too_many;
  } judgement_t;

  // Bad wires of part of a group: how many (3 for more than two) and the
  // positions of the lowest two
  typedef struct packed {
    logic [1:0]              count;
    logic [PositionBits-1:0] first;
    logic [PositionBits-1:0] second;
  } tally_t;

  localparam int TallyLeaves = 2 ** $clog2(DataGroupWires);

  localparam int TimerBits = $clog2(StepTimeout + 1);
  localparam int CountBits = $clog2(PatternTarget + 1);
  localparam int ProbeBits = 6;
  localparam int SettleCycles = 32;
  localparam int GateCycles = 4;
  localparam logic [7:0] ValueReady = 8'h80;
  localparam logic [TimerBits-1:0] TimerLinger = TimerBits'(LingerCycles);
  localparam logic [TimerBits-1:0] TimerLimit = TimerBits'(StepTimeout);
  localparam logic [CountBits-1:0] CountTarget = CountBits'(PatternTarget);
  localparam logic [7:0] RoundTripLimit = 8'(RoundTripMax);
  localparam logic [PadBits-1:0] PadLimit = PadBits'(PadMax);
  localparam logic [PadBits-1:0] PadOne = PadBits'(1);
  localparam logic [6:0] LossCount = 7'(LossLimit);
  localparam logic [2:0] TrainSeenCount = 3'(TrainSeenLimit);
  localparam logic [2:0] GateCount = 3'(GateCycles);
  localparam int SettleBits = $clog2(SettleCycles + 1);
  localparam logic [SettleBits-1:0] SettleLast = SettleBits'(SettleCycles - 1);
  localparam logic [MapIndexBits-1:0] MapIndexLast = MapIndexBits'(MapEntries - 1);
  localparam logic [ProbeBits-1:0] ProbeLimit = ProbeBits'(ProbeTimeout);

  state_e                                     state_q;
  ctrl_kind_e                                 step_q;
  logic                                       keep_q;
  logic          [             TimerBits-1:0] timer_q;
  logic                                       partner_ready_q;
  logic                                       local_ready;
  logic                                       partner_ready_now;
  logic                                       advance;
  logic                                       restart_rule;
  logic                                       partner_lost_state;
  ctrl_kind_e                                 rx_kind;
  logic                                       rx_ready;

  // Actions
  logic                                       start_full;
  logic                                       start_keep;
  logic                                       go_down;
  logic                                       go_off;
  logic                                       fail;
  fail_reason_e                               fail_reason;
  logic                                       finish;
  logic                                       retrain_pending_q;

  // Pattern step
  logic          [             CountBits-1:0] pattern_count_q    [         2];
  link_wires_t                                bad_wires_q;
  logic                                       judged_q;
  logic          [                       6:0] pattern_tick_q;
  logic                                       invert_q;
  judgement_t                                 judgement          [WireGroups];
  judgement_t                                 judgement_q        [WireGroups];
  logic                                       counted_q;
  wire_map_t                                  own_map_q;

  // Map step
  logic          [          MapIndexBits-1:0] map_index_q;
  wire_map_t                                  partner_map_q;
  logic          [            MapEntries-1:0] map_got_q;
  logic          [          PositionBits-1:0] map_send_position;
  wire_map_t                                  tx_map_q;
  wire_map_t                                  rx_map_q;

  // Round trip step
  logic                                       probe_waiting_q;
  logic          [             ProbeBits-1:0] probe_count_q;
  logic          [             ProbeBits-1:0] last_measure_q;
  logic                                       last_valid_q;
  logic                                       rtt_done_q;
  logic          [                       7:0] round_trip_q;
  logic                                       probe_now;
  logic                                       echo_now;
  logic                                       echo_seen;

  // Phase step
  logic          [             PhaseBits-1:0] partner_phase_q;
  logic                                       phase_got_q;
  logic                                       computed_q;
  logic signed   [                      15:0] two_flight;
  logic signed   [                      15:0] unpadded;
  logic signed   [                      15:0] whole_cycles;
  logic signed   [                      15:0] pad_length;
  logic signed   [                       7:0] offset;
  logic signed   [                      15:0] flight_q;
  logic signed   [                      15:0] offset_q;
  logic          [               PadBits-1:0] pad_q;

  // Running link
  logic          [                       2:0] train_seen_q;
  logic          [                       6:0] bad_run_q;
  logic          [$clog2(SettleCycles+1)-1:0] settle_q;
  logic                                       launched_q;
  logic                                       reload_launch;
  logic                                       reload_abort;
  logic                                       have_reload_q;
  vc_occupancy_t                              peer_occupancy_q;
  logic          [                       2:0] gate_q;
  logic                                       go_up;
  fail_reason_e                               fail_reason_q;
  logic                                       link_up;
  logic                                       loss;
  logic                                       partner_training;
  logic                                       partner_keep;

  // Received training message
  assign rx_kind = rx_train_msg_i.kind;
  assign rx_ready = rx_train_msg_i.value[7];

  assign partner_ready_now = rx_train_valid_i && (state_q == STATE_TRAIN) &&
      ((rx_kind > step_q) || ((rx_kind == step_q) && rx_ready));
  assign restart_rule = rx_train_valid_i && (state_q == STATE_TRAIN) &&
      ((4'(rx_kind) + 4'd1 < 4'(step_q)) || ((4'(rx_kind) + 4'd1 == 4'(step_q)) && !rx_ready));
  assign partner_lost_state = rx_train_valid_i && (state_q == STATE_TRAIN) && keep_q &&
      ((rx_kind == CTRL_TRAIN_PATTERN) || (rx_kind == CTRL_TRAIN_DONE)) &&
      !rx_train_msg_i.value[6];

  // Bad-wire judgement, one group at a time in parallel. A tree of merges
  // finds the two lowest bad wires and whether there are more, in log depth,
  // because a borrow chain over 66 wires missed the clock.
  function automatic tally_t merge_tally(tally_t low, tally_t high);
    tally_t     result;
    logic [2:0] sum;
    sum          = {1'b0, low.count} + {1'b0, high.count};
    result.count = (sum > 3'd3) ? 2'd3 : sum[1:0];
    case (low.count)
      2'd0: begin
        result.first  = high.first;
        result.second = high.second;
      end
      2'd1: begin
        result.first  = low.first;
        result.second = high.first;
      end
      default: begin
        result.first  = low.first;
        result.second = low.second;
      end
    endcase
    return result;
  endfunction

  function automatic judgement_t judge_group(logic [DataGroupWires-1:0] bits);
    tally_t     node[2*TallyLeaves];
    judgement_t result;
    for (int index = 0; index < TallyLeaves; index++) begin
      node[TallyLeaves+index].count  = (index < DataGroupWires) ? {1'b0, bits[index]} : 2'd0;
      node[TallyLeaves+index].first  = node[TallyLeaves+index].count[0] ?
          PositionBits'(unsigned'(index)) : PositionNone;
      node[TallyLeaves+index].second = PositionNone;
    end
    for (int index = TallyLeaves - 1; index > 0; index--) begin
      node[index] = merge_tally(node[2*index], node[2*index+1]);
    end
    result.map.first  = node[1].first;
    result.map.second = node[1].second;
    result.too_many   = (node[1].count == 2'd3);
    return result;
  endfunction

  for (genvar group = 0; group < WireGroups; group++) begin : g_judge
    localparam int Width = group_width(group) + SparesPerGrp;
    logic [DataGroupWires-1:0] errors;

    assign errors = {{(DataGroupWires - Width) {1'b0}}, bad_wires_q[group_wire_base(group)+:Width]};
    assign judgement[group] = judge_group(errors);
  end

  // Pattern, round trip and phase results
  assign two_flight = 16'sd64 * signed'({8'd0, round_trip_q}) - 16'sd128 -
      signed'({8'd0, read_distance_i}) - signed'({8'd0, read_distance(
      partner_phase_q
  )});
  assign unpadded = two_flight + 16'sd64 + 16'sd2 * signed'({8'd0, read_distance_i});
  assign whole_cycles = unpadded >>> 7;
  assign pad_length = signed'({11'd0, latency_i}) - 16'sd1 - whole_cycles;
  assign offset = 8'(16'sd2 * two_flight - 16'sd4 * signed'({10'd0, trained_phase_i}));

  // Local readiness per step
  always_comb begin
    case (step_q)
      CTRL_TRAIN_PATTERN: local_ready = judged_q;
      CTRL_TRAIN_MAP:     local_ready = &map_got_q;
      CTRL_TRAIN_RTT:     local_ready = rtt_done_q;
      CTRL_TRAIN_PHASE:   local_ready = computed_q;
      default:            local_ready = (timer_q >= TimerLinger);
    endcase
  end

  assign advance = (state_q == STATE_TRAIN) && local_ready &&
      (partner_ready_now || (partner_ready_q && !rx_train_valid_i));
  assign finish = advance && (step_q == CTRL_TRAIN_DONE);

  // Failures found in this cycle
  always_comb begin
    fail = 1'b0;
    fail_reason = FAIL_NONE;
    if (state_q == STATE_TRAIN) begin
      if (step_q == CTRL_TRAIN_PATTERN && !judged_q && counted_q) begin
        for (int group = 0; group < WireGroups; group++) begin
          if (judgement_q[group].too_many) fail = 1'b1;
        end
        if (fail) fail_reason = FAIL_WIRES;
      end
      if (step_q == CTRL_TRAIN_RTT && rtt_done_q && round_trip_q > RoundTripLimit) begin
        fail = 1'b1;
        fail_reason = FAIL_ROUND_TRIP;
      end
      if (step_q == CTRL_TRAIN_PHASE && computed_q) begin
        // Both codes round down, so a zero flight can measure as -1/128
        if (flight_q < -16'sd1) begin
          fail = 1'b1;
          fail_reason = FAIL_ROUND_TRIP;
        end else if (pad_q < PadOne || pad_q > PadLimit) begin
          fail = 1'b1;
          fail_reason = FAIL_LATENCY;
        end
      end
    end
  end

  // Credit reload. The reload word waits for the poisoned tails, which also
  // empties the pad, and for three cycles of low ready with an empty input
  // queue, so its occupancy counts every flit. We go up once our own reload
  // is out and we hold the neighbour's. The neighbour only sends flits and
  // credits after it has taken our reload, so nothing reaches credit_o before
  // reload_o. reload_abort spells out what ends the step early, which keeps
  // the training judgement off the path into the TX word.
  assign reload_abort = !present_i || !enable_i || partner_training || retry_exceeded_i ||
      (timer_q == TimerLimit);
  assign reload_launch = (state_q == STATE_RELOAD) && !launched_q && !poison_pending_i &&
      tx_queue_empty_i && (gate_q == GateCount) && !reload_abort;
  assign go_up = (state_q == STATE_RELOAD) && launched_q && (have_reload_q || rx_reload_valid_i) &&
      !reload_abort;

  // Running-link monitors
  assign link_up = (state_q == STATE_UP) || go_up ||
      ((state_q == STATE_TRAIN || state_q == STATE_SETTLE) && keep_q);
  assign loss = (bad_run_q == LossCount);
  assign partner_training = (train_seen_q == TrainSeenCount);
  assign partner_keep = (rx_kind == CTRL_TRAIN_PATTERN) && rx_train_msg_i.value[6];

  // Decisions
  always_comb begin
    start_full = 1'b0;
    start_keep = 1'b0;
    go_down    = 1'b0;
    go_off     = 1'b0;
    if (!present_i || !enable_i) begin
      go_off  = (state_q != STATE_OFF);
      go_down = link_up;
    end else begin
      case (state_q)
        STATE_OFF: start_full = crossing_running_i;
        STATE_FAIL: start_full = retrain_i;
        STATE_TRAIN: begin
          // A keep retrain that stalls in a step gives up rather than
          // restarting, because a dead direction would keep the link up
          // without traffic for ever.
          if (fail && keep_q) begin
            go_down = 1'b1;
          end else if (partner_lost_state || (keep_q && timer_q == TimerLimit)) begin
            go_down    = 1'b1;
            start_full = 1'b1;
          end else if (restart_rule || drift_i || timer_q == TimerLimit) begin
            start_full = !keep_q;
            start_keep = keep_q;
          end
        end
        STATE_SETTLE: ;
        STATE_RELOAD: start_full = reload_abort;
        default: begin
          if (retry_exceeded_i || loss || (partner_training && !partner_keep)) begin
            go_down    = 1'b1;
            start_full = 1'b1;
          end else if (partner_training || drift_i || retrain_i) begin
            start_keep = 1'b1;
          end
        end
      endcase
    end
  end

  // Link state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= STATE_OFF;
      step_q            <= CTRL_TRAIN_PATTERN;
      keep_q            <= 1'b0;
      timer_q           <= '0;
      partner_ready_q   <= 1'b0;
      fail_reason_q     <= FAIL_NONE;
      retrain_pending_q <= 1'b0;
      settle_q          <= '0;
    end else begin
      retrain_pending_q <= go_down && start_full;
      if (go_off) begin
        state_q <= STATE_OFF;
        keep_q  <= 1'b0;
      end else if (start_full || start_keep) begin
        state_q         <= STATE_TRAIN;
        step_q          <= CTRL_TRAIN_PATTERN;
        keep_q          <= start_keep;
        timer_q         <= '0;
        partner_ready_q <= 1'b0;
        fail_reason_q   <= FAIL_NONE;
      end else if (fail) begin
        state_q       <= STATE_FAIL;
        keep_q        <= 1'b0;
        fail_reason_q <= fail_reason;
      end else if (finish) begin
        state_q  <= STATE_SETTLE;
        settle_q <= '0;
        timer_q  <= '0;
      end else if (advance) begin
        step_q          <= ctrl_kind_e'(4'(step_q) + 4'd1);
        timer_q         <= '0;
        partner_ready_q <= 1'b0;
      end else begin
        if (timer_q != TimerLimit) timer_q <= timer_q + 1'b1;
        // The last valid message counts. One without ready means that the
        // neighbour has restarted since its earlier ones.
        if (rx_train_valid_i) partner_ready_q <= partner_ready_now;
        if (state_q == STATE_SETTLE) begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == SettleLast) begin
            state_q <= keep_q ? STATE_UP : STATE_RELOAD;
            timer_q <= '0;
          end
        end
        if (go_up) state_q <= STATE_UP;
      end
    end
  end

  // Pattern step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pattern_count_q[0] <= '0;
      pattern_count_q[1] <= '0;
      bad_wires_q        <= '0;
      judged_q           <= 1'b0;
      own_map_q          <= MapNone;
      pattern_tick_q     <= '0;
      invert_q           <= 1'b0;
    end else if (start_full || start_keep) begin
      pattern_count_q[0] <= '0;
      pattern_count_q[1] <= '0;
      bad_wires_q        <= '0;
      judged_q           <= 1'b0;
    end else if (state_q == STATE_TRAIN && step_q == CTRL_TRAIN_PATTERN) begin
      pattern_tick_q <= pattern_tick_q + 1'b1;
      invert_q       <= !invert_q;
      if (rx_train_valid_i && rx_kind == CTRL_TRAIN_PATTERN && !judged_q) begin
        bad_wires_q <= bad_wires_q | rx_wire_error_i;
        if (pattern_count_q[rx_train_inverted_i] != CountTarget) begin
          pattern_count_q[rx_train_inverted_i] <= pattern_count_q[rx_train_inverted_i] + 1'b1;
        end
      end
      if (!judged_q && counted_q) begin
        judged_q <= 1'b1;
        for (int group = 0; group < WireGroups; group++) begin
          own_map_q[group] <= judgement_q[group].map;
        end
      end
    end
  end

  // The judgement is registered, and it is taken one cycle after both
  // counts are complete. The bad-wire encoders would otherwise feed the
  // restart decision, which enables most of the training flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q <= 1'b0;
      for (int group = 0; group < WireGroups; group++) begin
        judgement_q[group] <= '{map: GroupMapNone, too_many: 1'b0};
      end
    end else begin
      counted_q <= (state_q == STATE_TRAIN) && (step_q == CTRL_TRAIN_PATTERN) && !start_full &&
          !start_keep && pattern_count_q[0] == CountTarget && pattern_count_q[1] == CountTarget;
      for (int group = 0; group < WireGroups; group++) begin
        judgement_q[group] <= judgement[group];
      end
    end
  end

  // Map step
  always_comb begin
    padded_map_t own_map;
    group_map_t  sent_group;
    own_map = pad_map(own_map_q);
    sent_group = own_map[map_index_q[MapIndexBits-1:1]];
    map_send_position = map_index_q[0] ? sent_group.second : sent_group.first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_index_q   <= '0;
      map_got_q     <= '0;
      partner_map_q <= MapNone;
      tx_map_q      <= MapNone;
      rx_map_q      <= MapNone;
    end else if (start_full || start_keep) begin
      map_got_q <= '0;
    end else if (state_q == STATE_TRAIN && step_q == CTRL_TRAIN_MAP) begin
      map_index_q <= (map_index_q == MapIndexLast) ? '0 : map_index_q + 1'b1;
      if (rx_train_valid_i && rx_kind == CTRL_TRAIN_MAP &&
          int'(rx_train_msg_i.phase) < MapEntries) begin
        map_got_q[MapIndexBits'(rx_train_msg_i.phase)] <= 1'b1;
        if (rx_train_msg_i.phase[0]) begin
          partner_map_q[rx_train_msg_i.phase>>1].second <= rx_train_msg_i.value[PositionBits-1:0];
        end else begin
          partner_map_q[rx_train_msg_i.phase>>1].first <= rx_train_msg_i.value[PositionBits-1:0];
        end
      end
      if (advance) begin
        tx_map_q <= partner_map_q;
        rx_map_q <= own_map_q;
      end
    end
  end

  // Round trip step. The echo goes out one cycle after the probe is read,
  // which is the ack offset, so R is also the ack delay.
  assign probe_now = (state_q == STATE_TRAIN) && (step_q == CTRL_TRAIN_RTT) && !probe_waiting_q &&
      !rtt_done_q;
  assign echo_now = rx_train_valid_i && (rx_kind == CTRL_TRAIN_RTT) && rx_train_msg_i.value[1];
  assign echo_seen = rx_train_valid_i && (rx_kind == CTRL_TRAIN_RTT) && rx_train_msg_i.value[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe_waiting_q <= 1'b0;
      probe_count_q   <= '0;
      last_measure_q  <= '0;
      last_valid_q    <= 1'b0;
      rtt_done_q      <= 1'b0;
      round_trip_q    <= '0;
    end else if (start_full || start_keep) begin
      probe_waiting_q <= 1'b0;
      last_valid_q    <= 1'b0;
      rtt_done_q      <= 1'b0;
    end else if (probe_now) begin
      probe_waiting_q <= 1'b1;
      probe_count_q   <= '0;
    end else if (probe_waiting_q) begin
      probe_count_q <= probe_count_q + 1'b1;
      if (echo_seen) begin
        probe_waiting_q <= 1'b0;
        last_measure_q  <= probe_count_q;
        last_valid_q    <= 1'b1;
        if (last_valid_q && last_measure_q == probe_count_q) begin
          rtt_done_q   <= 1'b1;
          round_trip_q <= 8'(probe_count_q);
        end
      end else if (probe_count_q == ProbeLimit) begin
        probe_waiting_q <= 1'b0;
        last_valid_q    <= 1'b0;
      end
    end
  end

  // Phase step
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      partner_phase_q <= '0;
      phase_got_q     <= 1'b0;
      computed_q      <= 1'b0;
      flight_q        <= '0;
      offset_q        <= '0;
      pad_q           <= PadBits'(1);
    end else if (start_full || start_keep) begin
      phase_got_q <= 1'b0;
      computed_q  <= 1'b0;
    end else if (state_q == STATE_TRAIN && step_q == CTRL_TRAIN_PHASE) begin
      if (rx_train_valid_i && rx_kind == CTRL_TRAIN_PHASE && !phase_got_q) begin
        partner_phase_q <= rx_train_msg_i.phase;
        phase_got_q     <= 1'b1;
      end
      if (phase_got_q && !computed_q) begin
        computed_q <= 1'b1;
        flight_q <= two_flight;
        offset_q <= 16'(offset);
        pad_q      <= (pad_length < 0) ? '0 : (pad_length > 16'sd15) ? 4'd15 :
            PadBits'(unsigned'(pad_length));
      end
    end
  end

  // Training message
  always_comb begin
    logic [7:0] value;
    ctrl_kind_e kind;
    logic [PhaseBits-1:0] phase;
    kind  = step_q;
    phase = trained_phase_i;
    value = local_ready ? ValueReady : 8'h00;
    case (step_q)
      // The count advances every second cycle. Stepping it with the
      // inversion would leave its low bit at one level on the wires, and a
      // wire stuck at that level would pass for good.
      CTRL_TRAIN_PATTERN: value[6:0] = {keep_q, pattern_tick_q[6:1]};
      CTRL_TRAIN_MAP: begin
        phase      = PhaseBits'(map_index_q);
        value[6:0] = map_send_position;
      end
      CTRL_TRAIN_RTT:     value[1:0] = {probe_now, echo_now};
      CTRL_TRAIN_PHASE:   ;
      default:            value[6] = keep_q;
    endcase
    tx_train_msg_o = make_train(kind, phase, value);
  end

  assign tx_train_invert_o = (step_q == CTRL_TRAIN_PATTERN) && invert_q;

  // Running link: training seen, words lost, settle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_seen_q <= '0;
      bad_run_q    <= '0;
    end else if (state_q == STATE_UP || state_q == STATE_RELOAD) begin
      if (!rx_train_valid_i) train_seen_q <= '0;
      else if (!partner_training) train_seen_q <= train_seen_q + 1'b1;
      if (!rx_bad_i) bad_run_q <= '0;
      else if (!loss) bad_run_q <= bad_run_q + 1'b1;
    end else begin
      train_seen_q <= '0;
      bad_run_q    <= '0;
    end
  end

  // Credit reload. The neighbour's reload can arrive while we still settle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launched_q       <= 1'b0;
      have_reload_q    <= 1'b0;
      peer_occupancy_q <= '0;
      gate_q           <= '0;
    end else if (state_q != STATE_RELOAD && state_q != STATE_SETTLE) begin
      launched_q    <= 1'b0;
      have_reload_q <= 1'b0;
      gate_q        <= '0;
    end else begin
      if (state_q == STATE_RELOAD && gate_q != GateCount) gate_q <= gate_q + 1'b1;
      if (reload_launch) launched_q <= 1'b1;
      if (rx_reload_valid_i && !have_reload_q) begin
        have_reload_q    <= 1'b1;
        peer_occupancy_q <= rx_reload_occupancy_i;
      end
    end
  end

  // Outputs
  always_comb begin
    case (state_q)
      STATE_TRAIN:  tx_mode_o = TX_TRAIN;
      STATE_SETTLE: tx_mode_o = TX_IDLE;
      STATE_RELOAD: tx_mode_o = TX_RELOAD;
      STATE_UP:     tx_mode_o = TX_RUN;
      default:      tx_mode_o = TX_QUIET;
    endcase
  end

  assign align_o = start_full || start_keep;
  assign track_o = (state_q != STATE_OFF) && (state_q != STATE_FAIL);
  assign pad_load_o = finish;
  assign pad_length_o = pad_q;
  assign tx_reload_launch_o = reload_launch;
  assign tx_map_o = tx_map_q;
  assign rx_map_o = rx_map_q;
  assign discard_o = !link_up;
  assign clear_o = go_down || start_full;
  assign pause_o = start_keep && (state_q == STATE_UP);
  assign resume_o              = (state_q == STATE_SETTLE) && keep_q &&
      (settle_q == SettleLast) && !go_off && !go_down;
  assign credit_enable_o = link_up || launched_q;
  assign ready_gate_o = ((state_q == STATE_RELOAD) && !go_up) ||
      ((state_q == STATE_TRAIN || state_q == STATE_SETTLE) && keep_q);
  assign rx_run_o = (state_q == STATE_SETTLE) || (state_q == STATE_RELOAD) || (state_q == STATE_UP);
  assign link_up_o = link_up;
  assign reload_o = go_up;
  assign reload_occupancy_o = have_reload_q ? peer_occupancy_q : rx_reload_occupancy_i;
  assign round_trip_o = round_trip_q;
  assign flight_o = flight_q;
  assign clock_offset_o = offset_q;
  assign neighbour_phase_o = partner_phase_q;
  assign training_o = (state_q == STATE_TRAIN);
  assign reloading_o = (state_q == STATE_RELOAD);
  assign keep_o = keep_q;
  assign step_o = (state_q == STATE_TRAIN) ? 3'(step_q) : 3'd0;
  assign fail_reason_o = fail_reason_q;
  assign event_down_o = go_down;
  assign event_retrain_o = (start_keep && state_q == STATE_UP) || retrain_pending_q;
  assign event_fail_o = fail && !go_off && !start_full && !start_keep;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) reload_o |-> link_up_o)
  else $error("lny_link_train: reload while down");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == STATE_TRAIN |-> step_q >= CTRL_TRAIN_PATTERN && step_q <= CTRL_TRAIN_DONE)
  else $error("lny_link_train: unknown training step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !present_i |-> !link_up_o)
  else $error("lny_link_train: absent port is up");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pad_load_o |-> pad_length_o >= PadOne && pad_length_o <= PadLimit)
  else $error("lny_link_train: pad outside its range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == STATE_TRAIN && keep_q && timer_q == TimerLimit && !go_off |-> event_down_o)
  else $error("lny_link_train: keep retrain stalled without going down");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_train_valid_i && !partner_ready_now |-> !advance)
  else $error("lny_link_train: advance on a withdrawn ready");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rx_reload_valid_i |-> state_q != STATE_UP)
  else $error("lny_link_train: reload accepted on an up link");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rx_reload_valid_i && state_q == STATE_RELOAD |-> !have_reload_q)
  else $error("lny_link_train: second reload");

endmodule
