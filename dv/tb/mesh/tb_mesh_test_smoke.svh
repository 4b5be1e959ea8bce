// Traffic without refused requests

class mesh_test_smoke extends mesh_test;
  virtual function void configure();
    txns_per_tile = 40;
    error_permille = 0;
  endfunction
endclass
