// Error log of the last sixteen events
//
// Events from every unit are registered with a stamp from a free-running
// cycle counter and written into a ring in the next cycle. Events that
// arrive together are all written, lowest input index first, so the ring
// keeps the newest ones when it wraps. The stamp is a local cycle count
// that will give way to the 64-bit time once the time base is built.

module lny_cfg_log #(
    parameter  int EventCount = 1,
    localparam int LogEntries = 16,
    localparam int SlotBits   = $clog2(LogEntries),
    localparam int EntryBits  = $clog2(LogEntries + 1),
    localparam int LostBits   = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  lny_pkg::log_event_t [        EventCount-1:0] event_i,
    input  logic                                         clear_i,
    input  logic                [          SlotBits-1:0] read_slot_i,
    input  logic                [                   1:0] read_field_i,
    output lny_pkg::reg_data_t                           read_data_o,
    output logic                [         EntryBits-1:0] entries_o,
    output logic                [          SlotBits-1:0] next_slot_o,
    output logic                [          LostBits-1:0] lost_o,
    output logic                                         logged_o,
    output logic                [lny_pkg::MeshPorts-1:0] link_down_o
);

  import lny_pkg::*;

  localparam int StampBits = 32;
  localparam int SequenceBits = 8;
  localparam int CountBits = $clog2(EventCount + 1);
  localparam int SumBits = EntryBits + CountBits;
  localparam logic [SumBits-1:0] RingSize = SumBits'(LogEntries);
  localparam logic [EntryBits-1:0] FullLevel = EntryBits'(LogEntries);

  // Entry fields as read through the window
  localparam logic [1:0] FieldStamp = 2'd0;
  localparam logic [1:0] FieldInfo = 2'd1;
  localparam logic [1:0] FieldHeadLow = 2'd2;

  typedef struct packed {
    logic [SequenceBits-1:0] sequence_number;
    logic [StampBits-1:0]    stamp;
    event_reason_e           reason;
    port_e                   port;
    vc_t                     vc;
    head_base_t              head;
  } entry_t;

  logic       [   StampBits-1:0]                   cycle_q;
  logic       [  EventCount-1:0]                   event_valid_q;
  log_event_t [  EventCount-1:0]                   event_q;
  logic       [   StampBits-1:0]                   event_stamp_q;
  logic       [  EventCount-1:0][    SlotBits-1:0] event_slot;
  logic       [  EventCount-1:0][SequenceBits-1:0] event_sequence;
  logic       [   CountBits-1:0]                   event_total;
  logic       [    SlotBits-1:0]                   slot_after;
  logic       [SequenceBits-1:0]                   sequence_after;
  logic       [     SumBits-1:0]                   total_wide;
  logic       [      LostBits:0]                   overflow_wide;
  entry_t     [  LogEntries-1:0]                   entry_q;
  logic       [  LogEntries-1:0]                   entry_valid_q;
  logic       [  LogEntries-1:0]                   entry_write;
  entry_t     [  LogEntries-1:0]                   entry_data;
  logic       [    SlotBits-1:0]                   next_slot_q;
  logic       [SequenceBits-1:0]                   sequence_q;
  logic       [   EntryBits-1:0]                   entries_q;
  logic       [   EntryBits-1:0]                   entries_base;
  logic       [     SumBits-1:0]                   entries_sum;
  logic       [    LostBits-1:0]                   lost_q;
  logic       [    LostBits-1:0]                   lost_base;
  logic       [      LostBits:0]                   lost_sum;
  logic       [     SumBits-1:0]                   overflow;
  logic                                            logged_q;
  logic       [   MeshPorts-1:0]                   link_down_q;
  entry_t                                          read_entry;

  // Stamp and input stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q       <= '0;
      event_valid_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
      for (int index = 0; index < EventCount; index++) begin
        event_valid_q[index] <= event_i[index].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    event_stamp_q <= cycle_q;
    event_q       <= event_i;
  end

  // Slot and sequence number of each registered event
  always_comb begin
    logic [SlotBits-1:0] slot;
    logic [SequenceBits-1:0] sequence_number;
    slot = next_slot_q;
    sequence_number = sequence_q;
    event_total = '0;
    for (int index = 0; index < EventCount; index++) begin
      event_slot[index]     = slot;
      event_sequence[index] = sequence_number;
      if (event_valid_q[index]) begin
        slot            = slot + 1'b1;
        sequence_number = sequence_number + 1'b1;
        event_total     = event_total + 1'b1;
      end
    end
    slot_after     = slot;
    sequence_after = sequence_number;
  end

  // Ring write, a later event wins a slot when more than sixteen arrive
  always_comb begin
    entry_write = '0;
    entry_data  = entry_q;
    for (int index = 0; index < EventCount; index++) begin
      if (event_valid_q[index]) begin
        entry_write[event_slot[index]] = 1'b1;
        entry_data[event_slot[index]] = '{
            sequence_number: event_sequence[index],
            stamp: event_stamp_q,
            reason: event_q[index].reason,
            port: event_q[index].port,
            vc: event_q[index].vc,
            head: event_q[index].head
        };
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LogEntries; slot++) begin
      if (entry_write[slot]) entry_q[slot] <= entry_data[slot];
    end
  end

  // Fill level and lost count, a clear counts before this cycle's events
  assign entries_base = clear_i ? '0 : entries_q;
  assign lost_base = clear_i ? '0 : lost_q;

  always_comb begin
    entries_sum = '0;
    total_wide = '0;
    overflow_wide = '0;
    entries_sum[EntryBits-1:0] = entries_base;
    total_wide[CountBits-1:0] = event_total;
    entries_sum = entries_sum + total_wide;
    overflow = (entries_sum > RingSize) ? entries_sum - RingSize : '0;
    overflow_wide[SumBits-1:0] = overflow;
    lost_sum = {1'b0, lost_base} + overflow_wide;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      next_slot_q   <= '0;
      sequence_q    <= '0;
      entries_q     <= '0;
      lost_q        <= '0;
      logged_q      <= 1'b0;
      link_down_q   <= '0;
    end else begin
      entry_valid_q <= (clear_i ? '0 : entry_valid_q) | entry_write;
      next_slot_q <= slot_after;
      sequence_q <= sequence_after;
      entries_q <= (entries_sum > RingSize) ? FullLevel : entries_sum[EntryBits-1:0];
      lost_q <= lost_sum[LostBits] ? '1 : lost_sum[LostBits-1:0];
      logged_q <= |event_valid_q;
      link_down_q <= '0;
      for (int index = 0; index < EventCount; index++) begin
        if (event_valid_q[index] && event_q[index].reason == EVENT_LINK_DOWN &&
            event_q[index].port != PORT_L) begin
          link_down_q[event_q[index].port[1:0]] <= 1'b1;
        end
      end
    end
  end

  // Read port
  assign read_entry = entry_q[read_slot_i];

  always_comb begin
    read_data_o = '0;
    if (entry_valid_q[read_slot_i]) begin
      case (read_field_i)
        FieldStamp: read_data_o = read_entry.stamp;
        FieldInfo: begin
          read_data_o[3:0]   = read_entry.reason;
          read_data_o[6:4]   = read_entry.port;
          read_data_o[10:8]  = read_entry.vc;
          read_data_o[23:16] = read_entry.sequence_number;
          read_data_o[31]    = 1'b1;
        end
        FieldHeadLow: read_data_o = reg_data_t'(read_entry.head);
        default: read_data_o = reg_data_t'(64'(read_entry.head) >> RegDataBits);
      endcase
    end
  end

  assign entries_o   = entries_q;
  assign next_slot_o = next_slot_q;
  assign lost_o      = lost_q;
  assign logged_o    = logged_q;
  assign link_down_o = link_down_q;

  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(entries_q) <= LogEntries)
  else $error("lny_cfg_log: fill level past the ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      entry_valid_q
  ) == int'(entries_q))
  else $error("lny_cfg_log: valid entries and fill level disagree");

endmodule
