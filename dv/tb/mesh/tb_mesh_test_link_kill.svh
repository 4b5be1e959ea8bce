// A live link killed under traffic

class mesh_test_link_kill extends mesh_test;
  virtual function void configure();
    kill_tile = -2;
    timeout_cycles = 6000;
  endfunction
endclass
