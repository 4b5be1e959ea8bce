// lny_crc16 against the CRC-16/CCITT-FALSE check value and a long-division model

module tb_lib_crc;

  localparam int Widths = 6;
  localparam int CycleLimit = 100000;
  localparam int LinkWidth = lny_pkg::WordBits - 16;
  localparam logic [71:0] CheckString = "123456789";
  localparam logic [15:0] CheckValue = 16'h29B1;

  logic        clk;
  logic [15:0] check_crc;
  int          errors       [Widths];
  int          words        [Widths];
  int          seed;
  int          cycles;
  int          run_cycles;
  int          total_errors;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The string is nine bytes, first character in the top byte
  lny_crc16 #(
      .Width(72)
  ) u_check (
      .data_i(CheckString),
      .crc_o (check_crc)
  );

  crc_checker #(
      .Width(1)
  ) u_width1 (
      .clk_i(clk),
      .errors_o(errors[0]),
      .words_o(words[0])
  );
  crc_checker #(
      .Width(8)
  ) u_width8 (
      .clk_i(clk),
      .errors_o(errors[1]),
      .words_o(words[1])
  );
  crc_checker #(
      .Width(16)
  ) u_width16 (
      .clk_i(clk),
      .errors_o(errors[2]),
      .words_o(words[2])
  );
  crc_checker #(
      .Width(33)
  ) u_width33 (
      .clk_i(clk),
      .errors_o(errors[3]),
      .words_o(words[3])
  );
  crc_checker #(
      .Width(72)
  ) u_width72 (
      .clk_i(clk),
      .errors_o(errors[4]),
      .words_o(words[4])
  );
  crc_checker #(
      .Width(LinkWidth)
  ) u_width_link (
      .clk_i(clk),
      .errors_o(errors[5]),
      .words_o(words[5])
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
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 10000;
    void'($urandom(seed));
    cycles = 0;
    total_errors = 0;

    #1;
    if (check_crc !== CheckValue) begin
      $error("check value %h, expected %h", check_crc, CheckValue);
      total_errors++;
    end

    repeat (run_cycles) @(posedge clk);
    for (int index = 0; index < Widths; index++) begin
      total_errors += errors[index];
      if (words[index] < run_cycles - 1) begin
        $error("width index %0d: only %0d words", index, words[index]);
        total_errors++;
      end
    end
    if (total_errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total_errors);
    $finish;
  end

endmodule
