// Lint waivers for Verilator

`verilator_config

// The package also holds formats and register offsets that only the
// testbench and the register header read, so unused constants are expected.
lint_off -rule UNUSEDPARAM -file "*/iol_pkg.sv"

// The last synchronizer stage is the released reset. It is a data input of
// the shift chain and the asynchronous reset of the rest of the design.
lint_off -rule SYNCASYNCNET -file "*/iol_reset_sync.sv"
