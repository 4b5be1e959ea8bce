+incdir+dv/tb/mesh
dv/tb/mesh/lny_ref_pkg.sv
dv/tb/mesh/lny_ref_sched_pkg.sv
dv/tb/mesh/tb_mesh_pkg.sv
dv/tb/mesh/tb_mesh_probe_if.sv
dv/tb/mesh/tb_mesh_test_pkg.sv
dv/tb/mesh/tb_mesh_core.sv
dv/tb/mesh/tb_mesh_sram.sv
dv/tb/mesh/tb_mesh_apb.sv
dv/tb/mesh/tb_mesh.sv
