`verilator_config

// Only the top-level ports need VPI access. Making every signal public
// triples the generated code and its compile time.
public_flat_rw -module "iol_top" -var "*"
