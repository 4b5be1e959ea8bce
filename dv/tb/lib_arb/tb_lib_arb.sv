// lny_rr_arb at several widths with random requests, priority and advance

module tb_lib_arb;

  localparam int Widths = 5;
  localparam int CycleLimit = 200000;

  logic clk;
  logic rst_n;
  int   errors       [Widths];
  int   grants       [Widths];
  int   seed;
  int   cycles;
  int   run_cycles;
  int   total_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  arb_checker #(
      .Count(1)
  ) u_count1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[0]),
      .grants_o(grants[0])
  );
  arb_checker #(
      .Count(2)
  ) u_count2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[1]),
      .grants_o(grants[1])
  );
  arb_checker #(
      .Count(3)
  ) u_count3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[2]),
      .grants_o(grants[2])
  );
  arb_checker #(
      .Count(5)
  ) u_count5 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[3]),
      .grants_o(grants[3])
  );
  arb_checker #(
      .Count(8)
  ) u_count8 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .errors_o(errors[4]),
      .grants_o(grants[4])
  );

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

    for (int burst = 0; burst < 4; burst++) begin
      repeat (run_cycles / 4) @(posedge clk);
      repeat ($urandom_range(8) + 1) #1;
      rst_n = 1'b0;
      repeat ($urandom_range(2)) @(posedge clk);
      #3 rst_n = 1'b1;
    end
    repeat (100) @(posedge clk);

    total_errors = 0;
    for (int index = 0; index < Widths; index++) begin
      total_errors += errors[index];
      if (grants[index] < run_cycles / 4) begin
        $error("arbiter %0d: only %0d grants", index, grants[index]);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule
