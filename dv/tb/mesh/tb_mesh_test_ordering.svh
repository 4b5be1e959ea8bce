// One AXI ID for every request, so each core's responses come back in
// request order and every two writes of a core to one tile are ordered

class mesh_test_ordering extends mesh_test;
  virtual function void configure();
    id_count = 1;
  endfunction
endclass
