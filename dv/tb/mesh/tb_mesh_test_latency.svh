// Every link retrained to L = 4

class mesh_test_latency extends mesh_test;
  virtual function void configure();
    link_latency = 4;
  endfunction
endclass
