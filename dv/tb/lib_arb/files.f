dv/formal/rr_arb/rr_arb_check.sv
dv/formal/rr_arb/rr_arb_bind.sv
dv/tb/lib_arb/arb_checker.sv
dv/tb/lib_arb/tb_lib_arb.sv
