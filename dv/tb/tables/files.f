dv/tb/mesh/lny_ref_pkg.sv
dv/tb/tables/tb_tables.sv
