dv/tb/cfg_count/tb_cfg_count.sv
