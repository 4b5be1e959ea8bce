--hierarchical
dv/tb/tap_mesh/tb_tap_mesh.vlt
dv/tb/tap_mesh/tap_bitbang.cpp
dv/tb/tap_mesh/tb_tap_tile.sv
dv/tb/tap_mesh/tb_tap_mesh.sv
