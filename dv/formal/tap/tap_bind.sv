// Binds the TAP controller properties into every lny_cfg_tap

bind lny_cfg_tap tap_check u_tap_check (
    .tck_i     (tck_i),
    .trst_ni   (trst_ni),
    .tms_i     (tms_i),
    .state_q   (state_q),
    .ir_shift_q(ir_shift_q),
    .ir_q      (ir_q)
);
