// Clock phases, wire flights and PHY phase codes of the two tiles

class tb_link_clock;

  // Side 0 is A, side 1 is B. Flight s is the wire flight into side s.
  int    period;
  real   phase[2];
  int    flight[2];
  int    stretch[2];
  int    drift_left[2];
  real   trained_phase[2];
  real   previous_phase[2];
  real   mark_time[2];

  function new();
    period = ClockPeriodPs;
    foreach (phase[s]) begin
      phase[s]      = 0.0;
      flight[s]     = 0;
      stretch[s]    = 0;
      drift_left[s] = 0;
      trained_phase[s]  = 0.0;
      previous_phase[s] = 0.0;
      mark_time[s]      = 0.0;
    end
  endfunction

  // Initial delay of a clock generator, so the first rising edge sits at the phase
  function int first_edge(int side);
    real wrapped;
    wrapped = phase[side] - $floor(phase[side] / period) * period;
    return int'($floor(wrapped));
  endfunction

  // Half period of the next half cycle, with any drift folded in
  function int next_half(int side);
    int half;
    half = period / 2;
    if (drift_left[side] != 0) begin
      int step;
      step = drift_left[side] > 0 ? stretch[side] : -stretch[side];
      if ((drift_left[side] > 0 && step > drift_left[side]) ||
          (drift_left[side] < 0 && step < drift_left[side])) begin
        step = drift_left[side];
      end
      drift_left[side] -= step;
      phase[side] += step;
      half += step;
    end
    return half;
  endfunction

  // Move a clock by amount ps, in steps of rate ps per half cycle
  function void start_drift(int side, int amount, int rate);
    drift_left[side] = amount;
    stretch[side]    = rate;
  endfunction

  function bit drifting();
    return drift_left[0] != 0 || drift_left[1] != 0;
  endfunction

  // Time from a local rising edge to the next rising edge of the forwarded clock
  function real forward_delay(int side);
    real d;
    d = phase[1-side] + flight[side] - phase[side];
    d = d - $floor(d / period) * period;
    return d;
  endfunction

  // The PHY code: floor(64 d / T)
  function logic [PhaseBits-1:0] code(int side);
    int value;
    value = int'($floor(64.0 * forward_delay(side) / period));
    if (value > 63) value = 63;
    return PhaseBits'(value);
  endfunction

  // How much later the local edge comes than the neighbour's, in cycles, in [-0.5, 0.5)
  function real offset_cycles(int side);
    real d;
    d = (phase[side] - phase[1-side]) / period;
    d = d - $floor(d + 0.5);
    return d;
  endfunction

  // Drift of the receiver against the sender since its last training start, in cycles
  function void mark_training(int side);
    previous_phase[side] = trained_phase[side];
    trained_phase[side]  = phase[side] - phase[1-side];
    mark_time[side]      = $realtime;
  endfunction

  function real drift_since_previous(int side);
    return (phase[side] - phase[1-side] - previous_phase[side]) / period;
  endfunction

  function real drift_since_training(int side);
    return (phase[side] - phase[1-side] - trained_phase[side]) / period;
  endfunction

  // Pad the receiver's training should choose, from the read point and path budget
  function int expected_pad(int side, int latency, real shift);
    int  q;
    int  distance;
    real path;
    q        = (int'(code(side)) + 32) % 64;
    distance = 64 * (q <= 56 ? 2 : 3) - q;
    path     = real'(flight[side]) / period + 0.5 + distance / 64.0 + shift;
    return latency - 1 - int'($floor(path));
  endfunction

  // Round trip the spec's formula gives, 64 R = 2 f + 128 + D + D'
  function real expected_round_trip();
    real sum;
    sum = 2.0;
    for (int side = 0; side < 2; side++) begin
      int q;
      q = (int'(code(side)) + 32) % 64;
      sum += (64 * (q <= 56 ? 2 : 3) - q) / 64.0 + real'(flight[side]) / period;
    end
    return sum;
  endfunction

  function string describe();
    return $sformatf("phase A %0.1f ps, B %0.1f ps, flight A->B %0d ps, B->A %0d ps, codes A %0d B %0d",
                     phase[0], phase[1], flight[1], flight[0], code(0), code(1));
  endfunction

endclass
