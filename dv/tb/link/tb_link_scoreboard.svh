// Error count, the observations a test needs, and the final verdict

class tb_link_scoreboard;

  int    errors;
  int    error_limit;
  string needed[$];
  int    needed_count[string];

  function new();
    errors      = 0;
    error_limit = 20;
  endfunction

  function void fail(string message);
    errors++;
    if (errors <= error_limit) $error("%s", message);
    if (errors == error_limit) $display("tb_link: further errors are counted, not printed");
  endfunction

  // A test names what it must see, so a check that never ran cannot pass
  function void need(string what);
    if (!needed_count.exists(what)) begin
      needed.push_back(what);
      needed_count[what] = 0;
    end
  endfunction

  function void saw(string what);
    if (needed_count.exists(what)) needed_count[what]++;
    else needed_count[what] = 1;
  endfunction

  function int seen(string what);
    return needed_count.exists(what) ? needed_count[what] : 0;
  endfunction

  function bit report();
    foreach (needed[i]) begin
      if (needed_count[needed[i]] == 0) fail($sformatf("never observed: %s", needed[i]));
    end
    return errors == 0;
  endfunction

endclass
