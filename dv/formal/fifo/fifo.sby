[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top fifo_top lny_fifo.sv fifo_check.sv fifo_bind.sv fifo_top.sv
prep -top fifo_top

[files]
rtl/lny_fifo.sv
dv/formal/fifo/fifo_check.sv
dv/formal/fifo/fifo_bind.sv
dv/formal/fifo/fifo_top.sv
