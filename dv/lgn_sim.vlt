`verilator_config
// Every slice is verilated once as its own block and instanced eight times
hier_block -module "lgn_slice"
