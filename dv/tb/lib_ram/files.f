dv/tb/lib_ram/ram_checker.sv
dv/tb/lib_ram/tb_lib_ram.sv
