// TRST_N pulsed under traffic

class mesh_test_tap_reset extends mesh_test;
  virtual function void configure();
    tap_reset_pulse = 1;
  endfunction
endclass
