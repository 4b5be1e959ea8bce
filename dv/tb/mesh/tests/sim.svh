// Mesh simulation for make sim: scheduled and best-effort traffic together,
// with per-class hop-latency histograms

class sim_test extends sched_exact_test;
  string traffic = "uniform";

  virtual function void configure();
    super.configure();
    load_permille = 900;
    flit_target = 10000;
    void'($value$plusargs("sched_flits=%d", flit_target));
    void'($value$plusargs("traffic=%s", traffic));
  endfunction

  virtual function void results();
    $display("make sim: %0dx%0d mesh, %s build, seed %0d, traffic %s, load %0d.%03d, schedule %s, L = %0d",
             rows, cols, (RectCount == 8) ? "small" : "large", seed, traffic,
             load_permille / 1000, load_permille % 1000, schedule_path, link_latency);
    $display("make sim: %0d best-effort head hops and %0d scheduled hops measured",
             best_effort_seen, hops_measured);
    super.results();
  endfunction
endclass
