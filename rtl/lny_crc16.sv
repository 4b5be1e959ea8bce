// CRC-16/CCITT-FALSE over a whole word, MSB first

module lny_crc16 #(
    parameter int Width = 8
) (
    input  logic [Width-1:0] data_i,
    output logic [     15:0] crc_o
);

  import lny_pkg::CrcPoly;
  import lny_pkg::CrcInit;

  // The loop unrolls into one XOR per term, which synthesis flattens into
  // a balanced tree.
  function automatic logic [15:0] crc_word(logic [Width-1:0] data);
    logic [15:0] crc;
    logic        feedback;
    crc = CrcInit;
    for (int index = Width - 1; index >= 0; index--) begin
      feedback = crc[15] ^ data[index];
      crc = {crc[14:0], 1'b0} ^ ({16{feedback}} & CrcPoly);
    end
    return crc;
  endfunction

  assign crc_o = crc_word(data_i);

endmodule
