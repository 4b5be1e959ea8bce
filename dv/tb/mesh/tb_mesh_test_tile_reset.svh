// Core reset of one tile under traffic

class mesh_test_tile_reset extends mesh_test;
  virtual function void configure();
    reset_tile = -2;
    timeout_cycles = 6000;
  endfunction
endclass
