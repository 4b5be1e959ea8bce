dv/formal/fifo/fifo_check.sv
dv/formal/fifo/fifo_bind.sv
dv/tb/lib_fifo/fifo_checker.sv
dv/tb/lib_fifo/tb_lib_fifo.sv
