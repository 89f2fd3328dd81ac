`verilator_config

// Only the wrapper ports are reached from cocotb
public_flat_rw -module "iol_top_build" -var "*"
