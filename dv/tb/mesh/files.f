+incdir+dv/tb/mesh
--hierarchical
dv/tb/mesh/tb_mesh.vlt
dv/tb/mesh/lny_ref_pkg.sv
dv/tb/mesh/lny_ref_sched_pkg.sv
dv/tb/mesh/tb_mesh_probe_if.sv
dv/tb/mesh/tb_mesh_pkg.sv
dv/tb/mesh/tb_mesh_core.sv
dv/tb/mesh/tb_mesh_sram.sv
dv/tb/mesh/tb_mesh_apb.sv
dv/tb/mesh/tb_mesh_tile.sv
dv/tb/mesh/tb_mesh_hop_monitor.sv
dv/tb/mesh/tb_mesh_clock.sv
dv/tb/mesh/tb_mesh_wire.sv
dv/tb/mesh/tb_mesh.sv
