// Random AXI traffic for one core, kept clear of races AXI leaves open

class ni_traffic;
  ni_axi_manager manager;
  ni_ref_model   model;
  tile_xy_t      targets[$];

  // Each core works in its own window of every tile
  logic [OffsetBits-1:0] window_base;
  int            window_bytes = 16384;

  int            read_weight = 45;
  int            write_weight = 40;
  int            atomic_weight = 15;
  int            decerr_rate = 0;
  int            bad_request_rate = 0;
  int            partial_strobe_rate = 30;
  int            id_count = 4;
  int            max_len = MaxBurst - 1;
  int            max_outstanding = 160;
  bit            allow_slverr;
  bit            stop;
  int            attempts_blocked;

  function new(ni_axi_manager manager_value, ni_ref_model model_value);
    manager = manager_value;
    model   = model_value;
  endfunction

  function axi_addr_t last_byte(ni_txn txn);
    if (txn.kind == TXN_ATOMIC) return (txn.addr & ~axi_addr_t'(7)) + 7;
    return txn.addr + axi_addr_t'(txn.beats() * StrbBits - 1);
  endfunction

  function axi_addr_t first_byte(ni_txn txn);
    if (txn.kind == TXN_ATOMIC) return txn.addr & ~axi_addr_t'(7);
    return txn.addr;
  endfunction

  // Overlaps whose outcome AXI leaves free are not generated
  function bit conflicts(ni_txn txn);
    axi_addr_t low = first_byte(txn);
    axi_addr_t high = last_byte(txn);
    if (model.local_error(txn) != RESP_OKAY) return 1'b0;
    foreach (manager.in_flight[i]) begin
      ni_txn other = manager.in_flight[i];
      if (other.complete || model.local_error(other) != RESP_OKAY) continue;
      if (last_byte(other) < low || first_byte(other) > high) continue;
      if (txn.kind == TXN_READ && other.kind == TXN_READ) continue;
      // An atomic's old value is fixed at push time, so it must not depend
      // on an earlier write that may still fail
      if (txn.kind != TXN_READ && other.kind != TXN_READ && txn.id == other.id &&
          !(allow_slverr && txn.kind == TXN_ATOMIC)) continue;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function ni_txn make();
    ni_txn    txn = new();
    int       pick = $urandom_range(0, read_weight + write_weight + atomic_weight - 1);
    tile_xy_t tile = targets[$urandom_range(0, targets.size() - 1)];
    logic [OffsetBits-1:0] offset;

    txn.id = axi_id_t'($urandom_range(0, id_count - 1));
    if (pick < read_weight) txn.kind = TXN_READ;
    else if (pick < read_weight + write_weight) txn.kind = TXN_WRITE;
    else txn.kind = TXN_ATOMIC;

    txn.len = $urandom_range(0, max_len);
    if ($urandom_range(0, 3) == 0) txn.len = max_len;
    offset = window_base + OffsetBits'($urandom_range(0, window_bytes / StrbBits - 1) * StrbBits);
    txn.addr = ni_ref_model::make_address(tile, offset);

    // Keep a burst inside its 4 KB page
    while ((txn.addr % 4096) + axi_addr_t'(txn.beats() * StrbBits) > 4096) txn.len--;

    if (txn.kind == TXN_ATOMIC) begin
      txn.addr += axi_addr_t'($urandom_range(0, StrbBits / 8 - 1) * 8 + $urandom_range(0, 7));
      if ($urandom_range(0, 1)) txn.set_atomic(ATOMIC_FETCH_ADD, {$urandom(), $urandom()}, '0);
      else begin
        logic [63:0] compare;
        bit          known;
        compare = model.read_word(txn.addr & ~axi_addr_t'(7), known);
        if ($urandom_range(0, 2) == 0) compare ^= 64'(1) << $urandom_range(0, 63);
        txn.set_atomic(ATOMIC_CAS, compare, {$urandom(), $urandom()});
      end
    end else if (txn.kind == TXN_WRITE) begin
      txn.fill_random_data($urandom_range(0, 99) >= partial_strobe_rate);
    end

    // Requests the NI must answer itself
    if ($urandom_range(0, 99) < decerr_rate) begin
      case ($urandom_range(0, 2))
        0: txn.addr[OffsetBits+:CoordBits] = model.mesh_max.x + 1'b1;
        1: txn.addr[OffsetBits+CoordBits+:CoordBits] = model.mesh_max.y + 1'b1;
        default: txn.addr[AddrBits-1] = 1'b1;
      endcase
    end else if ($urandom_range(0, 99) < bad_request_rate) begin
      case ($urandom_range(0, 3))
        0: txn.size = SizeFull - 3'd1;
        1: txn.burst = 2'($urandom_range(0, 1) * 2);
        2: if (txn.kind == TXN_ATOMIC) txn.user = 2'd3;
           else txn.len = $urandom_range(MaxBurst, 31);
        default: if (txn.kind == TXN_ATOMIC) txn.len = $urandom_range(1, 3);
      endcase
      if (txn.kind == TXN_ATOMIC && txn.len != 0) begin
        data_t first = txn.data[0];
        txn.fill_random_data(1'b1);
        txn.data[0] = first;
      end
      if (txn.kind == TXN_WRITE && txn.data.size() != txn.beats()) txn.fill_random_data(1'b1);
    end
    return txn;
  endfunction

  // Push count transactions, waiting for room as needed
  task run(int count);
    int pushed = 0;
    stop = 1'b0;
    while (pushed < count && !stop) begin
      ni_txn txn;
      if (manager.open_count() >= max_outstanding) begin
        @(posedge manager.vif.clk_i);
        continue;
      end
      txn = make();
      if (conflicts(txn)) begin
        attempts_blocked++;
        @(posedge manager.vif.clk_i);
        continue;
      end
      manager.push(txn);
      if (model.local_error(txn) == RESP_OKAY) txn.allow_slverr = allow_slverr;
      pushed++;
      if ($urandom_range(0, 3) == 0) @(posedge manager.vif.clk_i);
    end
  endtask
endclass
