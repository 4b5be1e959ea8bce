// Bit flips on every live link, hidden by replay

class mesh_test_flips extends mesh_test;
  virtual function void configure();
    flip_interval = 400;
  endfunction
endclass
