# Slack per corner and routed nets

set report [file join $::env(REPORTS_DIR) 6_corners.rpt]
set handle [open $report w]
puts "pnr: writing $report"

# Report setup and hold at every corner
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup -max hold -min} {
    set worst [sta::worst_slack -corner $corner $min_max]
    set total [sta::total_negative_slack -corner $corner $min_max]
    puts $handle [format "slack %s %s wns %.2f tns %.2f" $corner $check \
      $worst $total]
  }
}

# Count signal nets with two or more pins and those of them with a wire
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] ne "NULL"} {
    incr routed_nets
  }
}
puts $handle "nets signal $signal_nets routed $routed_nets"
close $handle
