// lny_sync and lny_rst_sync against shift-register models

module tb_lib_sync;

  localparam int CycleLimit = 100000;
  localparam int WideBits = 8;
  localparam logic [WideBits-1:0] WideReset = 8'hA5;

  logic                              clk;
  logic                              rst_n;
  logic                              narrow_in;
  logic                              narrow_first;
  logic                              narrow_out;
  logic [WideBits-1:0]               wide_in;
  logic [WideBits-1:0]               wide_first;
  logic [WideBits-1:0]               wide_out;
  logic                              rst_sync_out;

  logic [         1:0]               narrow_model;
  logic [         1:0][WideBits-1:0] wide_model;
  logic [         1:0]               release_model;
  int                                errors;
  int                                releases;
  int                                seed;
  int                                cycles;
  int                                run_cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lny_sync u_narrow (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .data_i       (narrow_in),
      .first_stage_o(narrow_first),
      .data_o       (narrow_out)
  );

  lny_sync #(
      .Width     (WideBits),
      .ResetValue(WideReset)
  ) u_wide (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .data_i       (wide_in),
      .first_stage_o(wide_first),
      .data_o       (wide_out)
  );

  lny_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .rst_no(rst_sync_out)
  );

  task automatic check(string what, logic [WideBits-1:0] actual, logic [WideBits-1:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: %h, expected %h", what, actual, expected);
    end
  endtask

  // Models, sampled before the edge updates them
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      narrow_model  <= '0;
      wide_model    <= {WideReset, WideReset};
      release_model <= '0;
    end else begin
      check("narrow first stage", WideBits'(narrow_first), WideBits'(narrow_model[0]));
      check("narrow", WideBits'(narrow_out), WideBits'(narrow_model[1]));
      check("wide first stage", wide_first, wide_model[0]);
      check("wide", wide_out, wide_model[1]);
      check("reset release", WideBits'(rst_sync_out), WideBits'(release_model[1]));
      if (release_model == 2'b01) releases++;
      narrow_model  <= {narrow_model[0], narrow_in};
      wide_model    <= {wide_model[0], wide_in};
      release_model <= {release_model[0], 1'b1};
    end
  end

  always @(negedge clk) begin
    narrow_in <= 1'($urandom());
    wide_in   <= WideBits'($urandom());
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
    if (!$value$plusargs("cycles=%d", run_cycles)) run_cycles = 5000;
    void'($urandom(seed));
    cycles = 0;
    errors = 0;
    releases = 0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    // Resets of random length at random points, checked at once
    for (int burst = 0; burst < 20; burst++) begin
      repeat ($urandom_range(run_cycles / 10)) @(posedge clk);
      repeat ($urandom_range(8) + 1) #1;
      rst_n = 1'b0;
      #1;
      check("narrow first stage in reset", WideBits'(narrow_first), '0);
      check("narrow in reset", WideBits'(narrow_out), '0);
      check("wide first stage in reset", wide_first, WideReset);
      check("wide in reset", wide_out, WideReset);
      check("reset output in reset", WideBits'(rst_sync_out), '0);
      repeat ($urandom_range(3)) @(posedge clk);
      repeat ($urandom_range(8) + 1) #1;
      rst_n = 1'b1;
    end
    repeat (10) @(posedge clk);

    if (releases < 10) begin
      $error("only %0d reset releases seen", releases);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
