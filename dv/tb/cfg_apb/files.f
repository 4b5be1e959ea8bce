dv/tb/cfg_apb/cfg_apb_pkg.sv
dv/tb/cfg_apb/reg_target_model.sv
dv/tb/cfg_apb/tb_cfg_apb.sv
