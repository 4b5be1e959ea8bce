// AXI memory semantics of the whole mesh, evaluated in issue order

class ni_ref_model;
  byte unsigned memory[axi_addr_t];
  int           writer[axi_addr_t];
  bit           unknown[axi_addr_t];
  tile_xy_t     mesh_max;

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

  function void write_word(axi_addr_t address, logic [63:0] value, int serial);
    for (int i = 0; i < 8; i++) write_byte(address + axi_addr_t'(i), value[8*i+:8], serial);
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
        write_byte(base + axi_addr_t'(lane), txn.data[beat][8*lane+:8], txn.serial);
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
    if (txn.op == ATOMIC_CAS) new_value = (old_value == txn.compare) ? txn.operand : old_value;
    else new_value = old_value + txn.operand;
    if (known) write_word(word_address, new_value, txn.serial);
    else
      for (int i = 0; i < 8; i++) begin
        unknown[word_address+axi_addr_t'(i)] = 1'b1;
        writer[word_address+axi_addr_t'(i)]  = txn.serial;
      end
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
