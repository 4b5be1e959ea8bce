+incdir+dv/tb/mesh
--hierarchical
// Wide vectors stay whole in the C++: expanding them word by word triples
// the code of the mesh top, which holds hundreds of per-tile copies
-fno-expand
dv/tb/mesh/tb_mesh.vlt
dv/tb/mesh/lny_ref_pkg.sv
dv/tb/mesh/lny_ref_sched_pkg.sv
dv/tb/mesh/tb_mesh_pkg.sv
dv/tb/mesh/tb_mesh_agent_pkg.sv
dv/tb/mesh/tb_mesh_core.sv
dv/tb/mesh/tb_mesh_sram.sv
dv/tb/mesh/tb_mesh_apb.sv
dv/tb/mesh/tb_mesh_tile.sv
dv/tb/mesh/tb_mesh_hop_monitor.sv
dv/tb/mesh/tb_mesh_clock.sv
dv/tb/mesh/tb_mesh_wire.sv
dv/tb/mesh/tb_mesh.sv
