+incdir+dv/tb/ni
dv/tb/ni/ni_tb_status_pkg.sv
dv/tb/ni/ni_axi_if.sv
dv/tb/ni/ni_net_if.sv
dv/tb/ni/ni_tb_pkg.sv
dv/tb/ni/tb_ni.sv
