// Head flits on one outbound link, decoded from the wires

module tb_mesh_hop_monitor
  import lny_pkg::*;
  import tb_mesh_pkg::*;
(
    input int          tile_i,
    input int          port_i,
    input logic        clk_i,
    input link_wires_t wires_i
);

  localparam int Groups = DataBits / 64;
  localparam int SidebandBase = 66 * Groups;

  data_t       data;
  logic [31:0] sideband;

  // CRC-16/CCITT over sideband bits 15:0 and the data, MSB first
  function automatic logic [15:0] word_crc(logic [15:0] fields, data_t payload);
    logic [15:0] crc = 16'hFFFF;
    logic [DataBits+15:0] vector = {fields, payload};
    for (int i = DataBits + 15; i >= 0; i--) begin
      logic feedback = crc[15] ^ vector[i];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc ^= 16'h1021;
    end
    return crc;
  endfunction

  // Words launched on the rising edge are stable at the falling edge. The
  // wires are read without un-remapping, so runs with stuck wires switch
  // the monitor off.
  always @(negedge clk_i) begin
    if (hop_check && phase >= PhaseTraffic) begin
      sideband = wires_i[SidebandBase+:32];
      if (!sideband[0] && sideband[6] && sideband[9:7] < 3'(VcCount)) begin
        for (int g = 0; g < Groups; g++) data[64*g+:64] = wires_i[66*g+:64];
        // A poisoned tail carries head and tail with an all-zero header and
        // keeps its route, so it is no hop of a new packet
        if (word_crc(sideband[15:0], data) == sideband[31:16] &&
            !(sideband[5] && unpack_head(data) == '0))
          hops.head_out(tile_i, port_i, int'(sideband[9:7]), unpack_head(data));
      end
    end
  end

endmodule
