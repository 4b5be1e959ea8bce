// Reference arithmetic of the time base and the commit

package tb_time_model;

  import lny_pkg::*;

  typedef longint unsigned time_t;

  // Phase in the root's window
  typedef struct {
    int wrap;
    int phase;
  } placement_t;

  function automatic placement_t place(int sender_phase, int offset, int cut);
    placement_t result;
    int delta;
    int reach;
    delta = ((offset % 256) + 256) % 256;
    reach = sender_phase + delta;
    result.wrap = (reach >= cut) ? 1 : 0;
    result.phase = reach - 256 * result.wrap;
    return result;
  endfunction

  // Our time in the arrival cycle
  function automatic time_t arrival_time(time_t launch, int latency, int wrap, int step);
    return launch + time_t'(latency + wrap + step);
  endfunction

  function automatic bit newer(int candidate, int current);
    int ahead;
    ahead = (candidate - current + 256) % 256;
    return ahead >= 1 && ahead <= 127;
  endfunction

  function automatic logic [1:0] pad_request(longint measured);
    if (measured > 0) return 2'b10;
    if (measured < 0) return 2'b01;
    return 2'b00;
  endfunction

  // Drain and release of the old bank
  class commit_model;
    bit    epoch;
    bit    locked;
    bit    armed;
    bit    draining;
    bit    released;
    time_t commit_time;
    time_t drain;
    time_t commit_cycle;
    int    heads[2];
    int    arrived_now[2];

    function new();
      epoch    = 0;
      locked   = 0;
      armed    = 0;
      draining = 0;
      released = 0;
      heads    = '{0, 0};
      drain    = 'h20000;
    endfunction

    function void arm(time_t at);
      armed       = 1;
      locked      = 1;
      commit_time = at;
    endfunction

    // Called once per cycle with the time shown in that cycle and the head
    // events of that cycle. Returns the state for the next cycle.
    function void step(time_t now, int arrive[2], int depart[2]);
      bit release_now;
      release_now = draining && (now + 1 >= commit_cycle + drain) &&
          heads[!epoch] == 0 && arrive[!epoch] == 0;
      for (int e = 0; e < 2; e++) heads[e] += arrive[e] - depart[e];
      if (armed && now + 1 == commit_time) begin
        epoch        = !epoch;
        armed        = 0;
        draining     = 1;
        released     = 0;
        commit_cycle = commit_time;
      end else if (release_now) begin
        draining = 0;
        released = 1;
      end
    endfunction

    function logic [1:0] live();
      logic [1:0] result;
      result = '0;
      result[epoch] = locked;
      result[!epoch] = armed || draining;
      return result;
    endfunction

    function logic [1:0] released_banks();
      logic [1:0] result;
      result = '0;
      result[!epoch] = released;
      return result;
    endfunction
  endclass

endpackage
