// lny_ram at sizes below and above the macro threshold

module tb_lib_ram;

  localparam int Sizes = 7;
  localparam int CycleLimit = 200000;

  logic clk;
  logic rst_n;
  int   errors       [Sizes];
  int   reads        [Sizes];
  int   seed;
  int   cycles;
  int   total_errors;
  int   run_cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // 16x32 and 64x64 stay in flops, the rest use each macro kind
  ram_checker #(
      .Depth(16),
      .Width(32)
  ) u_16x32 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[0]),
      .reads_o(reads[0])
  );
  ram_checker #(
      .Depth(64),
      .Width(64)
  ) u_64x64 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[1]),
      .reads_o(reads[1])
  );
  ram_checker #(
      .Depth(64),
      .Width(256)
  ) u_64x256 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[2]),
      .reads_o(reads[2])
  );
  ram_checker #(
      .Depth(32),
      .Width(288)
  ) u_32x288 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[3]),
      .reads_o(reads[3])
  );
  ram_checker #(
      .Depth(1024),
      .Width(256)
  ) u_1024x256 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[4]),
      .reads_o(reads[4])
  );
  ram_checker #(
      .Depth(100),
      .Width(70)
  ) u_100x70 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[5]),
      .reads_o(reads[5])
  );
  ram_checker #(
      .Depth(200),
      .Width(30)
  ) u_200x30 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[6]),
      .reads_o(reads[6])
  );

  // Macro kinds picked for the sizes above
  initial begin
    #1;
    if (u_64x256.u_ram.g_macro.Kind != 0) $error("64x256 did not map to 64x64 tiles");
    if (u_32x288.u_ram.g_macro.Kind != 2) $error("32x288 did not map to 32x46 tiles");
    if (u_1024x256.u_ram.g_macro.Kind != 1) $error("1024x256 did not map to 128x64 tiles");
  end

  // Watchdog
  always @(posedge clk) begin
    cycles++;
    if (cycles > CycleLimit) begin
      $error("watchdog: %0d cycles", cycles);
      $finish;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 20000;
    void'($urandom(seed));
    cycles = 0;
    rst_n  = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Traffic with resets at random points, some between clock edges
    for (int burst = 0; burst < 4; burst++) begin
      repeat (run_cycles / 4) @(posedge clk);
      repeat ($urandom_range(8) + 1) #1;
      rst_n = 1'b0;
      repeat ($urandom_range(3)) @(posedge clk);
      #3 rst_n = 1'b1;
    end
    repeat (run_cycles / 8) @(posedge clk);

    total_errors = 0;
    for (int size = 0; size < Sizes; size++) begin
      total_errors += errors[size];
      if (reads[size] < run_cycles / 4) begin
        $error("size %0d checked only %0d reads", size, reads[size]);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule
