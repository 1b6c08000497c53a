# Pre-placement report of the synthesized tn_top at the slow corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# Timing exception for this report only: the reset input and the
# synchronizer's output net reach every flop and are buffered at placement, so
# before placement their unbuffered fanout would hide every data path.
set_false_path -from [get_ports rst_n]
set_false_path -from [get_cells -hierarchical *u_reset_sync*sync_q*]

set report [open $::env(SYNTH_REPORT) w]

set cells [llength [get_cells -hierarchical *]]
puts $report "cells: $cells"
puts $report [format "area_um2: %.1f" [expr {[rsz::design_area] * 1e12}]]

set endpoints [concat [all_registers -data_pins] [all_outputs]]
set paths [find_timing_paths -path_delay max -to $endpoints -group_path_count 1]
if {[llength $paths] == 0} {
  puts $report "worst_slack_ps: missing"
} else {
  puts $report [format "worst_slack_ps: %.1f" [get_property [lindex $paths 0] slack]]
}

# worst slack per unit, by the endpoint's instance
foreach unit {u_setup u_bin u_list u_walk u_rast u_order u_tile u_axi} {
  set pins [get_pins -quiet -hierarchical "${unit}*/D"]
  if {[llength $pins] == 0} {
    continue
  }
  set unit_paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
  if {[llength $unit_paths]} {
    puts $report [format "unit_slack_ps %s: %.1f" $unit [get_property [lindex $unit_paths 0] slack]]
  }
}
close $report

report_checks -path_delay max -to $endpoints -group_path_count 5 -format full
