// Linyi-NoC mesh: ROWS by COLS tiles joined wire for wire

module lny_mesh
  import lny_pkg::*;
#(
    parameter int  ROWS      = 4,
    parameter int  COLS      = 4,
    parameter type axi_req_t = lny_pkg::axi_req_t,
    parameter type axi_rsp_t = lny_pkg::axi_rsp_t,
    parameter type apb_req_t = lny_pkg::apb_req_t,
    parameter type apb_rsp_t = lny_pkg::apb_rsp_t,
    parameter int  TILES     = ROWS * COLS
) (
    input  logic     [TILES-1:0]                               clk_i,
    input  logic     [TILES-1:0]                               rst_ni,
    input  logic     [TILES-1:0][MeshPorts-1:0][PhaseBits-1:0] link_phase_i,
    input  axi_req_t [TILES-1:0]                               core_req_i,
    output axi_rsp_t [TILES-1:0]                               core_rsp_o,
    output axi_req_t [TILES-1:0]                               mem_req_o,
    input  axi_rsp_t [TILES-1:0]                               mem_rsp_i,
    input  apb_req_t [TILES-1:0]                               apb_req_i,
    output apb_rsp_t [TILES-1:0]                               apb_rsp_o,
    input  logic     [ ROWS-1:0]                               tck_i,
    input  logic     [ ROWS-1:0]                               tms_i,
    input  logic     [ ROWS-1:0]                               tdi_i,
    input  logic     [ ROWS-1:0]                               trst_ni,
    output logic     [ ROWS-1:0]                               tdo_o,
    output logic     [TILES-1:0]                               irq_o,
    input  logic     [TILES-1:0]                               sched_tx_valid_i,
    input  sched_tx_t [TILES-1:0]                              sched_tx_i,
    output logic     [TILES-1:0]                               sched_tx_ready_o,
    output logic     [TILES-1:0]                               sched_rx_valid_o,
    output sched_rx_t [TILES-1:0]                              sched_rx_o,
    input  logic     [TILES-1:0]                               sched_rx_ready_i
);

  // Link nets, indexed by the sending tile and its output port
  link_wires_t [TILES-1:0][MeshPorts-1:0] link_wires;
  logic        [TILES-1:0][MeshPorts-1:0] link_clk;
  link_wires_t [TILES-1:0][MeshPorts-1:0] rx_wires;
  logic        [TILES-1:0][MeshPorts-1:0] rx_clk;

  // TAP chain per row, west to east
  logic        [TILES-1:0]                tdo;

  for (genvar row = 0; row < ROWS; row++) begin : g_row
    for (genvar col = 0; col < COLS; col++) begin : g_col
      localparam int Tile = row * COLS + col;

      tile_xy_t tile_xy;
      tile_xy_t mesh_max;
      logic     tdi;

      assign tile_xy.x  = coord_t'(col);
      assign tile_xy.y  = coord_t'(row);
      assign mesh_max.x = coord_t'(COLS - 1);
      assign mesh_max.y = coord_t'(ROWS - 1);

      // Inbound nets from each neighbour's facing port. Edge ports see
      // idle wires and no clock.
      if (row > 0) begin : g_north
        assign rx_wires[Tile][int'(PORT_N)] = link_wires[Tile-COLS][int'(PORT_S)];
        assign rx_clk[Tile][int'(PORT_N)]   = link_clk[Tile-COLS][int'(PORT_S)];
      end else begin : g_north_edge
        assign rx_wires[Tile][int'(PORT_N)] = '0;
        assign rx_clk[Tile][int'(PORT_N)]   = 1'b0;
      end

      if (col < COLS - 1) begin : g_east
        assign rx_wires[Tile][int'(PORT_E)] = link_wires[Tile+1][int'(PORT_W)];
        assign rx_clk[Tile][int'(PORT_E)]   = link_clk[Tile+1][int'(PORT_W)];
      end else begin : g_east_edge
        assign rx_wires[Tile][int'(PORT_E)] = '0;
        assign rx_clk[Tile][int'(PORT_E)]   = 1'b0;
      end

      if (row < ROWS - 1) begin : g_south
        assign rx_wires[Tile][int'(PORT_S)] = link_wires[Tile+COLS][int'(PORT_N)];
        assign rx_clk[Tile][int'(PORT_S)]   = link_clk[Tile+COLS][int'(PORT_N)];
      end else begin : g_south_edge
        assign rx_wires[Tile][int'(PORT_S)] = '0;
        assign rx_clk[Tile][int'(PORT_S)]   = 1'b0;
      end

      if (col > 0) begin : g_west
        assign rx_wires[Tile][int'(PORT_W)] = link_wires[Tile-1][int'(PORT_E)];
        assign rx_clk[Tile][int'(PORT_W)]   = link_clk[Tile-1][int'(PORT_E)];
        assign tdi                    = tdo[Tile-1];
      end else begin : g_west_edge
        assign rx_wires[Tile][int'(PORT_W)] = '0;
        assign rx_clk[Tile][int'(PORT_W)]   = 1'b0;
        assign tdi                    = tdi_i[row];
      end

      lny_router #(
          .axi_req_t(axi_req_t),
          .axi_rsp_t(axi_rsp_t),
          .apb_req_t(apb_req_t),
          .apb_rsp_t(apb_rsp_t)
      ) u_router (
          .clk_i        (clk_i[Tile]),
          .rst_ni       (rst_ni[Tile]),
          .tile_xy_i    (tile_xy),
          .mesh_max_i   (mesh_max),
          .link_tx_o    (link_wires[Tile]),
          .link_tx_clk_o(link_clk[Tile]),
          .link_rx_i    (rx_wires[Tile]),
          .link_rx_clk_i(rx_clk[Tile]),
          .link_phase_i (link_phase_i[Tile]),
          .core_req_i   (core_req_i[Tile]),
          .core_rsp_o   (core_rsp_o[Tile]),
          .mem_req_o    (mem_req_o[Tile]),
          .mem_rsp_i    (mem_rsp_i[Tile]),
          .apb_req_i    (apb_req_i[Tile]),
          .apb_rsp_o    (apb_rsp_o[Tile]),
          .tck_i        (tck_i[row]),
          .tms_i        (tms_i[row]),
          .tdi_i        (tdi),
          .trst_ni      (trst_ni[row]),
          .tdo_o        (tdo[Tile]),
          .irq_o        (irq_o[Tile]),
          .sched_tx_valid_i(sched_tx_valid_i[Tile]),
          .sched_tx_i      (sched_tx_i[Tile]),
          .sched_tx_ready_o(sched_tx_ready_o[Tile]),
          .sched_rx_valid_o(sched_rx_valid_o[Tile]),
          .sched_rx_o      (sched_rx_o[Tile]),
          .sched_rx_ready_i(sched_rx_ready_i[Tile])
      );
    end

    assign tdo_o[row] = tdo[row*COLS+COLS-1];
  end

endmodule
