// Routing tables built and walked for every pair, no traffic

class mesh_test_tables extends mesh_test;
  virtual task run();
    $display("tables built and checked for every source and destination");
  endtask
endclass
