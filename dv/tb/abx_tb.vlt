`verilator_config

// Verilate repeated cells once each
// A plain module gets its code emitted once per instance, which puts 2,048
// copies of the MAC cell into the server testbench. A hierarchical block is
// compiled once and instantiated at run time.
hier_block -module "abx_array_cell"
hier_block -module "abx_array_chk"
hier_block -module "abx_acc_lane"
hier_block -module "abx_post_lane"
