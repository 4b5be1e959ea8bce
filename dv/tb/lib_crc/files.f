dv/tb/lib_crc/crc_checker.sv
dv/tb/lib_crc/tb_lib_crc.sv
