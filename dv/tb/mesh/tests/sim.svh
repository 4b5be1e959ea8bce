// Mesh simulation for make sim: scheduled and best-effort traffic together,
// with per-class hop-latency histograms

class sim_test extends sched_exact_test;
  string  traffic = "uniform";
  longint traffic_start;
  bit     fast_clocks = 1;

  virtual function void configure();
    super.configure();
    load_permille = 900;
    flit_target = 4000;
    void'($value$plusargs("sched_flits=%d", flit_target));
    void'($value$plusargs("traffic=%s", traffic));
    if ($test$plusargs("tile_phases")) fast_clocks = 0;
  endfunction

  // Four tile phases and one link flight, as in the saturation test, so the
  // 8x8 run takes minutes rather than an hour. +tile_phases keeps a phase
  // per tile, as the scheduled-traffic runs do.
  virtual function void prepare();
    if (fast_clocks) begin
      int choices[4];
      int wire_flight = FlightMin + $urandom % (FlightMax - FlightMin + 1);
      foreach (choices[i]) choices[i] = $urandom % Period;
      for (int t = 0; t < tiles; t++) clock_phase[t] = choices[$urandom % 4];
      foreach (flight[i]) flight[i] = wire_flight;
    end
    super.prepare();
  endfunction

  virtual task stimulus();
    traffic_start = cycle;
    super.stimulus();
  endtask

  // Value below which a fraction of one class's hops fall
  function int percentile(int class_index, real fraction);
    longint total = 0;
    longint seen = 0;
    foreach (histogram[class_index][value]) total += histogram[class_index][value];
    foreach (histogram[class_index][value]) begin
      seen += histogram[class_index][value];
      if (real'(seen) >= fraction * real'(total)) return value;
    end
    return 0;
  endfunction

  // Single cycles for the first 16 values, then bins that double
  function void print_bins();
    string names[3] = '{"scheduled", "request", "response"};
    int    low = 1 << 30;
    int    high = 0;
    int    width = 1;
    for (int class_index = 0; class_index < 3; class_index++)
      foreach (histogram[class_index][value]) begin
        if (value < low) low = value;
        if (value > high) high = value;
      end
    $display("make sim: hop latency, router input boundary to the next one, in cycles");
    $display("make sim: %10s %10s %10s %10s", "cycles", names[0], names[1], names[2]);
    for (int start = low; start <= high; start += width) begin
      int    counts[3];
      string label;
      if (start - low >= 16) width = start - low;
      for (int class_index = 0; class_index < 3; class_index++) begin
        counts[class_index] = 0;
        foreach (histogram[class_index][value])
          if (value >= start && value < start + width)
            counts[class_index] += histogram[class_index][value];
      end
      label = (width == 1) ? $sformatf("%0d", start) :
          $sformatf("%0d-%0d", start, start + width - 1);
      $display("make sim: %10s %10d %10d %10d", label, counts[0], counts[1], counts[2]);
    end
    $display("make sim: %10s %10s %10s %10s %10s %10s", "class", "hops", "mean", "median",
             "99 %", "max");
    for (int class_index = 0; class_index < 3; class_index++) begin
      longint total = 0;
      longint sum = 0;
      int     largest = 0;
      foreach (histogram[class_index][value]) begin
        total += histogram[class_index][value];
        sum += longint'(value) * histogram[class_index][value];
        largest = value;
      end
      $display("make sim: %10s %10d %10.1f %10d %10d %10d", names[class_index], total,
               (total > 0) ? real'(sum) / real'(total) : 0.0, percentile(class_index, 0.5),
               percentile(class_index, 0.99), largest);
    end
  endfunction

  virtual function void results();
    $display("make sim: %0dx%0d mesh, %s build, seed %0d, traffic %s, load %0d.%03d, schedule %s, L = %0d",
             rows, cols, (RectCount == 8) ? "small" : "large", seed, traffic,
             load_permille / 1000, load_permille % 1000, schedule_path, link_latency);
    $display("make sim: %0d cycles, traffic from cycle %0d, %s, %0d best-effort head hops and %0d scheduled hops measured",
             cycle, traffic_start, fast_clocks ? "four tile phases and one flight" :
             "a phase per tile", best_effort_seen, hops_measured);
    print_bins();
    super.results();
  endfunction
endclass
