+incdir+rtl
rtl/lny_pkg.sv
rtl/lny_sync.sv
rtl/lny_rst_sync.sv
rtl/lny_crc16.sv
rtl/lny_fifo.sv
rtl/lny_rr_arb.sv
rtl/lny_ram.sv
