[options]
mode cover
depth 5
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LNY_BUILD_SMALL --top in_buffer_top lny_pkg.sv lny_ram.sv lny_in_buffer.sv in_buffer_check.sv in_buffer_bind.sv in_buffer_top.sv
prep -top in_buffer_top

[files]
rtl/lny_pkg.sv
rtl/lny_ram.sv
rtl/lny_in_buffer.sv
dv/formal/in_buffer/in_buffer_check.sv
dv/formal/in_buffer/in_buffer_bind.sv
dv/formal/in_buffer/in_buffer_top.sv
