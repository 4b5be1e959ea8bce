// Link endpoint constants, pin-group helpers and training message codec

package lny_link_pkg;

  import lny_pkg::*;

  // Wire groups
  localparam int DataGroups = WireGroups - 1;
  localparam int DataGroupWires = SpareGroup + SparesPerGrp;
  localparam int PositionBits = 7;
  localparam logic [PositionBits-1:0] PositionNone = '1;
  localparam int MapEntries = 2 * WireGroups;
  localparam int MapIndexBits = $clog2(MapEntries);
  localparam int TrainBits = $bits(train_msg_t);
  localparam int CopyCount = 2 * DataGroups + 1;

  // Replay and acknowledgment
  localparam int ReplayBits = $clog2(ReplayFlits);
  localparam int SlotCount = 32;
  localparam int SlotIndexBits = $clog2(SlotCount);
  localparam int RoundTripMax = 28;
  localparam int SyncGap = 8;

  // Crossing and pad
  localparam int FifoDepth = 4;
  localparam int FifoBits = $clog2(FifoDepth);
  localparam int PadBits = $clog2(PadMax + 1);
  localparam int DistanceBits = 8;

  // Training
  localparam int StepTimeout = 1024;
  localparam int PatternTarget = 32;
  localparam int LossLimit = 64;
  localparam int TrainSeenLimit = 4;
  localparam int ProbeTimeout = 63;
  localparam int LingerCycles = 8;

  typedef struct packed {
    logic [PositionBits-1:0] second;
    logic [PositionBits-1:0] first;
  } group_map_t;

  typedef group_map_t [WireGroups-1:0] wire_map_t;

  localparam group_map_t GroupMapNone = '{second: PositionNone, first: PositionNone};
  localparam wire_map_t MapNone = '{default: GroupMapNone};

  // A word on its way through the pad. For a sync the data field holds
  // the message.
  typedef struct packed {
    logic  valid;
    logic  sync;
    flit_t flit;
  } pad_word_t;

  // Replay buffer entry: everything but seq, ack, ctrl and crc
  typedef struct packed {
    vc_t   credit;
    vc_t   vc;
    logic  head;
    logic  tail;
    data_t data;
  } replay_entry_t;

  typedef enum logic [2:0] {
    TX_QUIET,
    TX_TRAIN,
    TX_IDLE,
    TX_RELOAD,
    TX_RUN
  } tx_mode_e;

  typedef enum logic [1:0] {
    FAIL_NONE = 2'd0,
    FAIL_WIRES = 2'd1,
    FAIL_LATENCY = 2'd2,
    FAIL_ROUND_TRIP = 2'd3
  } fail_reason_e;

  function automatic int group_width(int group);
    return (group == DataGroups) ? SidebandBits : SpareGroup;
  endfunction

  function automatic int group_wire_base(int group);
    return group * DataGroupWires;
  endfunction

  function automatic int group_bit_base(int group);
    return group * SpareGroup;
  endfunction

  // Word bits padded to a power of two, so a computed index stays in range
  localparam int PaddedBits = 2 ** $clog2(WordBits);
  typedef logic [$clog2(PaddedBits)-1:0] padded_index_t;

  // Group maps padded the same way, for reads by a group number
  localparam int MapSlots = 2 ** $clog2(WireGroups);
  typedef group_map_t [MapSlots-1:0] padded_map_t;

  function automatic padded_map_t pad_map(wire_map_t map);
    padded_map_t padded;
    padded = '{default: GroupMapNone};
    for (int group = 0; group < WireGroups; group++) padded[group] = map[group];
    return padded;
  endfunction

  // Logical word to wires: bit i goes to the i-th working pin of its group
  function automatic link_wires_t remap_word(link_word_t word, wire_map_t map);
    link_wires_t                  wires;
    logic        [PaddedBits-1:0] bits;
    int                           source;
    bits  = PaddedBits'(word);
    wires = '0;
    for (int group = 0; group < WireGroups; group++) begin
      for (int pin = 0; pin < group_width(group) + SparesPerGrp; pin++) begin
        if (pin < int'(map[group].first)) source = pin;
        else if (pin == int'(map[group].first)) source = -1;
        else if (pin < int'(map[group].second)) source = pin - 1;
        else if (pin == int'(map[group].second)) source = -1;
        else source = pin - 2;
        if (source >= 0 && source < group_width(group)) begin
          wires[group_wire_base(group)+pin] = bits[padded_index_t'(group_bit_base(group)+source)];
        end
      end
    end
    return wires;
  endfunction

  // Wires to logical word, the inverse of remap_word
  function automatic link_word_t unmap_word(link_wires_t wires, wire_map_t map);
    logic [WordBits-1:0] bits;
    int                  source;
    bits = '0;
    for (int group = 0; group < WireGroups; group++) begin
      for (int position = 0; position < group_width(group); position++) begin
        if (position < int'(map[group].first)) source = position;
        else if (position + 1 < int'(map[group].second)) source = position + 1;
        else source = position + 2;
        bits[group_bit_base(group)+position] = wires[group_wire_base(group)+source];
      end
    end
    return link_word_t'(bits);
  endfunction

  // Training message on every pin of every group, spares included
  function automatic link_wires_t replicate_train(train_msg_t message);
    link_wires_t                 wires;
    logic        [TrainBits-1:0] bits;
    bits = message;
    for (int group = 0; group < WireGroups; group++) begin
      for (int pin = 0; pin < group_width(group) + SparesPerGrp; pin++) begin
        wires[group_wire_base(group)+pin] = bits[pin%TrainBits];
      end
    end
    return wires;
  endfunction

  // Bitwise majority over the copies on wires 0-31 and 32-63 of each data
  // group and 0-31 of the sideband group
  function automatic train_msg_t vote_train(link_wires_t wires);
    logic [TrainBits-1:0] bits;
    int                   ones;
    for (int position = 0; position < TrainBits; position++) begin
      ones = 0;
      for (int group = 0; group < DataGroups; group++) begin
        ones += int'(wires[group_wire_base(group)+position]);
        ones += int'(wires[group_wire_base(group)+TrainBits+position]);
      end
      ones += int'(wires[group_wire_base(DataGroups)+position]);
      bits[position] = (ones > CopyCount / 2);
    end
    return train_msg_t'(bits);
  endfunction

  function automatic logic train_ok(train_msg_t message);
    return (message.check == ~{message.phase, message.value}) &&
        (message.kind >= CTRL_TRAIN_PATTERN) && (message.kind <= CTRL_TRAIN_DONE);
  endfunction

  function automatic train_msg_t make_train(ctrl_kind_e kind, logic [PhaseBits-1:0] phase,
                                            logic [7:0] value);
    train_msg_t message;
    message.kind  = kind;
    message.phase = phase;
    message.value = value;
    message.check = ~{phase, value};
    return message;
  endfunction

  // Read distance in 1/64 cycle for a phase code
  function automatic logic [DistanceBits-1:0] read_distance(logic [PhaseBits-1:0] phase);
    logic [PhaseBits-1:0] write_offset;
    write_offset = phase + 6'd32;
    return (write_offset <= 6'd56) ? 8'd128 - {2'b00, write_offset} :
        8'd192 - {2'b00, write_offset};
  endfunction

endpackage
