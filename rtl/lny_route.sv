// Lookahead routing tables and lookups
//
// We keep ten rectangle tables in flops: per bank, the exception tables of
// the four neighbours and our own table. The input stage registers each
// processed head's destination and epoch here. In the allocate stage, once
// the output is known, we compare that destination with the chosen output's
// table and take the first match as the next router's route, or XY for the
// neighbour on a miss. Injected heads get a full lookup of the own table in
// the injection cycle.

module lny_route
  import lny_pkg::*;
#(
    localparam int TableBits = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input tile_xy_t tile_xy_i,

    // Register read
    input  logic                      table_bank_i,
    input  logic      [TableBits-1:0] table_select_i,
    input  logic      [ RectBits-1:0] table_entry_i,
    input  logic                      table_word_i,
    output reg_data_t                 table_rdata_o,

    // Register write
    input logic                      table_write_i,
    input logic                      write_bank_i,
    input logic      [TableBits-1:0] write_select_i,
    input logic      [ RectBits-1:0] write_entry_i,
    input logic                      write_word_i,
    // The upper bit of each coordinate byte and the unused bits of word 1
    // are not stored.
    /* verilator lint_off UNUSEDSIGNAL */
    input reg_data_t                 table_wdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Input stage
    input tile_xy_t [PortCount-1:0] lookup_dst_i,
    input logic     [PortCount-1:0] lookup_epoch_i,

    // Allocate stage resolve
    input  port_e  [PortCount-1:0] resolve_port_i,
    output route_t [PortCount-1:0] route_o,

    // Injection
    input  tile_xy_t inject_dst_i,
    input  logic     inject_epoch_i,
    output route_t   inject_route_o,

    // Scheduled bypass, one lookup per mesh output in that output's table
    input  tile_xy_t [MeshPorts-1:0] bypass_dst_i,
    input  logic     [MeshPorts-1:0] bypass_epoch_i,
    output route_t   [MeshPorts-1:0] bypass_route_o
);

  localparam int Tables = PortCount;
  localparam int Banks = 2;
  localparam int FieldBits = 8;
  localparam logic [TableBits-1:0] TableLimit = TableBits'(Tables);

  typedef struct packed {
    logic   valid;
    coord_t x_lo;
    coord_t x_hi;
    coord_t y_lo;
    coord_t y_hi;
  } rect_t;

  typedef struct packed {
    rect_t  rect;
    route_t route;
  } entry_t;

  typedef logic [RectCount-1:0] match_t;

  entry_t                   tables_q   [Banks][Tables][RectCount];

  tile_xy_t [PortCount-1:0] dst_q;
  logic     [PortCount-1:0] epoch_q;
  entry_t                   read_entry;

  function automatic logic in_rect(rect_t rect, tile_xy_t dst);
    return rect.valid && (dst.x >= rect.x_lo) && (dst.x <= rect.x_hi) && (dst.y >= rect.y_lo) &&
        (dst.y <= rect.y_hi);
  endfunction

  function automatic match_t first_set(match_t bits);
    return bits & (~bits + match_t'(1));
  endfunction

  function automatic route_t xy_route(tile_xy_t here, tile_xy_t dst);
    route_t route;
    route.primary  = xy_port(here, dst);
    route.port_set = port_set_t'(1) << route.primary;
    return route;
  endfunction

  // Table writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < Banks; bank++) begin
        for (int table_index = 0; table_index < Tables; table_index++) begin
          for (int entry = 0; entry < RectCount; entry++) begin
            tables_q[bank][table_index][entry] <= '0;
          end
        end
      end
    end else if (table_write_i) begin
      if (write_word_i == 1'b0) begin
        tables_q[write_bank_i][write_select_i][write_entry_i].rect.x_lo <=
            table_wdata_i[0*FieldBits+:CoordBits];
        tables_q[write_bank_i][write_select_i][write_entry_i].rect.x_hi <=
            table_wdata_i[1*FieldBits+:CoordBits];
        tables_q[write_bank_i][write_select_i][write_entry_i].rect.y_lo <=
            table_wdata_i[2*FieldBits+:CoordBits];
        tables_q[write_bank_i][write_select_i][write_entry_i].rect.y_hi <=
            table_wdata_i[3*FieldBits+:CoordBits];
      end else begin
        tables_q[write_bank_i][write_select_i][write_entry_i].route.port_set <=
            table_wdata_i[PortCount-1:0];
        tables_q[write_bank_i][write_select_i][write_entry_i].route.primary <= port_e'(table_wdata_i[10:8]);
        tables_q[write_bank_i][write_select_i][write_entry_i].rect.valid <= table_wdata_i[31];
      end
    end
  end

  // Register read
  assign read_entry = (table_select_i < TableLimit) ?
      tables_q[table_bank_i][table_select_i][table_entry_i] : '0;

  always_comb begin
    table_rdata_o = '0;
    if (table_word_i == 1'b0) begin
      table_rdata_o[0*FieldBits+:CoordBits] = read_entry.rect.x_lo;
      table_rdata_o[1*FieldBits+:CoordBits] = read_entry.rect.x_hi;
      table_rdata_o[2*FieldBits+:CoordBits] = read_entry.rect.y_lo;
      table_rdata_o[3*FieldBits+:CoordBits] = read_entry.rect.y_hi;
    end else begin
      table_rdata_o[PortCount-1:0] = read_entry.route.port_set;
      table_rdata_o[10:8] = read_entry.route.primary;
      table_rdata_o[31] = read_entry.rect.valid;
    end
  end

  // Destination and epoch of each input's processed head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dst_q   <= '0;
      epoch_q <= '0;
    end else begin
      dst_q   <= lookup_dst_i;
      epoch_q <= lookup_epoch_i;
    end
  end

  // Allocate stage lookup in the chosen output's table. L keeps the incoming
  // route, so its result is never used. It sees an empty table and gets the
  // XY route.
  for (genvar port = 0; port < PortCount; port++) begin : g_resolve
    entry_t   [RectCount-1:0] chosen;
    match_t                   hit;
    match_t                   first;
    tile_xy_t                 neighbour;
    route_t                   table_route;

    always_comb begin
      chosen = '0;
      for (int side = 0; side < MeshPorts; side++) begin
        if (resolve_port_i[port] == port_e'(side)) begin
          for (int entry = 0; entry < RectCount; entry++) begin
            chosen[entry] = tables_q[epoch_q[port]][side][entry];
          end
        end
      end
    end

    for (genvar entry = 0; entry < RectCount; entry++) begin : g_entry
      assign hit[entry] = in_rect(chosen[entry].rect, dst_q[port]);
    end

    assign first = first_set(hit);
    assign neighbour = neighbour_xy(tile_xy_i, resolve_port_i[port]);

    always_comb begin
      table_route = '0;
      for (int entry = 0; entry < RectCount; entry++) begin
        if (first[entry]) begin
          table_route |= chosen[entry].route;
        end
      end
    end

    assign route_o[port] = (|hit) ? table_route : xy_route(neighbour, dst_q[port]);
  end

  // Injection lookup in the own table. Both banks are searched and the
  // epoch picks a result at the end, because the epoch bit arrives with the
  // flit and would otherwise fan out to every entry ahead of the compares.
  // The first match is found by a tree rather than a carry chain.
  route_t [Banks-1:0] inject_bank_route;
  logic   [Banks-1:0] inject_bank_hit;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_inject
    match_t                 hit;
    route_t [RectCount-1:0] routes;

    for (genvar entry = 0; entry < RectCount; entry++) begin : g_entry
      assign hit[entry] = in_rect(tables_q[bank][PORT_L][entry].rect, inject_dst_i);
      assign routes[entry] = tables_q[bank][PORT_L][entry].route;
    end

    always_comb begin
      match_t                 found;
      route_t [RectCount-1:0] chosen;
      found  = hit;
      chosen = routes;
      for (int level = RectBits - 1; level >= 0; level--) begin
        for (int pair = 0; pair < (1 << level); pair++) begin
          chosen[pair] = found[2*pair] ? chosen[2*pair] : chosen[2*pair+1];
          found[pair]  = found[2*pair] || found[2*pair+1];
        end
      end
      inject_bank_hit[bank]   = found[0];
      inject_bank_route[bank] = chosen[0];
    end
  end

  assign inject_route_o = inject_bank_hit[inject_epoch_i] ? inject_bank_route[inject_epoch_i] :
      xy_route(tile_xy_i, inject_dst_i);

  // Scheduled bypass lookups
  for (genvar port = 0; port < MeshPorts; port++) begin : g_bypass
    match_t   hit;
    match_t   first;
    route_t   table_route;
    tile_xy_t neighbour;

    for (genvar entry = 0; entry < RectCount; entry++) begin : g_entry
      assign hit[entry] = in_rect(tables_q[bypass_epoch_i[port]][port][entry].rect,
                                  bypass_dst_i[port]);
    end

    assign first = first_set(hit);
    assign neighbour = neighbour_xy(tile_xy_i, port_e'(port));

    always_comb begin
      table_route = '0;
      for (int entry = 0; entry < RectCount; entry++) begin
        if (first[entry]) begin
          table_route |= tables_q[bypass_epoch_i[port]][port][entry].route;
        end
      end
    end

    assign bypass_route_o[port] = (|hit) ? table_route : xy_route(neighbour, bypass_dst_i[port]);
  end

  // Assertions
  if (RectCount != (1 << RectBits)) begin : g_rect_count_check
    $error("lny_route: the injection lookup's tree needs a power-of-two table");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(table_write_i && (int'(write_select_i) >= Tables)))
  else $error("lny_route: write to table %0d", write_select_i);

  for (genvar port = 0; port < PortCount; port++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(g_resolve[port].first))
    else $error("lny_route: first match not one-hot");
  end

endmodule
