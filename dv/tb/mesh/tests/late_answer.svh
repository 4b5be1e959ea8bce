// Answers that reach the source after its timeout

// Random traffic under a timeout shorter than a loaded round trip. A request
// whose answer comes late ends with SLVERR, and the late answer must be
// dropped at the source without completing any other request, so every
// request may fail here but the data of the rest is still checked.
class late_answer_test extends mesh_test;
  localparam reg_addr_t RegTimeouts = RegNiBase + 14'h005;

  virtual function void configure();
    timeout_cycles = 200;
    txns_per_tile = 300;
  endfunction

  virtual function void prepare();
    for (int t = 0; t < tiles; t++) if (map.tile_alive(t)) scoreboard.disturb(t);
  endfunction

  // Every SLVERR must be a timeout that an NI counted
  virtual task check();
    int timeouts = 0;
    super.check();
    for (int t = 0; t < tiles; t++) begin
      register_op operation = new();
      if (!map.tile_alive(t)) continue;
      operation.write = 1'b0;
      operation.addr = RegTimeouts;
      register_access(t, operation);
      if (operation.error) fail($sformatf("tile %0d: TIMEOUTS read answered with an error", t));
      timeouts += int'(operation.data);
    end
    $display("late_answer: %0d requests timed out, %0d ended with SLVERR, longest wait %0d cycles",
             timeouts, scoreboard.failed_allowed, scoreboard.longest_wait);
    if (timeouts == 0) fail("no request timed out, so no answer came late");
    if (timeouts != scoreboard.failed_allowed)
      fail($sformatf("%0d requests ended with SLVERR, the NIs counted %0d timeouts",
                     scoreboard.failed_allowed, timeouts));
  endtask
endclass
