dv/tb/lib_sync/tb_lib_sync.sv
