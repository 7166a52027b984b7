`verilator_config

// Every variable made public here is a register that the campaign may upset

// Registers of the array, accumulator and feeder
public_flat_rw -module "abx_array*" -var "*_r"
public_flat_rw -module "abx_acc*" -var "*_r"
public_flat_rw -module "abx_feed*" -var "*_r"

// Feeder storage and the B row-sum tree, whose registers carry no _r suffix
public_flat_rw -module "abx_vote_fifo" -var "mem"
public_flat_rw -module "abx_vote_fifo" -var "vote_mem"
public_flat_rw -module "abx_feed_bsum" -var "lo"
public_flat_rw -module "abx_feed_bsum" -var "hi"

// Library flops that these units instantiate
public_flat_rw -module "abx_fifo" -var "*_r"
public_flat_rw -module "abx_fifo" -var "mem"
public_flat_rw -module "abx_pipe" -var "*_r"
public_flat_rw -module "abx_vote" -var "*_r"
