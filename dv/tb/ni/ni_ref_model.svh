// AXI memory semantics of the whole mesh, evaluated in issue order. Writes
// and atomics are ordered only within one source, AWID and destination tile
// (a pair below), and reads are ordered against no write, so a byte that
// two open transactions outside one pair could both touch is left unchecked.

class ni_ref_model;
  byte unsigned memory[axi_addr_t];
  int           writer[axi_addr_t];
  bit           unknown[axi_addr_t];
  tile_xy_t     mesh_max;

  // Transactions pushed and not yet complete, and the writers of each byte
  ni_txn        open_txns[int];
  int           writers[axi_addr_t][$];
  int           races;

  function new(tile_xy_t mesh_max_value);
    mesh_max = mesh_max_value;
  endfunction

  // Address map
  static function tile_xy_t tile_of(axi_addr_t address);
    tile_xy_t tile;
    tile.x = address[OffsetBits+:CoordBits];
    tile.y = address[OffsetBits+CoordBits+:CoordBits];
    return tile;
  endfunction

  static function axi_addr_t make_address(tile_xy_t tile, logic [OffsetBits-1:0] offset);
    axi_addr_t address;
    address = '0;
    address[OffsetBits-1:0] = offset;
    address[OffsetBits+:CoordBits] = tile.x;
    address[OffsetBits+CoordBits+:CoordBits] = tile.y;
    return address;
  endfunction

  function bit in_mesh(axi_addr_t address);
    tile_xy_t tile;
    tile = tile_of(address);
    if (AddrBits > OffsetBits + 2 * CoordBits && address[AddrBits-1:OffsetBits+2*CoordBits] != '0)
      return 1'b0;
    return tile.x <= mesh_max.x && tile.y <= mesh_max.y;
  endfunction

  // SRAM contents before any write, shared with the SRAM models
  static function byte unsigned initial_byte(tile_xy_t tile, logic [OffsetBits-1:0] offset);
    logic [31:0] hash;
    hash = {tile, offset} * 32'h9E3779B1;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'h85EBCA77;
    return hash[23:16];
  endfunction

  function byte unsigned read_byte(axi_addr_t address, output bit known);
    known = !unknown.exists(address);
    if (memory.exists(address)) return memory[address];
    return initial_byte(tile_of(address), address[OffsetBits-1:0]);
  endfunction

  function void write_byte(axi_addr_t address, byte unsigned value, int serial);
    memory[address] = value;
    writer[address] = serial;
    if (unknown.exists(address)) unknown.delete(address);
  endfunction

  // Open transactions
  function bit is_open(int serial);
    return open_txns.exists(serial) && !open_txns[serial].complete;
  endfunction

  function void retire(ni_txn txn);
    if (open_txns.exists(txn.serial)) open_txns.delete(txn.serial);
  endfunction

  function void prune();
    int serials[$];
    foreach (open_txns[serial]) if (open_txns[serial].complete) serials.push_back(serial);
    foreach (serials[i]) open_txns.delete(serials[i]);
  endfunction

  static function bit same_pair(ni_txn first, ni_txn second);
    return first.core == second.core && first.id == second.id &&
        tile_of(first.addr) == tile_of(second.addr);
  endfunction

  // Open writers of a byte, and whether one of them is outside a pair
  function bit open_writer(axi_addr_t address, ni_txn txn, bit any_pair);
    int kept[$];
    bit found = 1'b0;
    if (!writers.exists(address)) return 1'b0;
    foreach (writers[address][i]) begin
      int serial = writers[address][i];
      if (!is_open(serial)) continue;
      kept.push_back(serial);
      if (serial != txn.serial && (any_pair || !same_pair(open_txns[serial], txn))) found = 1'b1;
    end
    writers[address] = kept;
    return found;
  endfunction

  // A write of txn to a byte, unknown when an open write of another pair
  // may land after it
  function void write_ordered(axi_addr_t address, byte unsigned value, ni_txn txn);
    bit raced = open_writer(address, txn, 1'b0);
    write_byte(address, value, txn.serial);
    writers[address].push_back(txn.serial);
    if (raced) begin
      unknown[address] = 1'b1;
      races++;
    end
  endfunction

  function void first_last(ni_txn txn, output axi_addr_t first, output axi_addr_t last);
    if (txn.kind == TXN_ATOMIC) begin
      first = txn.addr & ~axi_addr_t'(7);
      last  = first + 7;
    end else begin
      first = txn.addr;
      last  = txn.addr + axi_addr_t'(txn.beats() * StrbBits - 1);
    end
  endfunction

  // Open reads and atomics of another pair that cover bytes a write now
  // changes may return either value there
  function void loosen_readers(ni_txn txn);
    axi_addr_t low;
    axi_addr_t high;
    first_last(txn, low, high);
    foreach (open_txns[serial]) begin
      ni_txn     other = open_txns[serial];
      axi_addr_t other_low;
      axi_addr_t other_high;
      if (other == txn || other.complete || !other.has_r()) continue;
      if (other.kind == TXN_ATOMIC && same_pair(other, txn)) continue;
      first_last(other, other_low, other_high);
      if (other_high < low || other_low > high) continue;
      for (int beat = 0; beat < other.expect_mask.size(); beat++)
      for (int lane = 0; lane < StrbBits; lane++) begin
        axi_addr_t address;
        if (other.kind == TXN_ATOMIC) begin
          if (lane >= 8) break;
          address = other_low + axi_addr_t'(lane);
        end else address = ni_txn::beat_address(other.addr, beat) + axi_addr_t'(lane);
        if (address >= low && address <= high && txn_writes(txn, address))
          other.expect_mask[beat][8*lane+:8] = 8'h00;
      end
    end
  endfunction

  function bit txn_writes(ni_txn txn, axi_addr_t address);
    axi_addr_t low;
    axi_addr_t high;
    int        beat;
    first_last(txn, low, high);
    if (address < low || address > high) return 1'b0;
    if (txn.kind == TXN_ATOMIC) return 1'b1;
    beat = int'((address - txn.addr) / StrbBits);
    return txn.strb[beat][int'((address - txn.addr) % StrbBits)];
  endfunction

  function logic [63:0] read_word(axi_addr_t address, output bit known);
    logic [63:0] value;
    bit          byte_known;
    known = 1'b1;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = read_byte(address + axi_addr_t'(i), byte_known);
      known &= byte_known;
    end
    return value;
  endfunction

  // Transactions the NI answers itself
  function axi_resp_e local_error(ni_txn txn);
    if (!in_mesh(txn.addr)) return RESP_DECERR;
    if (txn.len > MaxBurst - 1 || txn.size != SizeFull || txn.burst != BurstIncr) return RESP_SLVERR;
    if (txn.kind == TXN_ATOMIC && (txn.len != 0 || txn.user == 2'd3)) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function int r_beats(ni_txn txn);
    return txn.kind == TXN_ATOMIC ? 1 : txn.beats();
  endfunction

  // Expected response of a transaction, and its effect on memory
  function void apply(ni_txn txn);
    prune();
    txn.expect_data.delete();
    txn.expect_mask.delete();
    txn.expect_resp = local_error(txn);
    if (txn.expect_resp != RESP_OKAY) begin
      if (txn.has_r())
        for (int beat = 0; beat < r_beats(txn); beat++) begin
          txn.expect_data.push_back('0);
          txn.expect_mask.push_back('1);
        end
      return;
    end
    open_txns[txn.serial] = txn;
    if (txn.kind != TXN_READ) loosen_readers(txn);
    case (txn.kind)
      TXN_READ:   apply_read(txn);
      TXN_WRITE:  apply_write(txn);
      TXN_ATOMIC: apply_atomic(txn);
      default:    ;
    endcase
    if (txn.forced_resp != RESP_OKAY) txn.expect_error(txn.forced_resp);
  endfunction

  function void apply_read(ni_txn txn);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      axi_addr_t base = ni_txn::beat_address(txn.addr, beat);
      data_t     value;
      data_t     mask;
      for (int lane = 0; lane < StrbBits; lane++) begin
        bit known;
        value[8*lane+:8] = read_byte(base + axi_addr_t'(lane), known);
        if (open_writer(base + axi_addr_t'(lane), txn, 1'b1)) known = 1'b0;
        mask[8*lane+:8]  = known ? 8'hFF : 8'h00;
      end
      txn.expect_data.push_back(value);
      txn.expect_mask.push_back(mask);
    end
  endfunction

  function void apply_write(ni_txn txn);
    for (int beat = 0; beat < txn.beats(); beat++) begin
      axi_addr_t base = ni_txn::beat_address(txn.addr, beat);
      for (int lane = 0; lane < StrbBits; lane++)
      if (txn.strb[beat][lane])
        write_ordered(base + axi_addr_t'(lane), txn.data[beat][8*lane+:8], txn);
    end
  endfunction

  // The old value of the word at addr & ~7 returns in RDATA[63:0]
  function void apply_atomic(ni_txn txn);
    axi_addr_t   word_address;
    logic [63:0] old_value;
    logic [63:0] new_value;
    bit          known;
    data_t       value;
    data_t       mask;
    word_address = txn.addr & ~axi_addr_t'(7);
    old_value = read_word(word_address, known);
    for (int i = 0; i < 8; i++) if (open_writer(word_address + axi_addr_t'(i), txn, 1'b0)) known = 1'b0;
    if (txn.op == ATOMIC_CAS) new_value = (old_value == txn.compare) ? txn.operand : old_value;
    else new_value = old_value + txn.operand;
    for (int i = 0; i < 8; i++) write_ordered(word_address + axi_addr_t'(i), new_value[8*i+:8], txn);
    if (!known) for (int i = 0; i < 8; i++) unknown[word_address+axi_addr_t'(i)] = 1'b1;
    value = '0;
    mask = '1;
    value[63:0] = old_value;
    if (!known) mask[63:0] = '0;
    txn.expect_data.push_back(value);
    txn.expect_mask.push_back(mask);
  endfunction

  // A write or atomic that ended in error may or may not have been
  // performed, so its bytes become unknown unless a later write owns them.
  function void forget(ni_txn txn);
    int count;
    if (txn.kind == TXN_READ || local_error(txn) != RESP_OKAY) return;
    count = txn.kind == TXN_ATOMIC ? 1 : txn.beats();
    for (int beat = 0; beat < count; beat++) begin
      axi_addr_t base = ni_txn::beat_address(txn.kind == TXN_ATOMIC ?
                                             txn.addr & ~axi_addr_t'(StrbBits - 1) : txn.addr, beat);
      for (int lane = 0; lane < StrbBits; lane++) begin
        axi_addr_t address = base + axi_addr_t'(lane);
        if (writer.exists(address) && writer[address] == txn.serial) unknown[address] = 1'b1;
      end
    end
  endfunction

  // Compare with an SRAM model over a range of one tile
  function int compare_sram(ni_axi_sram sram, logic [OffsetBits-1:0] first, int bytes);
    int mismatches = 0;
    for (int i = 0; i < bytes; i++) begin
      axi_addr_t address = make_address(sram.tile, first + OffsetBits'(i));
      bit        known;
      byte unsigned expected = read_byte(address, known);
      if (known && sram.peek(first + OffsetBits'(i)) != expected) begin
        if (mismatches < 8)
          $error("%s: byte %h holds %h, model %h", sram.name, address,
                 sram.peek(first + OffsetBits'(i)), expected);
        mismatches++;
      end
    end
    return mismatches;
  endfunction
endclass
