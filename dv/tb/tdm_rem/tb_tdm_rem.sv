// lny_tdm_rem against the remainder operator over random values and lengths

module tb_tdm_rem;
  import lny_pkg::*;

  localparam int ValueBits = TimeBits;
  localparam int RemBits = SlotBits + 1;
  localparam int Steps = ValueBits;
  localparam int CycleLimit = 2000000;

  logic                 clk;
  logic                 rst_n;
  logic                 start;
  logic [ValueBits-1:0] value;
  logic [  RemBits-1:0] divisor;
  logic                 busy;
  logic                 done;
  logic [  RemBits-1:0] remainder;

  int                   errors;
  int                   checks;
  int                   cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lny_tdm_rem #(
      .ValueBits(ValueBits),
      .RemBits  (RemBits)
  ) u_rem (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .start_i    (start),
      .value_i    (value),
      .divisor_i  (divisor),
      .busy_o     (busy),
      .done_o     (done),
      .remainder_o(remainder)
  );

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > CycleLimit) $fatal(1, "tb_tdm_rem: cycle limit reached");
  end

  // Values near the ends of the range and lengths at both limits are drawn
  // more often than a flat draw would give them.
  function automatic logic [ValueBits-1:0] draw_value();
    logic [ValueBits-1:0] drawn;
    drawn = {$urandom(), $urandom()};
    case ($urandom_range(7))
      0: drawn = ValueBits'($urandom_range(300));
      1: drawn = '1 - ValueBits'($urandom_range(300));
      2: drawn = {1'b1, {(ValueBits - 1) {1'b0}}} + ValueBits'($urandom_range(300));
      default: ;
    endcase
    return drawn;
  endfunction

  function automatic logic [RemBits-1:0] draw_length();
    case ($urandom_range(5))
      0: return RemBits'(1);
      1: return RemBits'(SlotEntries);
      2: return RemBits'(SlotEntries - 1);
      default: return RemBits'($urandom_range(SlotEntries, 1));
    endcase
  endfunction

  task automatic check_one(input logic [ValueBits-1:0] dividend, input logic [RemBits-1:0] length,
                           input bit restart);
    logic [ValueBits-1:0] expected;
    int              waited;

    // A restart runs a few steps on a throw-away value first
    if (restart) begin
      @(negedge clk);
      start   = 1'b1;
      value   = draw_value();
      divisor = draw_length();
      @(negedge clk);
      start = 1'b0;
      repeat ($urandom_range(Steps + 2)) @(negedge clk);
    end

    @(negedge clk);
    start   = 1'b1;
    value   = dividend;
    divisor = length;
    @(negedge clk);
    start   = 1'b0;
    value   = {$urandom(), $urandom()};
    divisor = draw_length();
    waited  = 1;
    while (!done) begin
      if (!busy) begin
        $error("tb_tdm_rem: idle before done, %0d cycles after start", waited);
        errors++;
        return;
      end
      @(negedge clk);
      waited++;
    end

    expected = dividend % ValueBits'(length);
    checks++;
    if (waited != Steps + 1) begin
      $error("tb_tdm_rem: done %0d cycles after start, expected %0d", waited, Steps + 1);
      errors++;
    end
    if (ValueBits'(remainder) != expected) begin
      $error("tb_tdm_rem: %0d mod %0d gave %0d, expected %0d", dividend, length, remainder,
             expected);
      errors++;
    end

    // The result holds until the next start
    repeat ($urandom_range(3)) begin
      @(negedge clk);
      if (ValueBits'(remainder) != expected || busy) begin
        $error("tb_tdm_rem: result did not hold");
        errors++;
      end
    end
  endtask

  initial begin
    int count;
    bit restart;

    errors  = 0;
    checks  = 0;
    cycles  = 0;
    start   = 1'b0;
    value   = '0;
    divisor = RemBits'(1);
    if (!$value$plusargs("count=%d", count)) count = 1000;
    restart = $test$plusargs("restart");

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Fixed corners first: both lengths at the limits, values at both ends
    check_one('0, RemBits'(1), 1'b0);
    check_one('1, RemBits'(1), 1'b0);
    check_one('1, RemBits'(SlotEntries), 1'b0);
    check_one('1, RemBits'(100 % SlotEntries + 1), 1'b0);
    check_one('1 - ValueBits'(5), RemBits'(SlotEntries - 1), 1'b0);

    for (int index = 0; index < count; index++) begin
      check_one(draw_value(), draw_length(), restart && ($urandom_range(1) == 0));
    end

    $display("tb_tdm_rem: %0d remainders, %0d errors", checks, errors);
    if (errors == 0 && checks == count + 5) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
