# Post-synthesis timing at the slow corner

foreach name {IOL_TOP IOL_LIBS IOL_NETLIST IOL_SDC IOL_LOGS IOL_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "sta: $name is not set"
  }
}
set report $::env(IOL_REPORT)

proc section {title} {
  global report
  set handle [open $report a]
  puts $handle "\n== $title\n"
  close $handle
  puts "sta: $title"
}

proc append_text {text} {
  global report
  set handle [open $report a]
  puts $handle $text
  close $handle
}

# Load libraries, netlist and constraints
foreach lib $::env(IOL_LIBS) {
  read_liberty $lib
}
read_verilog $::env(IOL_NETLIST)
set top $::env(IOL_TOP)
link_design $top
read_sdc $::env(IOL_SDC)

# Time data pins only. The synchronized reset is one unbuffered net until
# placement, so its recovery and removal checks mean nothing here.
set sta_recovery_removal_checks_enabled 0

set handle [open $report w]
puts $handle "$top after synthesis, ASAP7 slow corner, clk period [format %.0f [get_property [get_clocks clk] period]] ps"
puts $handle "Ideal clock, no wire load, recovery and removal checks off"
close $handle

# Collect run time and memory of each synthesis step
section "Run time and memory"
set steps 0
foreach log [lsort [glob -nocomplain -directory $::env(IOL_LOGS) 1_*.log]] {
  set handle [open $log r]
  foreach line [split [read $handle] "\n"] {
    if {[string match "Elapsed time:*" $line]} {
      append_text "[file rootname [file tail $log]]: $line"
      incr steps
    }
  }
  close $handle
}
if {$steps == 0} {
  error "sta: no run time found in $::env(IOL_LOGS)"
}

# Count leaf cells and sum their library area
section "Cells and area"
set refs [dict create]
foreach inst [get_cells -hierarchical *] {
  if {![get_property $inst is_hierarchical]} {
    dict incr refs [get_property $inst ref_name]
  }
}
set cells 0
set area 0.0
dict for {ref count} $refs {
  incr cells $count
  set area [expr {$area + $count * [get_property [lindex [get_lib_cells */$ref] 0] area]}]
}
if {$cells == 0} {
  error "sta: the netlist has no cells"
}
append_text "cells: $cells"
append_text "area: [format %.1f $area] um^2"
append_text "registers: [llength [all_registers -cells]]"

# Summarize slack
section "Worst slack"
report_worst_slack -max -digits 1 >> $report
report_worst_slack -min -digits 1 >> $report
report_tns -max -digits 1 >> $report

# List the setup endpoints with least slack
section "Endpoints"
sta::redirect_string_begin
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -sort_by_slack -format end -digits 1
set endpoints [sta::redirect_string_end]
append_text $endpoints
if {[string match "*No paths found*" $endpoints]} {
  error "sta: no timed setup path, check the clock and the netlist"
}

# Show the worst setup and hold paths in full
section "Worst paths"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 >> $report
report_checks -path_delay min -group_path_count 1 -digits 1 >> $report

puts "sta: report written to $report"
