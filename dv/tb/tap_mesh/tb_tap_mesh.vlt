`verilator_config

// Router tile
// Built once and linked into every mesh position.
hier_block -module "tb_tap_tile"
