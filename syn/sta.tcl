source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Reset nets are unbuffered before placement, so recovery and removal
# checks are left to the layout and only data paths are timed here.
set ::sta_recovery_removal_checks_enabled 0

proc capture { args } {
  sta::redirect_string_begin
  {*}$args
  return [string trim [sta::redirect_string_end]]
}

set cells [get_cells *]
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]
set summary [open $::env(PD_SUMMARY) w]
puts $summary "design: $::env(DESIGN_NAME), clock period [sta::format_time [[get_clocks clk] period] 0] ps"
puts $summary "cells: [llength $cells] including [llength $macros] RAM macros"
puts $summary "area: [capture report_design_area]"
puts $summary "setup (WC) worst slack by path group:\n[capture report_checks -path_delay max -scenes WC -format slack_only -digits 1]"
puts $summary "setup [capture report_tns -max -digits 1] (both corners)"
puts $summary "setup endpoints failing: [sta::endpoint_violation_count max]"
puts $summary "hold (BC) worst slack by path group:\n[capture report_checks -path_delay min -scenes BC -format slack_only -digits 1]"
puts $summary "worst paths (WC):"
puts $summary [capture report_checks -path_delay max -scenes WC -group_path_count 20 \
  -endpoint_path_count 1 -format summary -digits 1]

# cells, area and worst setup path of each unit, named by its instance
proc unit_of { name } {
  set name [string map {\\ ""} $name]
  regsub {^g_(host|lane|dec_rev)\[[0-9]+\]\.} $name "" name
  if { [regexp {^(u_[a-z_]+)[/.]} $name -> unit] } {
    return $unit
  }
  return "(top)"
}
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set unit [unit_of [$inst getName]]
  set master [$inst getMaster]
  if { ![info exists unit_cells($unit)] } {
    set unit_cells($unit) 0
    set unit_area($unit) 0.0
    set unit_fail($unit) 0
  }
  incr unit_cells($unit)
  set unit_area($unit) [expr { $unit_area($unit)
    + double([$master getWidth]) * [$master getHeight] / $dbu / $dbu }]
}
set all_ends [capture report_checks -path_delay max -scenes WC -group_path_count 10000000 \
  -endpoint_path_count 1 -format summary -digits 1]
foreach line [split $all_ends "\n"] {
  if { [regexp {^(\S+)(?:\s+\([^)]*\))?\s+(\S+)(?:\s+\([^)]*\))?\s+(-?[0-9.]+)$} $line -> from to slack] } {
    set unit [unit_of $to]
    if { ![info exists unit_cells($unit)] } {
      set unit_cells($unit) 0
      set unit_area($unit) 0.0
      set unit_fail($unit) 0
    }
    if { $slack < 0 } {
      incr unit_fail($unit)
    }
    if { ![info exists unit_worst($unit)] } {
      set unit_worst($unit) [list $slack $from $to]
    }
  }
}
puts $summary "units (cells, area um2, worst WC setup slack ps, failing endpoints, worst path):"
foreach unit [lsort [array names unit_cells]] {
  set worst [expr { [info exists unit_worst($unit)] ? $unit_worst($unit) : {none - -} }]
  puts $summary [format "%-16s %8d %10.1f %9s %6d  %s -> %s" $unit $unit_cells($unit) \
    $unit_area($unit) [lindex $worst 0] $unit_fail($unit) [lindex $worst 1] [lindex $worst 2]]
}
close $summary

set detail [open $::env(PD_TIMING) w]
puts $detail [capture report_checks -path_delay max -scenes WC -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1]
close $detail
