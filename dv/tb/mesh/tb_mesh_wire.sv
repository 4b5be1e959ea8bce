// One direction of a link: flight, dead link, stuck wire and bit flips

`timescale 1ps / 1ps

module tb_mesh_wire
  import lny_pkg::*;
  import lny_ref_pkg::*;
  import tb_mesh_pkg::*;
(
    input  int          tile_i,
    input  int          port_i,
    input  logic        clk_i,
    input  link_wires_t tx_i,
    input  logic        tx_clk_i,
    output link_wires_t rx_o,
    output logic        rx_clk_o
);

  int          neighbour;
  bit          dead;
  link_wires_t stuck_clear;
  link_wires_t stuck_set;
  link_wires_t flip;
  link_wires_t line;

  localparam int PeriodSlack = 16;

  // Clock and data share the flight of the neighbour's inbound port, which
  // may change under drift. Every edge is delayed on its own.
  function automatic int delay();
    return flight[4*neighbour+(port_i^2)] + drift_of(neighbour, port_i ^ 2);
  endfunction

  initial begin
    rx_o = '0;
    rx_clk_o = 1'b0;
    dead = 1'b0;
    stuck_clear = '0;
    stuck_set = '0;
    flip = '0;
  end

  // In Verilator an always block waits out an intra-assignment delay and
  // misses the changes that come meanwhile, which drops clock edges once
  // flight and drift pass half a period. Every change forks its own delayed
  // assignment instead.
  task automatic send_clock(logic level, int flight_ps);
    fork
      #(flight_ps) rx_clk_o <= level;
    join_none
  endtask

  task automatic send_line(link_wires_t value, int flight_ps);
    fork
      #(flight_ps) rx_o <= value;
    join_none
  endtask

  always @(tx_clk_i) send_clock(tx_clk_i, delay());

  always @(tx_i or dead or stuck_clear or stuck_set or flip) begin
    line = dead ? '0 : ((tx_i & ~stuck_clear) | stuck_set) ^ flip;
    send_line(line, delay());
  end

  // Forwarded clock period, which only drift may stretch or shrink
  longint last_rise = -1;
  longint period_ps;

  always @(posedge rx_clk_o) begin
    period_ps = $time - last_rise;
    if (last_rise >= 0 && (period_ps > Period + PeriodSlack || period_ps < Period - PeriodSlack))
      fail($sformatf("tile %0d port %s: forwarded clock period %0d ps", tile_i, port_name(port_i),
                     period_ps));
    last_rise = $time;
  end

  // Dead links and stuck wires from the start
  initial begin
    wait (map_ready);
    neighbour = map.neighbour(tile_i, port_i);
    if (map.tile_alive(tile_i) && map.tile_alive(neighbour) && !map.link_alive(tile_i, port_i)) begin
      dead = 1'b1;
    end else if (map.link_alive(tile_i, port_i) && ($urandom % 1000) < stuck_permille) begin
      int position;
      position = StuckPosition[$urandom%StuckWires];
      if ($urandom % 2) stuck_set[position] = 1'b1;
      else stuck_clear[position] = 1'b1;
      stuck_wires++;
      scoreboard.event_points.sample(1);
    end
  end

  // Single-word bit flips, held across the receiver's sampling edge
  initial begin
    wait (phase == PhaseTraffic);
    if (flip_interval > 0 && map.link_alive(tile_i, port_i)) begin
      while (phase == PhaseTraffic) begin
        #(Period * (1 + $urandom % (2 * flip_interval)));
        if (phase != PhaseTraffic) break;
        if (tile_in_reset.exists(tile_i) || tile_in_reset.exists(neighbour)) continue;
        @(posedge clk_i);
        #(Period / 8);
        flip[$urandom%WireCount] = 1'b1;
        #(Period / 2);
        flip = '0;
        flips++;
        scoreboard.event_points.sample(0);
      end
    end
  end

  // Every flit or credit word corrupted while a test asks for it. Idle
  // words pass, so the link sees no long run of CRC errors and stays up,
  // replaying.
  initial begin
    wait (map_ready);
    forever begin
      @(posedge clk_i);
      if (!corrupt_link.exists(4 * tile_i + port_i)) continue;
      #(Period / 8);
      if (!tx_i[CtrlWire]) begin
        flip[0] = 1'b1;
        #(Period / 2);
        flip = '0;
      end
    end
  end

  // One wire stuck from the middle of a run
  initial begin
    wait (map_ready);
    while (!stuck_link.exists(4 * tile_i + port_i)) @(posedge clk_i);
    stuck_set[StuckPosition[0]] = 1'b1;
  end

  // A link killed under traffic, both directions
  initial begin
    wait (kill_now);
    if ((kill_tile == tile_i && kill_port == port_i) ||
        (kill_neighbour == tile_i && kill_port == (port_i ^ 2)))
      dead = 1'b1;
  end

  tb_mesh_hop_monitor u_monitor (
      .tile_i (tile_i),
      .port_i (port_i),
      .clk_i  (clk_i),
      .wires_i(tx_i)
  );

endmodule
