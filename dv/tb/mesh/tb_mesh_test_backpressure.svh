// Long SRAM latency and heavy stalls on both AXI ports

class mesh_test_backpressure extends mesh_test;
  virtual function void configure();
    sram_stall_permille = 600;
    core_stall_permille = 500;
    sram_latency = 60;
  endfunction
endclass
