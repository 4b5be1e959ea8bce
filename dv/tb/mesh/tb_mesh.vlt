`verilator_config

// Router tile
// Built once and linked into every mesh position.
hier_block -module "tb_mesh_tile"

// Tile drivers
// One copy of the code serves every tile.
no_inline -module "tb_mesh_core"
no_inline -module "tb_mesh_sram"
no_inline -module "tb_mesh_apb"
no_inline -module "tb_mesh_hop_monitor"
no_inline -module "tb_mesh_clock"
no_inline -module "tb_mesh_wire"
