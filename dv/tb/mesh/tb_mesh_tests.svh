// Test selection by +test=NAME

`include "tb_mesh_test_time_drift.svh"
`include "tb_mesh_test_link_repair.svh"
`include "tb_mesh_test_reserve_low.svh"

function automatic mesh_test make_test(string name);
  case (name)
    "smoke": begin
      mesh_test_smoke test = new();
      return test;
    end
    "random": begin
      mesh_test_random test = new();
      return test;
    end
    "tables": begin
      mesh_test_tables test = new();
      return test;
    end
    "flips": begin
      mesh_test_flips test = new();
      return test;
    end
    "stuck": begin
      mesh_test_stuck test = new();
      return test;
    end
    "tile_reset": begin
      mesh_test_tile_reset test = new();
      return test;
    end
    "link_kill": begin
      mesh_test_link_kill test = new();
      return test;
    end
    "tap_reset": begin
      mesh_test_tap_reset test = new();
      return test;
    end
    "latency": begin
      mesh_test_latency test = new();
      return test;
    end
    "backpressure": begin
      mesh_test_backpressure test = new();
      return test;
    end
    "ordering": begin
      mesh_test_ordering test = new();
      return test;
    end
    "saturation": begin
      mesh_test_saturation test = new();
      return test;
    end
    "drift": begin
      mesh_test_drift test = new();
      return test;
    end
    "dr1": begin
      mesh_test_dr1 test = new();
      return test;
    end
    "time_sync": begin
      time_sync_test test = new();
      return test;
    end
    "time_reset": begin
      time_reset_test test = new();
      return test;
    end
    "commit_time": begin
      commit_time_test test = new();
      return test;
    end
    "commit_straddle": begin
      commit_straddle_test test = new();
      return test;
    end
    "released_bank": begin
      released_bank_test test = new();
      return test;
    end
    "stuck_retrain": begin
      stuck_retrain_test test = new();
      return test;
    end
    "sched_exact": begin
      sched_exact_test test = new();
      return test;
    end
    "sched_commit": begin
      sched_commit_test test = new();
      return test;
    end
    "sched_demote": begin
      sched_demote_test test = new();
      return test;
    end
    "sched_reset": begin
      sched_reset_test test = new();
      return test;
    end
    "sim": begin
      sim_test test = new();
      return test;
    end
    "counters": begin
      counters_test test = new();
      return test;
    end
    "late_answer": begin
      late_answer_test test = new();
      return test;
    end
    "stale_response": begin
      stale_response_test test = new();
      return test;
    end
    "aged_request": begin
      mesh_test_aged_request test = new();
      return test;
    end
    "inject_share": begin mesh_test_inject_share test = new(); return test; end
    "commit_aged_write": begin
      commit_aged_write_test test = new();
      return test;
    end
    "link_retry": begin
      mesh_test_link_retry test = new();
      return test;
    end
    "retrain_reset": begin
      mesh_test_retrain_reset test = new();
      return test;
    end
    "commit_turns": begin
      commit_turns_test test = new();
      return test;
    end
    "reset_rewrite": begin
      reset_rewrite_test test = new();
      return test;
    end
    "write_rate": begin
      write_rate_test test = new();
      return test;
    end
    "time_drift": begin
      time_drift_test test = new();
      return test;
    end
    "link_repair": begin
      link_repair_test test = new();
      return test;
    end
    "reserve_low": begin
      mesh_test_reserve_low test = new();
      return test;
    end
    default: return null;
  endcase
endfunction
