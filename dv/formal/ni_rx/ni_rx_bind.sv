// Binds the reorder buffer write properties into every lny_ni_rx

bind lny_ni_rx ni_rx_check #(
    .Tags     (Tags),
    .RspVcs   (RspVcs),
    .StateBits($bits(vc_state_t))
) u_ni_rx_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .flit_i        (flit_i),
    .pop_o         (pop_o),
    .read_waiting_i(read_waiting_i),
    .read_gen_i    (read_gen_i),
    .rob_write_o   (rob_write_o),
    .rob_address_o (rob_address_o),
    .rob_data_o    (rob_data_o),
    .stage_valid_q (stage_valid_q),
    .stage_grant_q (stage_grant_q),
    .stage_head_q  (stage_flit_q.head),
    .stage_tail_q  (stage_flit_q.tail),
    .stage_data_q  (stage_flit_q.data),
    .state_q       (state_q),
    .stage_state_q (stage_state_q),
    .lookup_tag_q  (lookup_tag_q),
    .lookup_gen_q  (lookup_gen_q),
    .lookup_read_q (lookup_read_q)
);
