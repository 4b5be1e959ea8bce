// Mesochronous crossing of one inbound link, with its drift monitor and pad
//
// The FIFO is written on every falling edge of the forwarded clock, in the
// middle of the data eye, and read on every rising edge of clk_i. Both
// pointers run freely at the same rate. On align_i we sample the write
// pointer at whichever local edge is far from the write, as the phase code
// tells, and start the read pointer so that each read takes the entry
// written 72 to 135 sixty-fourths of a cycle earlier.

module lny_meso
  import lny_pkg::*;
  import lny_link_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           rx_clk_i,
    input  link_wires_t                    rx_wires_i,
    input  logic        [   PhaseBits-1:0] phase_i,
    input  logic                           align_i,
    input  logic                           track_i,
    output logic        [   PhaseBits-1:0] trained_phase_o,
    output logic        [DistanceBits-1:0] read_distance_o,
    output logic                           drift_o,
    output logic                           running_o,
    output link_wires_t                    read_wires_o,
    input  pad_word_t                      pad_word_i,
    input  logic                           pad_announce_i,
    input  logic                           pad_keep_i,
    input  logic                           pad_load_i,
    input  logic        [     PadBits-1:0] pad_length_i,
    input  logic        [             1:0] pad_adjust_i,
    output logic        [     PadBits-1:0] pad_length_o,
    output logic        [     PadBits-1:0] pad_out_length_o,
    output logic                           pad_empty_o,
    output pad_word_t                      early_o,
    output pad_word_t                      out_o
);

  localparam logic [PhaseBits-1:0] HalfCycle = PhaseBits'(32);
  localparam int DriftBits = 8;
  localparam logic [FifoDepth-1:0] FirstEntry = FifoDepth'(1);
  localparam logic signed [DriftBits-1:0] DriftLimit = DriftBits'(32);

  logic                        write_clock;
  logic                        write_rst_n;
  link_wires_t                 entry_q            [FifoDepth];
  logic        [ FifoBits-1:0] write_pointer_q;
  logic        [ FifoBits-1:0] sample_rise_q;
  logic        [ FifoBits-1:0] sample_fall_q;
  logic        [ FifoBits-1:0] sample_fall_late_q;
  logic        [ FifoBits-1:0] read_start;
  logic        [FifoDepth-1:0] read_select_q;
  logic        [PhaseBits-1:0] write_offset;
  logic                        use_fall;
  logic        [ FifoBits-1:0] write_sample;
  logic                        extra_entry;
  logic        [PhaseBits-1:0] trained_phase_q;
  logic        [PhaseBits-1:0] last_phase_q;
  logic signed [DriftBits-1:0] drift_sum_q;
  logic        [PhaseBits-1:0] phase_difference;
  logic signed [DriftBits-1:0] phase_step;
  logic signed [DriftBits-1:0] drift_next;
  logic                        drift_q;

  // Write side, on the falling edge of the forwarded clock
  assign write_clock = ~rx_clk_i;

  lny_rst_sync u_write_rst_sync (
      .clk_i (write_clock),
      .rst_ni(rst_ni),
      .rst_no(write_rst_n)
  );

  always_ff @(posedge write_clock or negedge write_rst_n) begin
    if (!write_rst_n) begin
      write_pointer_q <= '0;
    end else begin
      write_pointer_q <= write_pointer_q + 1'b1;
    end
  end

  always_ff @(posedge write_clock) begin
    entry_q[write_pointer_q] <= rx_wires_i;
  end

  // The read point can only be placed once the write pointer runs
  lny_sync #(
      .Width     (1),
      .ResetValue(1'b0)
  ) u_running_sync (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .data_i       (write_rst_n),
      .first_stage_o(),
      .data_o       (running_o)
  );

  // Write pointer samples. Each is only used when the phase code puts the
  // write at least a quarter cycle away from the sampling edge.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_rise_q      <= '0;
      sample_fall_late_q <= '0;
    end else begin
      sample_rise_q      <= write_pointer_q;
      sample_fall_late_q <= sample_fall_q;
    end
  end

  always_ff @(negedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sample_fall_q <= '0;
    end else begin
      sample_fall_q <= write_pointer_q;
    end
  end

  // Read point
  assign write_offset = phase_i + HalfCycle;
  assign use_fall = (write_offset < 6'd16) || (write_offset >= 6'd48);
  assign write_sample = use_fall ? sample_fall_late_q : sample_rise_q;
  assign extra_entry = (write_offset >= 6'd48) && (write_offset <= 6'd56);
  assign read_start = write_sample + FifoBits'(extra_entry);

  // The read pointer is kept one-hot, so the read is a single AND-OR level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_select_q   <= '0;
      trained_phase_q <= '0;
    end else if (align_i) begin
      read_select_q   <= FirstEntry << read_start;
      trained_phase_q <= phase_i;
    end else begin
      read_select_q <= {read_select_q[FifoDepth-2:0], read_select_q[FifoDepth-1]};
    end
  end

  // Timing exception: this read is a path from write_clock flops. The read
  // point keeps each entry stable for more than 71/64 cycle after training
  // and for more than 37/64 cycle (1,505 ps) until a drift retrain moves
  // it. The constraints bound the path at 1,100 ps, so 405 ps are left for
  // the forwarded clock's tree arriving later than the core clock's. The
  // entries are not reset, so the select stays zero and the wires quiet
  // until the first read point is placed.
  always_comb begin
    read_wires_o = '0;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      if (read_select_q[entry]) read_wires_o = read_wires_o | entry_q[entry];
    end
  end

  assign trained_phase_o = trained_phase_q;
  assign read_distance_o = read_distance(trained_phase_q);

  // Drift monitor: unwrap the code and accumulate its steps
  assign phase_difference = phase_i - last_phase_q;
  assign phase_step = signed'({
    {(DriftBits - PhaseBits) {phase_difference[PhaseBits-1]}}, phase_difference
  });
  assign drift_next = drift_sum_q + phase_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_phase_q <= '0;
      drift_sum_q  <= '0;
      drift_q      <= 1'b0;
    end else if (align_i || !track_i) begin
      last_phase_q <= phase_i;
      drift_sum_q  <= '0;
      drift_q      <= 1'b0;
    end else begin
      last_phase_q <= phase_i;
      if (!drift_q) drift_sum_q <= drift_next;
      drift_q <= drift_q || (drift_next > DriftLimit) || (drift_next < -DriftLimit);
    end
  end

  assign drift_o = drift_q;

  // Pad
  lny_meso_pad u_pad (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .word_i      (pad_word_i),
      .announce_i  (pad_announce_i),
      .keep_i      (pad_keep_i),
      .load_i      (pad_load_i),
      .length_i    (pad_length_i),
      .adjust_i    (pad_adjust_i),
      .length_o    (pad_length_o),
      .out_length_o(pad_out_length_o),
      .empty_o     (pad_empty_o),
      .early_o     (early_o),
      .out_o       (out_o)
  );

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(read_select_q))
  else $error("lny_meso: more than one FIFO entry read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) track_i && !align_i && !$past(
      align_i
  ) |-> drift_sum_q <= DriftLimit + 8'sd32 && drift_sum_q >= -DriftLimit - 8'sd32)
  else $error("lny_meso: drift sum out of range");

endmodule
