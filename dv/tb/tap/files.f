dv/formal/tap/tap_check.sv
dv/formal/tap/tap_bind.sv
dv/tb/cfg_apb/cfg_apb_pkg.sv
dv/tb/tap/tap_pkg.sv
dv/tb/tap/tap_if.sv
dv/tb/tap/tap_env_pkg.sv
dv/tb/tap/tap_target.sv
+incdir+dv/tb/tap
dv/tb/tap/tb_tap.sv
