// 1R1W RAM wrapper: flops up to 4,096 bits, register-file macros above
//
// Reads are synchronous and return the old data on a same-cycle write to
// the same address. Above the threshold we tile the cheapest fakeregfile
// macro in depth and width, chosen by cell area. The flop array and the
// read register hold data only and are not reset.

module lny_ram #(
    parameter  int Depth    = 64,
    parameter  int Width    = 64,
    localparam int AddrBits = (Depth > 1) ? $clog2(Depth) : 1
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                write_enable_i,
    input  logic [AddrBits-1:0] write_address_i,
    input  logic [   Width-1:0] write_data_i,
    input  logic                read_enable_i,
    input  logic [AddrBits-1:0] read_address_i,
    output logic [   Width-1:0] read_data_o
);

  localparam int ThresholdBits = 4096;

  // Macro catalogue
  localparam int Macro64x64 = 0;
  localparam int Macro128x64 = 1;
  localparam int Macro32x46 = 2;

  function automatic int macro_depth(int kind);
    case (kind)
      Macro64x64:  return 64;
      Macro128x64: return 128;
      default:     return 32;
    endcase
  endfunction

  function automatic int macro_width(int kind);
    case (kind)
      Macro64x64:  return 64;
      Macro128x64: return 64;
      default:     return 46;
    endcase
  endfunction

  // Cell area from the Liberty, in units of 0.001 um2
  function automatic longint macro_area(int kind);
    case (kind)
      Macro64x64:  return 229324;
      Macro128x64: return 275188;
      default:     return 82413;
    endcase
  endfunction

  function automatic int ceil_div(int numerator, int denominator);
    return (numerator + denominator - 1) / denominator;
  endfunction

  function automatic longint tiling_area(int kind);
    return longint'(ceil_div(Depth, macro_depth(kind))) *
        longint'(ceil_div(Width, macro_width(kind))) * macro_area(kind);
  endfunction

  function automatic int pick_macro();
    int best;
    best = Macro64x64;
    for (int kind = Macro128x64; kind <= Macro32x46; kind++) begin
      if (tiling_area(kind) < tiling_area(best)) best = kind;
    end
    return best;
  endfunction

  if (Depth * Width <= ThresholdBits) begin : g_flops

    logic [Width-1:0] memory_q[Depth];
    logic [Width-1:0] read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_enable_i) memory_q[write_address_i] <= write_data_i;
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) read_data_q <= memory_q[read_address_i];
    end

    assign read_data_o = read_data_q;

  end else begin : g_macro

    localparam int Kind = pick_macro();
    localparam int TileDepth = macro_depth(Kind);
    localparam int TileWidth = macro_width(Kind);
    localparam int TileAddrBits = $clog2(TileDepth);
    localparam int Rows = ceil_div(Depth, TileDepth);
    localparam int Columns = ceil_div(Width, TileWidth);
    localparam int RowBits = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int WideAddrBits = RowBits + TileAddrBits;
    localparam int PaddedWidth = Columns * TileWidth;

    logic [WideAddrBits-1:0] write_address_wide;
    logic [WideAddrBits-1:0] read_address_wide;
    logic [     RowBits-1:0] write_row;
    logic [     RowBits-1:0] read_row;
    logic [TileAddrBits-1:0] write_tile_address;
    logic [TileAddrBits-1:0] read_tile_address;
    logic [ PaddedWidth-1:0] write_data_padded;
    logic [ PaddedWidth-1:0] row_read_data      [Rows];
    logic [     RowBits-1:0] read_row_q;

    // Address split, widened to whole tiles
    always_comb begin
      write_address_wide = '0;
      read_address_wide = '0;
      write_data_padded = '0;
      write_address_wide[AddrBits-1:0] = write_address_i;
      read_address_wide[AddrBits-1:0] = read_address_i;
      write_data_padded[Width-1:0] = write_data_i;
    end

    assign write_row = write_address_wide[WideAddrBits-1:TileAddrBits];
    assign read_row = read_address_wide[WideAddrBits-1:TileAddrBits];
    assign write_tile_address = write_address_wide[TileAddrBits-1:0];
    assign read_tile_address = read_address_wide[TileAddrBits-1:0];

    // Row of the last read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_row_q <= '0;
      end else if (read_enable_i) begin
        read_row_q <= read_row;
      end
    end

    // Only the row being read is enabled, so the other rows keep their
    // outputs and the mux below holds the data until the next read.
    for (genvar row = 0; row < Rows; row++) begin : g_row
      localparam logic [RowBits-1:0] RowIndex = RowBits'(unsigned'(row));

      logic row_write;
      logic row_read;

      assign row_write = write_enable_i && (write_row == RowIndex);
      assign row_read  = read_enable_i && (read_row == RowIndex);

      for (genvar column = 0; column < Columns; column++) begin : g_column
        logic [TileWidth-1:0] tile_write_data;
        logic [TileWidth-1:0] tile_read_data;

        assign tile_write_data = write_data_padded[column*TileWidth+:TileWidth];
        assign row_read_data[row][column*TileWidth+:TileWidth] = tile_read_data;

        // The macro writes bits whose mask bit is one
        if (Kind == Macro64x64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .rdata_out(tile_read_data),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .raddr_in (read_tile_address),
              .waddr_in (write_tile_address),
              .wdata_in (tile_write_data),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else if (Kind == Macro128x64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .rdata_out(tile_read_data),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .raddr_in (read_tile_address),
              .waddr_in (write_tile_address),
              .wdata_in (tile_write_data),
              .wmask_in ({TileWidth{1'b1}})
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .rdata_out(tile_read_data),
              .wen_in   (row_write),
              .ren_in   (row_read),
              .raddr_in (read_tile_address),
              .waddr_in (write_tile_address),
              .wdata_in (tile_write_data),
              .wmask_in ({TileWidth{1'b1}})
          );
        end
      end
    end

    // Output row mux
    // A single row needs no mux. Above that, the row register only loads
    // rows of addresses below Depth, so the mux index stays inside the
    // rows. Both are asserted at the end of the module.
    if (Rows == 1) begin : g_one_row
      assign read_data_o = row_read_data[0][Width-1:0];
    end else begin : g_row_mux
      assign read_data_o = row_read_data[read_row_q][Width-1:0];
    end

  end

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(write_enable_i && (int'(write_address_i) >= Depth)))
  else $error("lny_ram: write address out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(read_enable_i && (int'(read_address_i) >= Depth)))
  else $error("lny_ram: read address out of range");

  if (Depth * Width > ThresholdBits) begin : g_row_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) int'(g_macro.read_row_q) < g_macro.Rows)
    else $error("lny_ram: read row past the last row");
  end

endmodule
