dv/tb/tdm_rem/tb_tdm_rem.sv
