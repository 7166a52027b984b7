`verilator_config

// Registers of the array, accumulator and feeder are reachable for upset injection
public_flat_rw -module "abx_array*" -var "*_r"
public_flat_rw -module "abx_acc*" -var "*_r"
public_flat_rw -module "abx_feed*" -var "*_r"

// Library flops that these units instantiate
public_flat_rw -module "abx_fifo" -var "*_r"
public_flat_rw -module "abx_fifo" -var "mem"
public_flat_rw -module "abx_pipe" -var "*_r"
public_flat_rw -module "abx_vote" -var "*_r"
