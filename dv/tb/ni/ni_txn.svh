// One AXI transaction at the core port, with what the model expects back

typedef enum int {
  TXN_READ,
  TXN_WRITE,
  TXN_ATOMIC
} txn_kind_e;

class ni_txn;
  static int next_serial = 0;

  int          serial;
  int          core;
  txn_kind_e   kind;
  axi_id_t     id;
  axi_addr_t   addr;
  int          len;
  data_t       data[$];
  strb_t       strb[$];
  atomic_e     op;
  logic [1:0]  user;
  logic [2:0]  size;
  logic [1:0]  burst;
  logic [63:0] operand;
  logic [63:0] compare;

  // Expected response, filled by the reference model
  data_t       expect_data[$];
  data_t       expect_mask[$];
  axi_resp_e   expect_resp;
  axi_resp_e   forced_resp;
  bit          allow_slverr;
  bit          allow_okay;

  // Progress at the port
  longint      push_cycle;
  longint      request_cycle;
  issue_t      request_time;
  logic        request_epoch;
  longint      data_cycle;
  longint      done_cycle;
  int          beats_seen;
  axi_resp_e   got_resp;
  axi_resp_e   got_b_resp;
  bit          b_done;
  bit          request_done;
  bit          data_done;
  bit          complete;

  function new();
    serial = next_serial++;
    allow_okay = 1'b1;
    size = SizeFull;
    burst = BurstIncr;
    user = ATOMIC_NONE;
    forced_resp = RESP_OKAY;
    op = ATOMIC_NONE;
    operand = '0;
    compare = '0;
  endfunction

  function int beats();
    return len + 1;
  endfunction

  function bit is_write_channel();
    return kind != TXN_READ;
  endfunction

  function bit has_r();
    return kind != TXN_WRITE;
  endfunction

  function string describe();
    string name;
    case (kind)
      TXN_READ:  name = "read";
      TXN_WRITE: name = "write";
      default:   name = (op == ATOMIC_CAS) ? "cas" : "fetch-add";
    endcase
    return $sformatf("#%0d core %0d %s id %0d addr %h len %0d", serial, core, name, id, addr, len);
  endfunction

  // A response the test forces, with zero data on every beat
  function void expect_error(axi_resp_e resp);
    forced_resp = resp;
    expect_resp = resp;
    allow_okay  = 1'b0;
    foreach (expect_data[i]) begin
      expect_data[i] = '0;
      expect_mask[i] = '1;
    end
  endfunction

  // Atomic operands go in the W beat as compare (or addend) and swap
  function void set_atomic(atomic_e kind_value, logic [63:0] first, logic [63:0] swap);
    data_t word;
    kind    = TXN_ATOMIC;
    op      = kind_value;
    user    = kind_value;
    len     = 0;
    compare = first;
    operand = (kind_value == ATOMIC_CAS) ? swap : first;
    word    = '0;
    for (int chunk = 0; chunk < DataBits / 32; chunk++) word[chunk*32+:32] = $urandom();
    word[63:0]   = first;
    word[127:64] = swap;
    data.delete();
    strb.delete();
    data.push_back(word);
    strb.push_back(strb_t'($urandom()));
  endfunction

  static function axi_addr_t beat_address(axi_addr_t start, int beat);
    return start + axi_addr_t'(beat * StrbBits);
  endfunction

  function void fill_random_data(bit all_strobes);
    data.delete();
    strb.delete();
    for (int beat = 0; beat <= len; beat++) begin
      data_t word;
      strb_t mask;
      for (int chunk = 0; chunk < DataBits / 32; chunk++) word[chunk*32+:32] = $urandom();
      if (all_strobes) mask = '1;
      else for (int chunk = 0; chunk < StrbBits; chunk++) mask[chunk] = $urandom_range(0, 3) != 0;
      data.push_back(word);
      strb.push_back(mask);
    end
  endfunction
endclass
