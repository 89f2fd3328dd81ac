// Testbench access to the fold wrapper

`verilator_config

// Only the wrapper ports are reached from cocotb
public_flat_rw -module "iol_fold_wrap" -var "*"
