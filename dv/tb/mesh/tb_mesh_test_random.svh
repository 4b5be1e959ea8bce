// The full traffic mix with backpressure on every AXI channel

class mesh_test_random extends mesh_test;
endclass
