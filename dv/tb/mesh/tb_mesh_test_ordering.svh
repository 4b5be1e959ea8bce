// One AXI ID, so every read and write of a core is ordered

class mesh_test_ordering extends mesh_test;
  virtual function void configure();
    id_count = 1;
  endfunction
endclass
