[options]
mode bmc
depth 12
timeout 900

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D LNY_BUILD_SMALL --top link_tx_top lny_pkg.sv lny_fifo.sv lny_rr_arb.sv lny_crc16.sv lny_link_pkg.sv lny_link_tx.sv link_tx_check.sv link_tx_bind.sv link_tx_top.sv
prep -top link_tx_top

[files]
rtl/lny_pkg.sv
rtl/lny_fifo.sv
rtl/lny_rr_arb.sv
rtl/lny_crc16.sv
rtl/lny_link_pkg.sv
rtl/lny_link_tx.sv
dv/formal/link_tx/link_tx_check.sv
dv/formal/link_tx/link_tx_bind.sv
dv/formal/link_tx/link_tx_top.sv
