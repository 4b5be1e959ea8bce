// Clock, reset and PHY phase codes of one tile

`timescale 1ps / 1ps

module tb_mesh_clock
  import lny_pkg::*;
  import tb_mesh_pkg::*;
(
    input  int                                  tile_i,
    output logic                                clk_o,
    output logic                                rst_no,
    output logic [MeshPorts-1:0][PhaseBits-1:0] phase_o
);

  // A move that a test asks for stretches or shrinks the low half
  initial begin
    int low_ps;
    clk_o = 1'b0;
    phase_o = '0;
    wait (clocks_ready);
    for (int p = 0; p < MeshPorts; p++) phase_o[p] = phase_code(tile_i, p);
    #(clock_phase[tile_i] + 1);
    forever begin
      low_ps = HalfPeriod + clock_step(tile_i);
      #(low_ps) clk_o = 1'b1;
      #(HalfPeriod) clk_o = 1'b0;
    end
  end

  // Dead tiles stay in reset. A live tile may be reset once under traffic.
  // The reset starts with a falling edge before the first clock edge,
  // because a reset that is low from time zero never triggers the
  // asynchronous reset of a flop that starts at a random value.
  initial begin
    rst_no = 1'b1;
    #1 rst_no = 1'b0;
    wait (clocks_ready);
    if (map.tile_alive(tile_i)) begin
      repeat (8) @(posedge clk_o);
      #1 rst_no = 1'b1;
      if (reset_tile == tile_i) begin
        wait (phase == PhaseTraffic);
        if (reset_by_test) wait (reset_now);
        else while (scoreboard.issued[tile_i] < txns_per_tile / 2) @(posedge clk_o);
        $display("cycle %0d: tile %0d reset under traffic", cycle, tile_i);
        scoreboard.disturb(tile_i);
        tile_in_reset[tile_i] = 1;
        scoreboard.event_points.sample(3);
        @(posedge clk_o);
        #1 rst_no = 1'b0;
        repeat (reset_cycles) @(posedge clk_o);
        @(negedge clk_o);
        probe_tile = tile_i;
        probe_armed = 1;
        @(posedge clk_o);
        #1 rst_no = 1'b1;
        @(negedge clk_o);
        probe_armed = 0;
        $display("cycle %0d: tile %0d out of reset", cycle, tile_i);
      end
    end
  end

  // A tile that a later map declares dead is held in reset from then on
  initial begin
    wait (clocks_ready);
    forever begin
      @(map_generation);
      if (!map.tile_alive(tile_i)) begin
        @(posedge clk_o);
        #1 rst_no = 1'b0;
        $display("cycle %0d: tile %0d held in reset by the new map", cycle, tile_i);
      end
    end
  end

  // PHY codes that follow a drifting flight or a moved clock, and the
  // test's per-edge hook, a little after the clock edge
  always @(posedge clk_o) begin
    bit drifting;
    bit hook;
    drifting = drift_ps.num() > 0 || clock_moved;
    hook = test != null && test.tile_edges && rst_no;
    if (drifting || hook) begin
      #1;
      if (drifting) for (int p = 0; p < MeshPorts; p++) phase_o[p] = phase_code(tile_i, p);
      if (hook) test.tile_edge(tile_i);
    end
  end

endmodule
