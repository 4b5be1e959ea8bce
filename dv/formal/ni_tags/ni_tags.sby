[options]
mode bmc
depth 11
timeout 900

[engines]
abc bmc3

[script]
read_slang -D FORMAL --top ni_tags_top lny_pkg.sv lny_fifo.sv lny_ram.sv lny_ni_tags.sv fifo_check.sv fifo_bind.sv ni_tags_check.sv ni_tags_bind.sv ni_tags_top.sv
prep -top ni_tags_top

[files]
rtl/lny_pkg.sv
rtl/lny_fifo.sv
rtl/lny_ram.sv
rtl/lny_ni_tags.sv
dv/formal/fifo/fifo_check.sv
dv/formal/fifo/fifo_bind.sv
dv/formal/ni_tags/ni_tags_check.sv
dv/formal/ni_tags/ni_tags_bind.sv
dv/formal/ni_tags/ni_tags_top.sv
