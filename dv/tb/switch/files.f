+incdir+dv/tb/switch
dv/tb/switch/tb_switch_if.sv
dv/tb/switch/tb_switch_pkg.sv
dv/tb/switch/tb_switch.sv
