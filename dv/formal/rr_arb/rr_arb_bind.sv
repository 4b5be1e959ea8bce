// Binds the arbiter properties into every lny_rr_arb

bind lny_rr_arb rr_arb_check #(
    .Count            (Count),
    .RegisteredAdvance(RegisteredAdvance)
) u_rr_arb_check (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .request_i     (request_i),
    .priority_i    (priority_i),
    .advance_i     (advance_i),
    .grant_o       (grant_o),
    .granted_o     (granted_o),
    .pointer_mask_q(pointer_mask_q)
);
