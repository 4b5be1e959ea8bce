dv/tb/time/tb_time_model.sv
dv/tb/time/tb_time.sv
