`verilator_config

// Only the top-level ports need VPI access. Making every signal public
// triples the generated code and its compile time.
public_flat_rw -module "iol_top" -var "*"

// The counter registers are preloaded through VPI to reach saturation
// within a test, because counting up to 2^32 would take hours.
public_flat_rw -module "iol_regs" -var "count_q"
