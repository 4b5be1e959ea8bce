[options]
mode bmc
depth 5
timeout 600

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D LNY_BUILD_SMALL --top alloc_top lny_pkg.sv lny_rr_arb.sv lny_sw_alloc.sv lny_alloc.sv sw_alloc_check.sv sw_alloc_bind.sv alloc_check.sv alloc_bind.sv alloc_top.sv
prep -top alloc_top

[files]
rtl/lny_pkg.sv
rtl/lny_rr_arb.sv
rtl/lny_sw_alloc.sv
rtl/lny_alloc.sv
dv/formal/sw_alloc/sw_alloc_check.sv
dv/formal/sw_alloc/sw_alloc_bind.sv
dv/formal/alloc/alloc_check.sv
dv/formal/alloc/alloc_bind.sv
dv/formal/alloc/alloc_top.sv
