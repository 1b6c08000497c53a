# Pre-placement report of the synthesized tn_top at the slow corner
# Resets are unbuffered before placement, so only data pins and outputs are timed.

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report [open $::env(SYNTH_REPORT) w]

set cells [llength [get_cells -hierarchical *]]
puts $report "cells: $cells"
puts $report [format "area_um2: %.1f" [expr {[rsz::design_area] * 1e12}]]

# The reset tree is built at placement, so its recovery checks mean nothing yet.
set_false_path -from [get_ports rst_n]

set endpoints [concat [all_registers -data_pins] [all_outputs]]
set paths [find_timing_paths -path_delay max -to $endpoints -group_path_count 1]
if {[llength $paths] == 0} {
  puts $report "worst_slack_ps: missing"
} else {
  puts $report [format "worst_slack_ps: %.1f" [get_property [lindex $paths 0] slack]]
}
close $report

report_checks -path_delay max -to $endpoints -group_path_count 5 -format full
