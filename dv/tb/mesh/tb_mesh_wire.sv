// One direction of a link: flight, dead link, wires held low, stuck wire and bit flips

`timescale 1ps / 1ps

module tb_mesh_wire
  import lny_pkg::*;
  import tb_mesh_pkg::*;
  import tb_mesh_agent_pkg::*;
(
    input  int          tile_i,
    input  int          port_i,
    input  logic        clk_i,
    input  link_wires_t tx_i,
    input  logic        tx_clk_i,
    output link_wires_t rx_o,
    output logic        rx_clk_o
);

  wire_agent   agent;
  int          neighbour;
  bit          dead;
  bit          modified;
  link_wires_t stuck_clear;
  link_wires_t stuck_set;
  link_wires_t flip;
  logic        rx_clk_late;
  link_wires_t rx_late;
  event        clock_arrived;
  event        word_arrived;

  // Clock and data share the flight of the neighbour's inbound port, which
  // may change under drift. Every edge is delayed on its own.
  function automatic int delay();
    return flight[4*neighbour+(port_i^2)] + drift_of(neighbour, port_i ^ 2);
  endfunction

  // Every change of the fault state toggles modified, so that the data line
  // waits on two signals rather than on five wide ones
  function automatic void take_state();
    bit low = agent.dead || low_link.exists(4 * tile_i + port_i);
    if (dead == low && stuck_set == agent.stuck_set && stuck_clear == agent.stuck_clear) return;
    dead = low;
    stuck_set = agent.stuck_set;
    stuck_clear = agent.stuck_clear;
    modified = ~modified;
  endfunction

  initial begin
    rx_o = '0;
    rx_clk_o = 1'b0;
    rx_late = '0;
    rx_clk_late = 1'b0;
    dead = 1'b0;
    stuck_clear = '0;
    stuck_set = '0;
    flip = '0;
  end

  // Every edge and word is delayed on its own, in a forked process that
  // holds the value taken at the change, because an always block waiting
  // out an intra-assignment delay misses the changes meanwhile and reads its
  // right-hand side late. The values land in rx_clk_late or rx_late and reach
  // the outputs through an event: the tile's combinational update runs
  // whenever a process writing one of its inputs has run, and a process
  // resumed after a delay counts as any of them, so the outputs are written
  // by processes that wake on this link's events alone.
  task automatic send_clock(logic level, int flight_ps);
    fork
      begin
        #(flight_ps);
        rx_clk_late = level;
        -> clock_arrived;
      end
    join_none
  endtask

  task automatic send_line(link_wires_t word, int flight_ps);
    fork
      begin
        #(flight_ps);
        rx_late = word;
        -> word_arrived;
      end
    join_none
  endtask

  always @(tx_clk_i) send_clock(tx_clk_i, delay());

  always @(tx_i or modified)
    send_line(dead ? '0 : ((tx_i & ~stuck_clear) | stuck_set) ^ flip, delay());

  always @(clock_arrived) rx_clk_o = rx_clk_late;

  always @(word_arrived) rx_o = rx_late;

  always @(posedge rx_clk_o) if (agent != null) agent.clock_rise($time);

  // Faults, decided at the transmitter's rising edges. Flips and corruption
  // are held across the receiver's sampling edge.
  initial begin
    wait (map_ready);
    agent = new(tile_i, port_i);
    neighbour = agent.neighbour;
    take_state();
    forever begin
      bit window;
      @(posedge clk_i);
      window = agent.at_edge();
      take_state();
      if (!window) continue;
      #(Period / 8);
      flip = agent.flip_mask(tx_i[CtrlWire]);
      if (flip == '0) continue;
      modified = ~modified;
      #(Period / 2);
      flip = '0;
      modified = ~modified;
      agent.flip_done();
    end
  end

  tb_mesh_hop_monitor u_monitor (
      .tile_i (tile_i),
      .port_i (port_i),
      .clk_i  (clk_i),
      .wires_i(tx_i)
  );

  tb_mesh_wire_count u_count (
      .tile_i  (tile_i),
      .port_i  (port_i),
      .clk_i   (clk_i),
      .tx_i    (tx_i),
      .rx_clk_i(rx_clk_o),
      .rx_i    (rx_o)
  );

endmodule

// Independent counts of one link direction for the counters test. Words are
// taken as launched, just after the transmitter's edge and before any flip,
// and as the receiver's crossing samples them, on the falling edge of the
// forwarded clock.
module tb_mesh_wire_count
  import lny_pkg::*;
  import tb_mesh_pkg::*;
(
    input int          tile_i,
    input int          port_i,
    input logic        clk_i,
    input link_wires_t tx_i,
    input logic        rx_clk_i,
    input link_wires_t rx_i
);

  always @(posedge clk_i) begin
    if (wire_tally::on) begin
      #(Period / 16);
      wire_tally::sent_word(tile_i, port_i, tx_i);
    end
  end

  always @(negedge rx_clk_i) if (wire_tally::on) wire_tally::received_word(tile_i, port_i, rx_i);

endmodule
