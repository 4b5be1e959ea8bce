// Binds the credit and VC ownership properties into every lny_alloc

bind lny_alloc alloc_check u_alloc_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reservation_i(reservation_i),
    .shared_size_i(shared_size_i),
    .send_q       (send_q),
    .take_q       (take_q),
    .target_q     (target_q),
    .ending_q     (ending_q),
    .occupied_q   (occupied_q),
    .shared_q     (shared_q),
    .ready_q      (ready_q),
    .credit_q     (credit_q),
    .below_q      (below_q),
    .shared_ok_q  (shared_ok_q),
    .busy_q       (busy_q)
);
