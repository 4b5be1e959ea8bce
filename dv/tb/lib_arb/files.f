dv/tb/lib_arb/arb_checker.sv
dv/tb/lib_arb/tb_lib_arb.sv
