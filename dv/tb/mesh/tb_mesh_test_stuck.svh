// Stuck wires, repaired at training

class mesh_test_stuck extends mesh_test;
  virtual function void configure();
    stuck_permille = 300;
    hop_check = 0;
  endfunction
endclass
