// lny_fifo at several depths with random backpressure and resets

module tb_lib_fifo;

  localparam int Depths = 6;
  localparam int CycleLimit = 200000;

  logic clk;
  logic rst_n;
  int   push_percent;
  int   pop_percent;
  int   errors       [Depths];
  int   pops         [Depths];
  int   fulls        [Depths];
  int   seed;
  int   cycles;
  int   run_cycles;
  int   total_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  fifo_checker #(
      .Depth(1)
  ) u_depth1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[0]),
      .pops_o(pops[0]),
      .fulls_o(fulls[0])
  );
  fifo_checker #(
      .Depth(2)
  ) u_depth2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[1]),
      .pops_o(pops[1]),
      .fulls_o(fulls[1])
  );
  fifo_checker #(
      .Depth(3)
  ) u_depth3 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[2]),
      .pops_o(pops[2]),
      .fulls_o(fulls[2])
  );
  fifo_checker #(
      .Depth(4)
  ) u_depth4 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[3]),
      .pops_o(pops[3]),
      .fulls_o(fulls[3])
  );
  fifo_checker #(
      .Depth(7)
  ) u_depth7 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[4]),
      .pops_o(pops[4]),
      .fulls_o(fulls[4])
  );
  fifo_checker #(
      .Depth(16)
  ) u_depth16 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .push_percent_i(push_percent),
      .pop_percent_i(pop_percent),
      .errors_o(errors[5]),
      .pops_o(pops[5]),
      .fulls_o(fulls[5])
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
    push_percent = 50;
    pop_percent = 50;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Phases that fill, drain and balance the FIFOs, with a reset after each
    for (int phase = 0; phase < 8; phase++) begin
      case (phase % 4)
        0: begin
          push_percent = 90;
          pop_percent  = 20;
        end
        1: begin
          push_percent = 20;
          pop_percent  = 90;
        end
        2: begin
          push_percent = 100;
          pop_percent  = 100;
        end
        default: begin
          push_percent = $urandom_range(100);
          pop_percent  = $urandom_range(100);
        end
      endcase
      repeat (run_cycles / 8) @(posedge clk);
      if (phase % 2 == 1) begin
        repeat ($urandom_range(8) + 1) #1;
        rst_n = 1'b0;
        repeat ($urandom_range(2)) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end

    total_errors = 0;
    for (int index = 0; index < Depths; index++) begin
      total_errors += errors[index];
      if (pops[index] < run_cycles / 8 || fulls[index] == 0) begin
        $error("fifo %0d: only %0d pops and %0d full cycles", index, pops[index], fulls[index]);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule
