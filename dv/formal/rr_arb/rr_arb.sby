[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top rr_arb_top lny_rr_arb.sv rr_arb_check.sv rr_arb_bind.sv rr_arb_top.sv
prep -top rr_arb_top

[files]
rtl/lny_rr_arb.sv
dv/formal/rr_arb/rr_arb_check.sv
dv/formal/rr_arb/rr_arb_bind.sv
dv/formal/rr_arb/rr_arb_top.sv
