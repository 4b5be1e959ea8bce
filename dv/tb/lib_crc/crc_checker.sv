// Random words through one lny_crc16 width, checked by long division

module crc_checker #(
    parameter int Width = 8
) (
    input  logic clk_i,
    output int   errors_o,
    output int   words_o
);

  localparam logic [16:0] Divisor = {1'b1, lny_pkg::CrcPoly};

  logic [Width-1:0] data;
  logic [     15:0] crc;

  lny_crc16 #(
      .Width(Width)
  ) u_crc (
      .data_i(data),
      .crc_o (crc)
  );

  // Remainder of (init * x^Width + data * x^16) over the polynomial
  function automatic logic [15:0] reference_crc(logic [Width-1:0] word);
    logic [Width+15:0] dividend;
    dividend = {word, 16'h0000};
    dividend[Width+:16] ^= lny_pkg::CrcInit;
    for (int index = Width + 15; index >= 16; index--) begin
      if (dividend[index]) dividend[index-16+:17] ^= Divisor;
    end
    return dividend[15:0];
  endfunction

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < Width; chunk += 32) begin
      word = (word << 32) ^ Width'($urandom());
    end
    // Sparse and dense words now and then
    case ($urandom_range(
        7
    ))
      0: word = '0;
      1: word = '1;
      2: word = Width'(1) << $urandom_range(Width - 1);
      default: ;
    endcase
    return word;
  endfunction

  initial begin
    errors_o = 0;
    words_o  = 0;
    data     = '0;
  end

  always @(posedge clk_i) begin
    logic [15:0] expected;
    expected = reference_crc(data);
    if (crc !== expected) begin
      errors_o++;
      $error("crc width %0d: data %h gives %h, expected %h", Width, data, crc, expected);
    end
    words_o++;
    data <= random_word();
  end

endmodule
