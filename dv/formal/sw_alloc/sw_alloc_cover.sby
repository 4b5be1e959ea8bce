[options]
mode cover
depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LNY_BUILD_SMALL --top sw_alloc_top lny_pkg.sv lny_rr_arb.sv lny_sw_alloc.sv rr_arb_check.sv rr_arb_bind.sv sw_alloc_check.sv sw_alloc_bind.sv sw_alloc_top.sv
prep -top sw_alloc_top

[files]
rtl/lny_pkg.sv
rtl/lny_rr_arb.sv
rtl/lny_sw_alloc.sv
dv/formal/rr_arb/rr_arb_check.sv
dv/formal/rr_arb/rr_arb_bind.sv
dv/formal/sw_alloc/sw_alloc_check.sv
dv/formal/sw_alloc/sw_alloc_bind.sv
dv/formal/sw_alloc/sw_alloc_top.sv
