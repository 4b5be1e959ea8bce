// CRC-16/CCITT-FALSE over a whole word, MSB first
//
// The CRC is linear in the data, so every check bit is the XOR of a fixed
// set of data bits, inverted where the initial value leaves a one. We work
// the sets out at elaboration by running the shift register on bit masks,
// and each check bit becomes one balanced XOR tree over its set instead of a
// chain through all the data bits.

module lny_crc16 #(
    parameter int Width = 8
) (
    input  logic [Width-1:0] data_i,
    output logic [     15:0] crc_o
);

  import lny_pkg::CrcPoly;
  import lny_pkg::CrcInit;

  localparam int CrcBits = 16;

  typedef logic [Width-1:0] mask_t;
  typedef mask_t [CrcBits-1:0] mask_set_t;

  // Data bits feeding each check bit
  function automatic mask_set_t crc_masks();
    mask_set_t masks;
    mask_t     feedback;
    masks = '0;
    for (int index = Width - 1; index >= 0; index--) begin
      feedback        = masks[CrcBits-1];
      feedback[index] = !feedback[index];
      for (int position = CrcBits - 1; position > 0; position--) begin
        masks[position] = masks[position-1] ^ (CrcPoly[position] ? feedback : '0);
      end
      masks[0] = CrcPoly[0] ? feedback : '0;
    end
    return masks;
  endfunction

  // The check of an all-zero word, which is the part the initial value adds
  function automatic logic [CrcBits-1:0] crc_constant();
    logic [CrcBits-1:0] crc;
    crc = CrcInit;
    for (int index = 0; index < Width; index++) begin
      crc = {crc[CrcBits-2:0], 1'b0} ^ (crc[CrcBits-1] ? CrcPoly : '0);
    end
    return crc;
  endfunction

  localparam mask_set_t Masks = crc_masks();
  localparam logic [CrcBits-1:0] Constant = crc_constant();

  for (genvar position = 0; position < CrcBits; position++) begin : g_check
    assign crc_o[position] = Constant[position] ^ (^(data_i & Masks[position]));
  end

endmodule
