[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top tap_top lny_pkg.sv lny_sync.sv lny_rst_sync.sv lny_cfg_tap.sv tap_check.sv tap_bind.sv tap_top.sv
prep -top tap_top
# One proof step is one TCK cycle: the falling-edge flops take the step's
# rising edge, half a cycle after their real edge
select -set falling t:$*dff* r:CLK_POLARITY=0 %i
setparam -set CLK_POLARITY 1 @falling

[files]
rtl/lny_pkg.sv
rtl/lny_sync.sv
rtl/lny_rst_sync.sv
rtl/lny_cfg_tap.sv
dv/formal/tap/tap_check.sv
dv/formal/tap/tap_bind.sv
dv/formal/tap/tap_top.sv
