// Adaptive packets forced onto the escape VC at a masked turn

// Reads converge on a tile whose SRAM stalls, so the adaptive request VCs
// around it fill and heads fall back to escape on their primary port. The
// hop checker counts the fall-backs at a turn that the escape mask forbids,
// and checks every escape-to-escape hop against the mask.
class mesh_test_dr1 extends mesh_test;

  virtual function void configure();
    error_permille = 0;
    reads_only = 1;
    hotspot_tile = (rows / 2) * cols + cols / 2;
    hotspot_permille = 700;
    hotspot_stall_permille = 900;
    load_permille = 500;
    txns_per_tile = 150;
    hop_check = 1;
  endfunction

  virtual task check();
    super.check();
    if (hops.turning_fallbacks == 0)
      fail("no adaptive head fell back to escape at a masked turn");
  endtask

endclass
