// Register map and target behaviour shared by the cfg_apb testbench parts

package cfg_apb_pkg;

  import lny_pkg::*;

  localparam int TargetGlobal = 100;
  localparam int TargetNone = 101;
  localparam int TargetCount = 102;

  // Block decode from the register map table
  function automatic int expected_target(int addr);
    if (addr < 'h0100) return TargetGlobal;
    if (addr < 'h0200) return (addr - 'h0100) / 64;
    if (addr < 'h0300) return RegTargetSwitch;
    if (addr < 'h0400) return RegTargetNi;
    if (addr < 'h0600) return RegTargetTime;
    if (addr < 'h0800) return RegTargetSlot;
    if (addr < 'h1000) return TargetCount;
    if (addr < 'h2000) return RegTargetSwitch;
    if (addr < 'h4000) return RegTargetSlot;
    return TargetNone;
  endfunction

  // Counter words: flits per port and class, link counters, drops,
  // timeouts, demotions and COUNT_CLEAR
  function automatic logic counter_mapped(int addr);
    int offset = addr - 'h0800;
    if (offset < 'h14) return (offset % 4) != 3;
    return offset >= 'h20 && (offset <= 'h2E || offset == 'h30);
  endfunction

  // Target models: word offsets that select a behaviour
  function automatic logic target_hangs(int addr);
    return (addr % 64) == 'h3F;
  endfunction

  // Hangs, or answers one cycle after the time-out
  function automatic logic expect_timeout(int addr);
    return target_hangs(addr) || (addr % 64) == 'h3C;
  endfunction

  function automatic logic target_errors(int addr);
    return (addr % 16) == 'hE;
  endfunction

  // Latency of 'h3D is the longest that still answers in time
  function automatic int target_latency(int addr, int random_latency);
    if ((addr % 64) == 'h3D) return 63;
    if ((addr % 64) == 'h3C) return 64;
    return random_latency;
  endfunction

  function automatic int draw_latency();
    if ($urandom_range(19) == 0) return $urandom_range(62, 20);
    return $urandom_range(4);
  endfunction

  function automatic logic [31:0] target_default(int addr);
    return 32'(addr) * 32'h9E37_79B9 ^ 32'h5A5A_0000;
  endfunction

endpackage
