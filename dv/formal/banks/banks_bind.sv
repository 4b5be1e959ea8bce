// Binds the bank and epoch properties into lny_time and lny_switch_regs

bind lny_time time_check u_time_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .reg_req_i    (reg_req_i),
    .reg_rsp_o    (reg_rsp_o),
    .time_q       (time_q),
    .any_load     (any_load),
    .epoch_q      (epoch_q),
    .commit_o     (commit_o),
    .armed_q      (armed_q),
    .locked_q     (locked_q),
    .commit_time_q(u_regs.commit_time_q),
    .commit_last  (commit_last),
    .time_low_q   (time_low_q),
    .low_full_q   (low_full_q)
);

bind lny_switch_regs switch_regs_check #(
    .TurnBits(TurnBits)
) u_switch_regs_check (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .bank_live_i       (bank_live_i),
    .table_write_o     (table_write_o),
    .table_write_bank_o(table_write_bank_o),
    .turn_request_q    (turn_request_q),
    .turn_response_q   (turn_response_q)
);
