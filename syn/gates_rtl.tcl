# RTL view for Icarus

yosys -import

foreach name {IOL_TOP IOL_FILES IOL_PARAMS IOL_OUT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "gates: $name is not set"
  }
}

# Elaborate with the build's parameters
set overrides {}
foreach {key value} $::env(IOL_PARAMS) {
  lappend overrides -G $key=$value
}
read_slang -D SYNTHESIS --ignore-assertions --top $::env(IOL_TOP) {*}$overrides {*}$::env(IOL_FILES)
hierarchy -check -top $::env(IOL_TOP)

# Lower processes only, keeping word-level operators
# Icarus does not parse the package's assignment patterns, so it runs this
# elaborated view. Bitwise muxes have no Verilog form in write_verilog and
# are split into gates.
yosys proc
opt_clean
simplemap t:\$bwmux

# Write plain Verilog
write_verilog -noattr $::env(IOL_OUT)
