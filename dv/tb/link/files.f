+incdir+dv/tb/link
dv/tb/link/tb_link_pkg.sv
dv/tb/link/tb_link_port_if.sv
dv/tb/link/tb_link.sv
