`verilator_config

// The checkers take whole payload structs and read only their control fields
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/iol_*_sva.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/formal/iol_formal_pkg.sv"
