`verilator_config

// Router tile
// Built once and linked into every mesh position.
hier_block -module "tb_mesh_tile"

// Tile drivers and link models
// Their code is emitted once per instance whether inlined or not. Inlined,
// they read the nets they are connected to instead of copying every port
// on each evaluation, which matters for the 166-bit link words.
inline -module "tb_mesh_tile"
inline -module "tb_mesh_core"
inline -module "tb_mesh_sram"
inline -module "tb_mesh_apb"
inline -module "tb_mesh_hop_monitor"
inline -module "tb_mesh_clock"
inline -module "tb_mesh_wire"
