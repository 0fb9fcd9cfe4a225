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
close $summary

set detail [open $::env(PD_TIMING) w]
puts $detail [capture report_checks -path_delay max -scenes WC -group_path_count 5 \
  -endpoint_path_count 1 -fields {fanout cap slew} -digits 1]
close $detail
