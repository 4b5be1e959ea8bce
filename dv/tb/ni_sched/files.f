dv/tb/ni_sched/tb_ni_sched.sv
