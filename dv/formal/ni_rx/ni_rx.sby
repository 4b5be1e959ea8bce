[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LNY_BUILD_SMALL --top ni_rx_top lny_pkg.sv lny_rr_arb.sv lny_ni_rx.sv ni_rx_check.sv ni_rx_bind.sv ni_rx_top.sv
prep -top ni_rx_top

[files]
rtl/lny_pkg.sv
rtl/lny_rr_arb.sv
rtl/lny_ni_rx.sv
dv/formal/ni_rx/ni_rx_check.sv
dv/formal/ni_rx/ni_rx_bind.sv
dv/formal/ni_rx/ni_rx_top.sv
