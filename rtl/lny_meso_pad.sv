// Latency pad: the checked word is captured at the crossing read edge and
// leaves after a programmed number of cycles
//
// Stage 0 is the read register. Taps 1 to 13 form a delay line, and the
// output register takes tap P - 1, so the word is presented P cycles after
// the read edge. P = 0 bypasses the output register. A length change skips
// or repeats one word, and we only make it while that word is idle.
// The read edge captures valid and sync before the CRC verdict, which
// arrives as keep_i in the next cycle and clears them in stage 0. With P = 0
// the early flit comes from the read cycle itself, and the early valid is
// announce_i, which RX raises for every word it may accept.

module lny_meso_pad
  import lny_pkg::*;
  import lny_link_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  pad_word_t               word_i,
    input  logic                    announce_i,
    input  logic                    keep_i,
    input  logic                    load_i,
    input  logic      [PadBits-1:0] length_i,
    input  logic      [        1:0] adjust_i,
    output logic      [PadBits-1:0] length_o,
    output logic      [PadBits-1:0] out_length_o,
    output logic                    empty_o,
    output pad_word_t               early_o,
    output pad_word_t               out_o
);

  localparam int Taps = PadMax;
  localparam int TapSlots = 2 ** PadBits;
  localparam logic [PadBits-1:0] LengthMax = PadBits'(PadMax);
  localparam logic [PadBits-1:0] LengthOne = PadBits'(1);
  localparam logic [PadBits-1:0] LengthTwo = PadBits'(2);
  localparam logic [1:0] AdjustLonger = 2'b01;
  localparam logic [1:0] AdjustShorter = 2'b10;

  logic      [    Taps-1:0] tap_valid_q;
  logic      [    Taps-1:0] tap_sync_q;
  logic      [    Taps-1:0] tap_valid;
  logic      [    Taps-1:0] tap_sync;
  flit_t                    tap_flit_q      [    Taps];
  logic                     out_valid_q;
  logic                     out_sync_q;
  flit_t                    out_flit_q;
  logic      [ PadBits-1:0] length_q;
  logic      [ PadBits-1:0] out_length_q;
  logic      [         1:0] adjust_q;
  pad_word_t                tap_word        [TapSlots];
  logic      [TapSlots-1:0] tap_idle;
  pad_word_t                early;
  logic                     early_tap_valid;
  logic                     early_direct;
  logic                     skipped_idle;
  logic                     lengthen;
  logic                     shorten;

  // Stage 0 under the CRC verdict
  assign tap_valid = {tap_valid_q[Taps-1:1], tap_valid_q[0] && keep_i};
  assign tap_sync  = {tap_sync_q[Taps-1:1], tap_sync_q[0] && keep_i};

  // Every index of the length reads a defined word. The slots past the
  // delay line are never selected, because the length stays within PadMax.
  for (genvar tap = 0; tap < TapSlots; tap++) begin : g_tap_word
    if (tap < Taps) begin : g_line
      assign tap_word[tap] = '{
              valid: tap_valid[tap],
              sync: tap_sync[tap],
              flit: tap_flit_q[tap]
          };
    end else begin : g_past
      assign tap_word[tap] = '0;
    end
    assign tap_idle[tap] = !tap_word[tap].valid && !tap_word[tap].sync;
  end

  // Delay line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tap_valid_q <= '0;
      tap_sync_q  <= '0;
    end else begin
      tap_valid_q <= {tap_valid[Taps-2:0], word_i.valid};
      tap_sync_q  <= {tap_sync[Taps-2:0], word_i.sync};
    end
  end

  always_ff @(posedge clk_i) begin
    tap_flit_q[0] <= word_i.flit;
    for (int tap = 1; tap < Taps; tap++) begin
      tap_flit_q[tap] <= tap_flit_q[tap-1];
    end
  end

  // Output tap
  always_comb begin
    early = word_i;
    if (length_q != '0) early = tap_word[length_q-LengthOne];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_sync_q   <= 1'b0;
      out_length_q <= LengthOne;
    end else begin
      out_valid_q  <= early.valid;
      out_sync_q   <= early.sync;
      out_length_q <= length_q;
    end
  end

  always_ff @(posedge clk_i) begin
    out_flit_q <= early.flit;
  end

  assign out_o = (length_q == '0) ? tap_word[0] : '{
          valid: out_valid_q,
          sync: out_sync_q,
          flit: out_flit_q
      };

  // Early outputs. With P = 0 the valid is taken from RX state instead of the
  // read word, which keeps the port off the crossing read. A shortening from
  // P = 1 skips the tap word, so the early outputs show the read word then.
  assign early_direct = (length_q == '0) || (shorten && !load_i && length_q == LengthOne);
  assign early_tap_valid = tap_word[length_q-LengthOne].valid;
  assign early_o = '{
          valid: early_direct ? announce_i : early_tap_valid,
          sync: early_direct ? word_i.sync : early.sync,
          flit: early_direct ? word_i.flit : early.flit
      };

  assign empty_o = !(|tap_valid) && !(|tap_sync) && !out_valid_q && !out_sync_q;

  // Length changes. Lengthening repeats the word about to be presented,
  // shortening skips the one behind it.
  always_comb begin
    skipped_idle = tap_idle[0];
    if (length_q > LengthOne) skipped_idle = tap_idle[length_q-LengthTwo];
  end

  assign lengthen = (adjust_q == AdjustLonger) && !early.valid && !early.sync;
  assign shorten  = (adjust_q == AdjustShorter) && skipped_idle;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      length_q <= LengthOne;
      adjust_q <= '0;
    end else if (load_i) begin
      length_q <= length_i;
      adjust_q <= '0;
    end else if (adjust_q == '0) begin
      if ((adjust_i == AdjustLonger && length_q < LengthMax) ||
          (adjust_i == AdjustShorter && length_q > '0)) begin
        adjust_q <= adjust_i;
      end
    end else if (lengthen) begin
      length_q <= length_q + 1'b1;
      adjust_q <= '0;
    end else if (shorten) begin
      length_q <= length_q - 1'b1;
      adjust_q <= '0;
    end
  end

  assign length_o = length_q;

  // Length that delivered the word on out_o. A shortening at the edge that
  // starts the cycle does not apply to the word already in the output register.
  assign out_length_o = (length_q == '0) ? '0 : out_length_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) length_q <= LengthMax)
  else $error("lny_meso_pad: pad past its length");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(word_i.valid && word_i.sync))
  else $error("lny_meso_pad: word is both flit and sync");

  assert property (@(posedge clk_i) disable iff (!rst_ni) word_i.valid |-> announce_i)
  else $error("lny_meso_pad: flit entered without an announcement");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (lengthen || shorten) |=> (length_q != $past(
      length_q
  )))
  else $error("lny_meso_pad: length change lost");

endmodule
