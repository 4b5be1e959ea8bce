// A commit lands on the same time value at every router

class commit_time_test extends time_base_test;
  int lead = 2000;

  virtual function void configure();
    txns_per_tile = 60;
    load_permille = 200;
    timeout_cycles = 3000;
  endfunction

  virtual task setup();
    sync_with_cut();
  endtask

  virtual task stimulus();
    longint          seen_largest;
    longint unsigned at;
    write_bank(1, route);
    at = time_of(root) + longint'(lead);
    start_watch(at, 1'b1);
    arm_commit(at, timeout_cycles + 200);
    if (time_of(root) + 64 > at) fail("the commit time passed before every router was armed");
    wait_time(root, at + 64);
    check_flips();
    sample_window(window, "across the commit", seen_largest);
    $display("commit_time: %0d heads injected with a wrong epoch, %0d straddled the commit",
             epoch_errors, straddles);
    done = 1;
  endtask
endclass
