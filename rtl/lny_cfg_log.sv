// Error log of the last sixteen events
//
// Events from every unit are registered with the low bits of the tile's
// time. In the next cycle each registered event is compared with the event
// logged just before it: one of the same reason and port is a repeat and
// counts in place in that entry, and the others take consecutive slots,
// lowest input index first, numbered by a prefix count. The third cycle
// writes each new event into its slot through a one-hot select, since two
// new events of one cycle never share a slot, and adds the repeats. A
// repeat whose entry a clear removes at that edge enters in its place.

module lny_cfg_log #(
    parameter  int EventCount = 1,
    localparam int LogEntries = 16,
    localparam int SlotBits   = $clog2(LogEntries),
    localparam int EntryBits  = $clog2(LogEntries + 1),
    localparam int LostBits   = 16
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                [                  31:0] time_i,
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
  localparam int RepeatBits = 7;
  localparam int SumBits = EntryBits + 1;
  localparam logic [SumBits-1:0] RingSize = SumBits'(LogEntries);
  localparam logic [EntryBits-1:0] FullLevel = EntryBits'(LogEntries);

  // Entry fields as read through the window
  localparam logic [1:0] FieldStamp = 2'd0;
  localparam logic [1:0] FieldInfo = 2'd1;
  localparam logic [1:0] FieldHeadLow = 2'd2;

  typedef logic [SequenceBits-1:0] sequence_t;
  typedef logic [RepeatBits-1:0] repeat_t;
  typedef logic [EntryBits-1:0] total_t;

  typedef struct packed {
    event_reason_e reason;
    port_e         port;
    vc_t           vc;
    head_base_t    head;
  } record_t;

  typedef struct packed {
    sequence_t            sequence_number;
    repeat_t              repeats;
    logic [StampBits-1:0] stamp;
    record_t              record;
  } entry_t;

  typedef struct packed {
    event_reason_e reason;
    port_e         port;
  } key_t;

  function automatic key_t key_of(event_reason_e reason, port_e port);
    return '{reason: reason, port: port};
  endfunction

  function automatic repeat_t saturated(logic [RepeatBits:0] sum);
    return sum[RepeatBits] ? '1 : sum[RepeatBits-1:0];
  endfunction

  // Capture stage
  logic      [EventCount-1:0]                 capture_valid_q;
  record_t   [EventCount-1:0]                 capture_record_q;
  logic      [ StampBits-1:0]                 capture_stamp_q;

  // Place stage
  sequence_t                                  sequence_q;
  key_t                                       last_key_q;
  logic                                       last_valid_q;
  logic      [EventCount-1:0]                 repeated;
  logic      [EventCount-1:0]                 fresh;
  logic      [EventCount-1:0]                 lead;
  logic                                       lead_repeat;
  logic                                       place_revive_q;
  logic      [  SlotBits-1:0]                 place_revive_slot_q;
  sequence_t [EventCount-1:0]                 place_sequence;
  total_t                                     capture_total;
  logic      [EventCount-1:0]                 place_valid_q;
  logic      [EventCount-1:0]                 place_fresh_q;
  record_t   [EventCount-1:0]                 place_record_q;
  sequence_t [EventCount-1:0]                 place_sequence_q;
  logic      [ StampBits-1:0]                 place_stamp_q;
  logic      [ EntryBits-1:0]                 place_total_q;

  // Write stage
  entry_t    [EventCount-1:0]                 place_entry;
  logic      [EventCount-1:0][LogEntries-1:0] hit;
  logic      [EventCount-1:0][LogEntries-1:0] repeat_hit;
  total_t    [LogEntries-1:0]                 repeat_total;
  logic      [LogEntries-1:0]                 entry_write;
  logic      [LogEntries-1:0]                 revive;
  entry_t    [LogEntries-1:0]                 revive_data;
  entry_t    [LogEntries-1:0]                 entry_data;
  entry_t    [LogEntries-1:0]                 entry_q;
  logic      [LogEntries-1:0]                 entry_valid_q;
  logic      [  SlotBits-1:0]                 next_slot_q;
  logic                                       clear_q;
  logic      [ EntryBits-1:0]                 entries_q;
  logic      [ EntryBits-1:0]                 entries_base;
  logic      [   SumBits-1:0]                 entries_sum;
  logic      [  LostBits-1:0]                 lost_q;
  logic      [  LostBits-1:0]                 lost_base;
  logic      [    LostBits:0]                 lost_sum;
  logic      [ EntryBits-1:0]                 overflow;
  logic                                       logged_q;
  logic      [ MeshPorts-1:0]                 link_down_q;
  entry_t                                     read_entry;

  // Capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= '0;
    end else begin
      for (int index = 0; index < EventCount; index++) begin
        capture_valid_q[index] <= event_i[index].valid;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    capture_stamp_q <= time_i[StampBits-1:0];
    for (int index = 0; index < EventCount; index++) begin
      capture_record_q[index] <= '{
          reason: event_i[index].reason,
          port: event_i[index].port,
          vc: event_i[index].vc,
          head: event_i[index].head
      };
    end
  end

  // Repeats. Each event is compared with the valid event below it, or with
  // the last event placed before this cycle. The clear is left out of this
  // chain to keep the register decode off the prefix count, and the write
  // stage revives an entry that a clear removes under its repeats.
  always_comb begin
    key_t prior_key;
    logic prior_valid;
    prior_key   = last_key_q;
    prior_valid = last_valid_q;
    for (int index = 0; index < EventCount; index++) begin
      repeated[index] = capture_valid_q[index] && prior_valid &&
          key_of(capture_record_q[index].reason, capture_record_q[index].port) == prior_key;
      fresh[index] = capture_valid_q[index] && !repeated[index];
      if (capture_valid_q[index]) begin
        prior_key   = key_of(capture_record_q[index].reason, capture_record_q[index].port);
        prior_valid = 1'b1;
      end
    end
  end

  // The lowest event repeats an entry of an earlier cycle, which a clear
  // at the write may remove
  assign lead = capture_valid_q & (~capture_valid_q + 1'b1);
  assign lead_repeat = |(repeated & lead);

  // Sequence numbers from a prefix count of the new events. A repeat takes
  // the number of the new event before it.
  always_comb begin
    for (int index = 0; index < EventCount; index++) begin
      logic [EventCount-1:0] below;
      for (int lower = 0; lower < EventCount; lower++) begin
        below[lower] = fresh[lower] && (lower < index);
      end
      place_sequence[index] = sequence_q + SequenceBits'(unsigned'($countones(below))) -
          SequenceBits'(repeated[index]);
    end
    capture_total = EntryBits'(unsigned'($countones(fresh)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q    <= '0;
      last_key_q    <= '0;
      last_valid_q  <= 1'b0;
      place_valid_q <= '0;
      place_fresh_q <= '0;
      place_revive_q <= 1'b0;
      place_revive_slot_q <= '0;
      place_total_q <= '0;
    end else begin
      sequence_q <= sequence_q + SequenceBits'(capture_total);
      for (int index = 0; index < EventCount; index++) begin
        if (capture_valid_q[index])
          last_key_q <= key_of(capture_record_q[index].reason, capture_record_q[index].port);
      end
      last_valid_q <= (|capture_valid_q) || (last_valid_q && !clear_i);
      place_valid_q <= capture_valid_q;
      place_fresh_q <= fresh;
      place_revive_q <= lead_repeat;
      place_revive_slot_q <= SlotBits'(sequence_q - 1'b1);
      place_total_q <= capture_total;
    end
  end

  always_ff @(posedge clk_i) begin
    place_stamp_q    <= capture_stamp_q;
    place_record_q   <= capture_record_q;
    place_sequence_q <= place_sequence;
  end

  // Ring write, at most one new event per slot, and the repeats counted
  // into their entries, including one written in the same cycle
  always_comb begin
    for (int index = 0; index < EventCount; index++) begin
      for (int slot = 0; slot < LogEntries; slot++) begin
        hit[index][slot] = place_fresh_q[index] &&
            (place_sequence_q[index][SlotBits-1:0] == SlotBits'(unsigned'(slot)));
        repeat_hit[index][slot] = place_valid_q[index] && !place_fresh_q[index] &&
            (place_sequence_q[index][SlotBits-1:0] == SlotBits'(unsigned'(slot)));
      end
    end
  end

  always_comb begin
    for (int index = 0; index < EventCount; index++) begin
      place_entry[index] = '{
          sequence_number: place_sequence_q[index],
          repeats: '0,
          stamp: place_stamp_q,
          record: place_record_q[index]
      };
    end
  end

  always_comb begin
    for (int slot = 0; slot < LogEntries; slot++) begin
      logic [EventCount-1:0] repeaters;
      entry_write[slot] = 1'b0;
      entry_data[slot]  = '0;
      revive_data[slot] = '0;
      for (int index = EventCount - 1; index >= 0; index--) begin
        entry_write[slot] = entry_write[slot] | hit[index][slot];
        entry_data[slot] = entry_data[slot] |
            (place_entry[index] & entry_t'({$bits(entry_t) {hit[index][slot]}}));
        repeaters[index] = repeat_hit[index][slot];
        if (repeat_hit[index][slot]) revive_data[slot] = place_entry[index];
      end
      repeat_total[slot] = EntryBits'(unsigned'($countones(repeaters)));
      revive[slot] = clear_q && place_revive_q &&
          (place_revive_slot_q == SlotBits'(unsigned'(slot)));
    end
  end

  // A revived entry takes the first repeat's stamp and record, and the
  // others count in it
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < LogEntries; slot++) begin
      if (entry_write[slot]) begin
        entry_q[slot] <= entry_data[slot];
        entry_q[slot].repeats <= saturated((RepeatBits + 1)'(repeat_total[slot]));
      end else if (revive[slot]) begin
        entry_q[slot] <= revive_data[slot];
        entry_q[slot].repeats <= saturated((RepeatBits + 1)'(repeat_total[slot] - 1'b1));
      end else if (repeat_total[slot] != '0) begin
        entry_q[slot].repeats <= saturated((RepeatBits + 1)'(entry_q[slot].repeats) +
                                           (RepeatBits + 1)'(repeat_total[slot]));
      end
    end
  end

  // Fill level and lost count. The clear is registered here to keep the
  // register decode off the adders, and a write at the same edge is kept.
  assign entries_base = clear_q ? '0 : entries_q;
  assign lost_base = clear_q ? '0 : lost_q;
  assign entries_sum  = SumBits'(entries_base) + SumBits'(place_total_q) +
      SumBits'(clear_q && place_revive_q);
  assign overflow = (entries_sum > RingSize) ? EntryBits'(entries_sum - RingSize) : '0;
  assign lost_sum = {1'b0, lost_base} + (LostBits + 1)'(overflow);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_q       <= 1'b0;
      entry_valid_q <= '0;
      next_slot_q   <= '0;
      entries_q     <= '0;
      lost_q        <= '0;
      logged_q      <= 1'b0;
      link_down_q   <= '0;
    end else begin
      clear_q <= clear_i;
      entry_valid_q <= (clear_q ? '0 : entry_valid_q) | entry_write | revive;
      next_slot_q <= next_slot_q + SlotBits'(place_total_q);
      entries_q <= (entries_sum > RingSize) ? FullLevel : entries_sum[EntryBits-1:0];
      lost_q <= lost_sum[LostBits] ? '1 : lost_sum[LostBits-1:0];
      logged_q <= |place_valid_q;
      link_down_q <= '0;
      for (int index = 0; index < EventCount; index++) begin
        if (place_valid_q[index] && place_record_q[index].reason == EVENT_LINK_DOWN &&
            place_record_q[index].port != PORT_L) begin
          link_down_q[place_record_q[index].port[1:0]] <= 1'b1;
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
          read_data_o[3:0]   = read_entry.record.reason;
          read_data_o[6:4]   = read_entry.record.port;
          read_data_o[10:8]  = read_entry.record.vc;
          read_data_o[23:16] = read_entry.sequence_number;
          read_data_o[30:24] = read_entry.repeats;
          read_data_o[31]    = 1'b1;
        end
        FieldHeadLow: read_data_o = reg_data_t'(read_entry.record.head);
        default: read_data_o = reg_data_t'(64'(read_entry.record.head) >> RegDataBits);
      endcase
    end
  end

  assign entries_o   = entries_q;
  assign next_slot_o = next_slot_q;
  assign lost_o      = lost_q;
  assign logged_o    = logged_q;
  assign link_down_o = link_down_q;

  // Assertions
  if (EventCount > LogEntries) begin : g_event_count_check
    $error("lny_cfg_log: more event inputs than log slots");
  end

  for (genvar slot = 0; slot < LogEntries; slot++) begin : g_slot_check
    logic [EventCount-1:0] writers;

    for (genvar index = 0; index < EventCount; index++) begin : g_writer
      assign writers[index] = hit[index][slot];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(writers))
    else $error("lny_cfg_log: two events written to slot %0d", slot);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_slot_q + SlotBits'(place_total_q) == sequence_q[SlotBits-1:0])
  else $error("lny_cfg_log: next slot and sequence number disagree");

  // A repeat counts into an entry that is written in the same cycle or is
  // in the log
  for (genvar slot = 0; slot < LogEntries; slot++) begin : g_repeat_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) repeat_total[slot] != '0 |->
        entry_write[slot] || entry_valid_q[slot])
    else $error("lny_cfg_log: repeat counted into an empty slot %0d", slot);
  end

  for (genvar slot = 0; slot < LogEntries; slot++) begin : g_revive_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        revive[slot] |-> repeat_total[slot] != '0 && !entry_write[slot])
    else $error("lny_cfg_log: slot %0d revived without its repeat", slot);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        clear_q && repeat_total[slot] != '0 && !entry_write[slot] |-> revive[slot])
    else $error("lny_cfg_log: repeat into cleared slot %0d not revived", slot);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(entries_q) <= LogEntries)
  else $error("lny_cfg_log: fill level past the ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      entry_valid_q
  ) == int'(entries_q))
  else $error("lny_cfg_log: valid entries and fill level disagree");

endmodule
