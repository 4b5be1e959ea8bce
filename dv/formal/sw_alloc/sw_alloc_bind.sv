// Binds the switch allocator properties into every lny_sw_alloc

bind lny_sw_alloc sw_alloc_check u_sw_alloc_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .request_i   (request_i),
    .out_open_i  (out_open_i),
    .in_block_i  (in_block_i),
    .drop_i      (drop_i),
    .port_i      (port_i),
    .pick_valid_o(pick_valid_o),
    .pick_o      (pick_o),
    .success_o   (success_o),
    .output_grant(output_grant)
);
