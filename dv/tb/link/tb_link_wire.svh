// Faults on one direction's wires: bit flips, stuck wires and a dead link

class tb_link_wire;

  link_wires_t stuck_low;
  link_wires_t stuck_high;
  int          flip_per_million;
  int          flips;
  bit          killed;

  function new();
    clear();
  endfunction

  function void clear();
    stuck_low        = '0;
    stuck_high       = '0;
    flip_per_million = 0;
    killed           = 1'b0;
  endfunction

  function bit faulty();
    return killed || flip_per_million != 0 || stuck_low != '0 || stuck_high != '0;
  endfunction

  // Wires of group g, the sideband group last, spares on top
  static function int group_base(int group);
    return group * (SpareGroup + SparesPerGrp);
  endfunction

  static function int group_size(int group);
    return (group == WireGroups - 1 ? SidebandBits : SpareGroup) + SparesPerGrp;
  endfunction

  function void stick(int position, bit value);
    if (value) stuck_high[position] = 1'b1;
    else stuck_low[position] = 1'b1;
  endfunction

  // Stick count distinct wires of a group, at random values and places
  function void stick_in_group(int group, int count);
    int chosen[$];
    while (chosen.size() < count) begin
      int position;
      position = $urandom_range(group_size(group) - 1);
      if (!(position inside {chosen})) chosen.push_back(position);
    end
    foreach (chosen[i]) stick(group_base(group) + chosen[i], 1'($urandom_range(1)));
  endfunction

  // Positions of stuck wires within a group, lowest first
  function void dead_in_group(int group, ref int positions[$]);
    positions.delete();
    for (int position = 0; position < group_size(group); position++) begin
      int wire_index;
      wire_index = group_base(group) + position;
      if (stuck_low[wire_index] || stuck_high[wire_index]) positions.push_back(position);
    end
  endfunction

  function void kill();
    killed    = 1'b1;
    stuck_low = '1;
    stuck_high = '0;
  endfunction

  // Flip mask of one launched word
  function link_wires_t flip_mask();
    link_wires_t mask;
    mask = '0;
    if (flip_per_million != 0 && $urandom_range(999_999) < flip_per_million) begin
      mask[$urandom_range(WireCount - 1)] = 1'b1;
      if ($urandom_range(3) == 0) mask[$urandom_range(WireCount - 1)] = 1'b1;
      flips++;
    end
    return mask;
  endfunction

  function link_wires_t apply(link_wires_t wires);
    return (wires & ~stuck_low) | stuck_high;
  endfunction

endclass
