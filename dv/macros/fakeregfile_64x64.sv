// Simulation model of the fakeregfile_64x64 register-file macro
//
// Written from the Liberty pin list. rdata_out is launched by the rising
// edge of rclk when ren_in is high and holds otherwise. A write on the same
// edge as a read of that word is seen by the next read only. The Liberty
// gives no mask polarity, so we write the bits whose wmask_in bit is one.

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        wclk,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int Words = 64;

  logic [63:0] memory[Words];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory[raddr_in];
  end

  // Pin checks
  assert property (@(posedge wclk) !$isunknown(wen_in))
  else $error("fakeregfile_64x64: wen_in unknown");

  assert property (@(posedge wclk) !(wen_in && $isunknown(waddr_in)))
  else $error("fakeregfile_64x64: waddr_in unknown during a write");

  assert property (@(posedge rclk) !$isunknown(ren_in))
  else $error("fakeregfile_64x64: ren_in unknown");

  assert property (@(posedge rclk) !(ren_in && $isunknown(raddr_in)))
  else $error("fakeregfile_64x64: raddr_in unknown during a read");

endmodule
