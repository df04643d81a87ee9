`verilator_config
// Each chip is compiled once and instanced for every tile position
hier_block -module "nbk_chip"
