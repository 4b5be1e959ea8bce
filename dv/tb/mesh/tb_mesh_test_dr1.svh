// Adaptive packets forced onto the escape VC at a masked turn

// Reads converge on the corner tile with the largest coordinates, whose SRAM
// is held not ready in bursts. The adaptive request VCs toward it fill, so a
// read that went south first and still has to go east finds no adaptive VC
// and falls back to the escape VC on its primary port, a north-to-east turn
// that the escape mask forbids. The hop checker counts these fall-backs and
// checks every escape-to-escape hop against the mask.
class mesh_test_dr1 extends mesh_test;

  localparam int HoldCycles = 400;
  localparam int OpenCycles = 300;

  virtual function void configure();
    error_permille = 0;
    reads_only = 1;
    hotspot_tile = rows * cols - 1;
    hotspot_permille = 800;
    load_permille = 600;
    txns_per_tile = 80;
    hop_check = 1;
    tile_edges = 1;
  endfunction

  // The holds stop with the traffic phase, so the drain sees a free SRAM
  virtual function void tile_edge(int tile);
    if (tile != hotspot_tile) return;
    if (phase == PhaseTraffic && cycle % (HoldCycles + OpenCycles) >= OpenCycles)
      sram_hold[hotspot_tile] = 1;
    else sram_hold.delete(hotspot_tile);
  endfunction

  virtual task check();
    super.check();
    if (hops.turning_fallbacks == 0)
      fail("no adaptive head fell back to escape at a masked turn");
  endtask

endclass
