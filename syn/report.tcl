# Synthesis report at the slow corner, before and after high-fanout buffering

source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The reset input and the synchronizer's output net reach every flop. Their
# recovery and removal checks are left to placement and clock tree synthesis,
# which buffer and place that tree, so we time data pins and outputs only.
set report [open $::env(SYNTH_REPORT) w]

# A section that cannot be computed writes a missing line, which the
# Makefile turns into a failure.
proc missing {report what} {
  puts $report "missing: $what"
  puts "report: missing $what"
}

set units {}
if {[info exists ::env(SYNTH_UNITS)]} {
  set units $::env(SYNTH_UNITS)
}

# A unit synthesized alone has no synchronizer.
set_false_path -from [get_ports rst_n]
set reset_sync [get_cells -quiet -hierarchical *u_reset_sync*sync_q*]
if {[llength $reset_sync]} {
  set_false_path -from $reset_sync
} elseif {[llength $units]} {
  missing $report "reset synchronizer"
}

# unit of a leaf instance, by its first path element (flattened submodules
# are joined with a dot)
proc unit_of {name units} {
  set first [lindex [split $name /.] 0]
  if {[lsearch -exact $units $first] >= 0} {
    return $first
  }
  return other
}

# submodule of a leaf instance: its second path element, or "own" for the
# unit's own cells. Synthesis keeps the larger submodules as hierarchy. A
# smaller one is flattened into its unit, where only its flops keep their
# names, so its logic is counted under "own".
proc submodule_of {name unit} {
  set parts [split $name /.]
  if {$unit eq "other" || [llength $parts] < 3} {
    return "$unit.own"
  }
  return "$unit.[lindex $parts 1]"
}

# cells, flops and area per unit and submodule
set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set flop_masters {}
foreach cell [all_registers -cells] {
  dict set flop_masters [get_property $cell ref_name] 1
}

foreach unit [concat $units other] {
  foreach key {cells flops area macros macro_area} {
    set tally($unit,$key) 0
  }
}
set total_cells 0
set total_flops 0
set total_macros 0
set total_macro_area 0.0
set submodules {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name [$inst getName]
  set unit [unit_of $name $units]
  set sub [submodule_of $name $unit]
  if {![info exists tally($sub,cells)]} {
    foreach key {cells flops area macros macro_area} {
      set tally($sub,$key) 0
    }
    lappend submodules $sub
  }
  set area [expr {double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
  if {[$master isBlock]} {
    foreach group [list $unit $sub] {
      incr tally($group,macros)
      set tally($group,macro_area) [expr {$tally($group,macro_area) + $area}]
    }
    incr total_macros
    set total_macro_area [expr {$total_macro_area + $area}]
    continue
  }
  incr total_cells
  set flop [dict exists $flop_masters [$master getName]]
  incr total_flops $flop
  foreach group [list $unit $sub] {
    incr tally($group,cells)
    incr tally($group,flops) $flop
    set tally($group,area) [expr {$tally($group,area) + $area}]
  }
}

if {$total_cells == 0} {
  missing $report cells
} else {
  puts $report "cells: $total_cells"
  puts $report "flops: $total_flops"
  puts $report "macros: $total_macros"
  puts $report [format "macro_area_um2: %.1f" $total_macro_area]
  puts $report [format "area_um2: %.1f" [expr {[rsz::design_area] * 1e12}]]
}

# worst path overall and per unit, by the endpoint's instance
set endpoints [concat [all_registers -data_pins] [all_outputs]]

proc worst_path {pins} {
  if {[llength $pins] == 0} {
    return {}
  }
  set paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
  if {[llength $paths] == 0} {
    return {}
  }
  set path [lindex $paths 0]
  return [list [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

proc report_timing_section {report suffix endpoints units} {
  set worst [worst_path $endpoints]
  if {[llength $worst] == 0} {
    missing $report worst_slack_ps$suffix
    return
  }
  puts $report [format "worst_slack_ps%s: %.1f" $suffix [lindex $worst 0]]
  puts $report "worst_path$suffix: [lindex $worst 1] -> [lindex $worst 2]"

  set by_unit [dict create]
  foreach pin $endpoints {
    dict lappend by_unit [unit_of [get_full_name $pin] $units] $pin
  }
  foreach unit $units {
    set pins {}
    if {[dict exists $by_unit $unit]} {
      set pins [dict get $by_unit $unit]
    }
    set worst [worst_path $pins]
    if {[llength $worst] == 0} {
      missing $report "unit_slack_ps$suffix $unit"
      continue
    }
    puts $report [format "unit_slack_ps%s %s: %.1f %s -> %s" $suffix $unit {*}$worst]
  }
}

report_timing_section $report _synth $endpoints $units

# Buffer high-fanout nets with the call the flow makes at its resize step.
# That step runs on a placed design, so we put every instance at the centre
# of a floorplan first. The wires then have no length, and repair_design
# fixes slew and capacitance from pin loads alone.
initialize_floorplan -utilization $::env(CORE_UTILIZATION) -aspect_ratio 1 -core_space 0 \
  -site $::env(PLACE_SITE)
set core [$block getCoreArea]
set centre_x [expr {([$core xMin] + [$core xMax]) / 2}]
set centre_y [expr {([$core yMin] + [$core yMax]) / 2}]
foreach inst [$block getInsts] {
  $inst setLocation $centre_x $centre_y
  $inst setPlacementStatus PLACED
}
set_dont_use $::env(DONT_USE_CELLS)
repair_design_helper
set endpoints [concat [all_registers -data_pins] [all_outputs]]
puts $report "cells_after_repair: [expr {[llength [$block getInsts]] - $total_macros}]"
report_timing_section $report "" $endpoints $units

# per-unit table
foreach unit [concat $units other] {
  if {$unit ne "other" && $tally($unit,cells) == 0} {
    missing $report "cells of $unit"
    continue
  }
  puts $report [format "unit %s: cells %d flops %d area_um2 %.1f macros %d macro_area_um2 %.1f" \
    $unit $tally($unit,cells) $tally($unit,flops) $tally($unit,area) \
    $tally($unit,macros) $tally($unit,macro_area)]
}

# per-submodule table
foreach sub [lsort $submodules] {
  puts $report [format "submodule %s: cells %d flops %d area_um2 %.1f macros %d macro_area_um2 %.1f" \
    $sub $tally($sub,cells) $tally($sub,flops) $tally($sub,area) \
    $tally($sub,macros) $tally($sub,macro_area)]
}
close $report

report_checks -path_delay max -to $endpoints -group_path_count 5 -format full
