// Failure count shared by the testbench checkers

package ni_tb_status_pkg;
  int     failures = 0;
  longint now = 0;

  function automatic void note_failure();
    failures++;
  endfunction
endpackage
