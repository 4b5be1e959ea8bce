[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D LNY_BUILD_SMALL --top banks_top lny_pkg.sv lny_time_regs.sv time_sync_free.sv lny_time.sv lny_switch_regs.sv time_check.sv switch_regs_check.sv banks_bind.sv banks_top.sv
prep -top banks_top

[files]
rtl/lny_pkg.sv
rtl/lny_time_regs.sv
rtl/lny_time.sv
rtl/lny_switch_regs.sv
dv/formal/banks/time_sync_free.sv
dv/formal/banks/time_check.sv
dv/formal/banks/switch_regs_check.sv
dv/formal/banks/banks_bind.sv
dv/formal/banks/banks_top.sv
