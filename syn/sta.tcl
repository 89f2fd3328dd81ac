# Post-synthesis timing at the slow corner

foreach name {IOL_TOP IOL_LIBS IOL_NETLIST IOL_SDC IOL_LOGS IOL_REPORT} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "sta: $name is not set"
  }
}
set report $::env(IOL_REPORT)
set worst_count 20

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

# Unit of a flat instance or pin name: its first u_ scope, else the top
proc unit_of {name} {
  if {[regexp {^\\?(u_[A-Za-z0-9_]+)[./\\]} $name -> unit]} {
    return $unit
  }
  return "(top)"
}

proc table_row {widths values} {
  set line ""
  foreach width $widths value $values {
    append line [format "%-${width}s " $value]
  }
  return [string trimright $line]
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
set ref_area [dict create]
set cell_area [dict create]
set cell_unit [dict create]
set registers [dict create]
foreach inst [all_registers -cells] {
  dict set registers [get_full_name $inst] 1
}
foreach inst [get_cells -hierarchical *] {
  if {[get_property $inst is_hierarchical]} {
    continue
  }
  set ref [get_property $inst ref_name]
  if {![dict exists $ref_area $ref]} {
    dict set ref_area $ref [get_property [lindex [get_lib_cells */$ref] 0] area]
  }
  set name [get_full_name $inst]
  dict set cell_area $name [dict get $ref_area $ref]
  if {[dict exists $registers $name] || [unit_of $name] ne "(top)"} {
    dict set cell_unit $name [unit_of $name]
  }
}
set cells [dict size $cell_area]
if {$cells == 0} {
  error "sta: the netlist has no cells"
}

# Give each unnamed cell to the unit whose register inputs it drives. Cells
# that reach registers of several units go to the first unit in name order,
# and cells that reach only output ports stay with the top.
set unit_pins [dict create]
foreach pin [all_registers -data_pins] {
  dict lappend unit_pins [unit_of [get_full_name $pin]] $pin
}
foreach unit [lsort [dict keys $unit_pins]] {
  foreach inst [get_fanin -to [dict get $unit_pins $unit] -flat -only_cells] {
    set name [get_full_name $inst]
    if {![dict exists $cell_unit $name]} {
      dict set cell_unit $name $unit
    }
  }
}

set unit_cells [dict create]
set unit_registers [dict create]
set unit_area [dict create]
set area 0.0
set register_area 0.0
dict for {name cell_size} $cell_area {
  set unit "(top)"
  if {[dict exists $cell_unit $name]} {
    set unit [dict get $cell_unit $name]
  }
  dict incr unit_cells $unit
  dict incr unit_registers $unit 0
  if {![dict exists $unit_area $unit]} {
    dict set unit_area $unit 0.0
  }
  dict set unit_area $unit [expr {[dict get $unit_area $unit] + $cell_size}]
  set area [expr {$area + $cell_size}]
  if {[dict exists $registers $name]} {
    dict incr unit_registers $unit
    set register_area [expr {$register_area + $cell_size}]
  }
}

set register_count [dict size $registers]
append_text "cells: $cells"
append_text "area: [format %.1f $area] um^2"
append_text "registers: $register_count"
append_text "sequential: $register_count cells, [format %.1f $register_area] um^2"
append_text "combinational: [expr {$cells - $register_count}] cells,\
  [format %.1f [expr {$area - $register_area}]] um^2"
append_text ""
append_text "Unnamed cells are counted with the unit whose registers they feed."
append_text ""
set widths {16 10 10 10 12 7}
append_text [table_row $widths {unit cells registers logic area_um2 share}]
foreach unit [lsort [dict keys $unit_cells]] {
  set count [dict get $unit_cells $unit]
  set flops [dict get $unit_registers $unit]
  set size [dict get $unit_area $unit]
  append_text [table_row $widths [list $unit $count $flops [expr {$count - $flops}] \
    [format %.1f $size] [format %.1f%% [expr {100.0 * $size / $area}]]]]
}

# Summarize slack
section "Worst slack"
set wns [worst_slack -max]
set tns [total_negative_slack -max]
append_text "WNS: [format %.1f [expr {min($wns, 0.0)}]] ps"
append_text "TNS: [format %.1f $tns] ps"
append_text "worst setup slack: [format %.1f $wns] ps"
append_text "worst hold slack: [format %.1f [worst_slack -min]] ps"
append_text "failing setup endpoints: [sta::endpoint_violation_count max]"

# List the setup endpoints with least slack
section "Endpoints"
sta::redirect_string_begin
report_checks -path_delay max -group_path_count $worst_count -endpoint_path_count 1 \
  -sort_by_slack -format end -digits 1
set endpoints [sta::redirect_string_end]
append_text $endpoints
if {[string match "*No paths found*" $endpoints]} {
  error "sta: no timed setup path, check the clock and the netlist"
}

# Tabulate the worst setup paths with their start and end points
section "Worst paths"
set paths [find_timing_paths -path_delay max -group_path_count $worst_count \
  -endpoint_path_count 1 -sort_by_slack]
if {[llength $paths] == 0} {
  error "sta: no setup path to list"
}
set widths {4 9 60 60}
append_text [table_row $widths {rank slack_ps startpoint endpoint}]
set rank 0
foreach path $paths {
  incr rank
  append_text [table_row $widths [list $rank [format %.1f [get_property $path slack]] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]]
}

# Show the worst setup path into each unit
section "Worst path per unit"
set widths {16 9 60 60}
append_text [table_row $widths {unit slack_ps startpoint endpoint}]
foreach unit [lsort [dict keys $unit_pins]] {
  set unit_path [find_timing_paths -path_delay max -to [dict get $unit_pins $unit] \
    -group_path_count 1 -endpoint_path_count 1]
  if {[llength $unit_path] == 0} {
    append_text [table_row $widths [list $unit - "no timed path" -]]
    continue
  }
  set path [lindex $unit_path 0]
  append_text [table_row $widths [list $unit [format %.1f [get_property $path slack]] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]]
}

# Show the worst setup and hold paths in full
section "Path details"
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout capacitance slew} -digits 1 >> $report
report_checks -path_delay min -group_path_count 1 -digits 1 >> $report

puts "sta: report written to $report"
