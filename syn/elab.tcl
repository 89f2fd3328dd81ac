# Elaboration checks

yosys -import

set top [expr {[info exists ::env(IOL_TOP)] ? $::env(IOL_TOP) : "iol_top"}]
set file_list [expr {[info exists ::env(IOL_FILE_LIST)] ? $::env(IOL_FILE_LIST) : "rtl/iol.f"}]
set out [expr {[info exists ::env(IOL_ELAB_DIR)] ? $::env(IOL_ELAB_DIR) : "build/elab"}]
set summary {}
set failures 0

proc read_text {path} {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

proc record {what count report} {
  upvar summary summary failures failures
  if {$count == 0} {
    lappend summary "elab: none found, $what"
  } else {
    lappend summary "elab: FAIL, $count found, $what (see $report)"
    incr failures
  }
}

# Read and flatten the synthesis view
read_slang -D SYNTHESIS --top $top -f $file_list
hierarchy -check -top $top
yosys proc
flatten
opt_clean
tee -q -o $out/stat.txt stat
lappend summary "elab: $top read from $file_list with SYNTHESIS defined, then flattened"

# Find latches, loops and conflicting drivers
# A latch inferred in always_comb comes out of the slang frontend as a mux
# loop, so it is reported as a loop here and as LATCH by Verilator.
tee -q -o $out/check.txt check -nolatches
regexp {Found and reported (\d+) problems} [read_text $out/check.txt] -> problems
record "latches, combinational loops or conflicting drivers (check)" $problems $out/check.txt

# Search for loops explicitly
tee -q -o $out/scc.txt scc
regexp {Found (\d+) SCCs\.} [read_text $out/scc.txt] -> loops
record "combinational loops (scc)" $loops $out/scc.txt

# Find undriven nets
# The slang frontend ties an undriven variable to X, so every X constant that
# still feeds logic is reported, an explicit X assignment included.
setundef -anyseq
opt_clean
set sources [tee -q -s result.string select -list t:\$anyseq]
set ports [tee -q -s result.string select -list t:\$anyseq %co:+\[Y\] o:* %i]
set readers [tee -q -s result.string select -list t:\$anyseq %co:+\[Y\] %co t:\$anyseq %d w:* %d]
set places {}
foreach port $ports {
  lappend places "output port [lindex [split $port /] 1]"
}
foreach reader $readers {
  set names [split $reader /]
  lappend places "read at [rtlil::get_attr -string [lindex $names 0] [lindex $names 1] src]"
}
set handle [open $out/undriven.txt w]
puts $handle [join [lsort -unique $places] "\n"]
close $handle
record "nets driven by nothing or by X" [llength $sources] $out/undriven.txt

# Report the outcome
if {$failures == 0} {
  lappend summary "elab: PASS"
}
set handle [open $out/summary.txt w]
puts $handle [join $summary "\n"]
close $handle

if {$failures > 0} {
  error "elab: $failures check(s) failed"
}
check -assert -nolatches
scc -expect 0
