# Nets between units with logic at both ends, and their budgets in the SDC

yosys -import

set files {}
set listing [open rtl/tn.f r]
foreach line [split [read $listing] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "+*" $line]} {
    continue
  }
  lappend files $line
}
close $listing

proc objects {expression} {
  set names {}
  foreach line [split [yosys tee -q -s result.string select -list {*}$expression] "\n"] {
    if {$line ne ""} {
      lappend names [lindex [split $line /] end]
    }
  }
  return $names
}

# Each unit alone, flattened, with its small arrays as flops and the
# register-file macros as black boxes, as synthesis builds it. A port has
# logic when its cone up to the flops holds a combinational cell. The cone
# also names the ports on the far side of a path through the unit.
set units {tn_setup tn_bin tn_list tn_walk tn_rast tn_order tn_tile tn_axi}
foreach unit $units {
  yosys design -reset
  yosys read_verilog -lib syn/models/fakeregfile_128x64.v syn/models/fakeregfile_64x64.v
  yosys read_slang -Irtl/include -DTN_ASAP7 --top $unit {*}$files
  yosys hierarchy -top $unit
  yosys proc
  yosys opt_clean
  yosys memory
  yosys opt -fast
  foreach port [objects o:*] {
    set driver($port) $unit
    set driver_cells($port) [llength [objects [list w:$port %cie* c:* %i]]]
    set driver_from($port) [lsearch -all -inline -not [objects [list w:$port %cie* i:* %i]] rst_n]
  }
  foreach port [objects i:*] {
    lappend receivers($port) $unit
    set receiver_cells($unit,$port) [llength [objects [list w:$port %coe* c:* %i]]]
    set receiver_to($unit,$port) [objects [list w:$port %coe* o:* %i]]
  }
}

# Port budgets of the SDC, one settle line each. tn_top names every net
# between units after its driver's port, and the receiver's port has the
# same name, so one pattern budgets both ends.
set patterns {}
set sdc [open syn/constraints.sdc r]
foreach line [split [read $sdc] "\n"] {
  if {[regexp {^settle\s+(\S+)\s+[0-9.]+\s*$} $line -> pattern]} {
    lappend patterns $pattern
  }
}
close $sdc

set unbudgeted 0
puts [format "%-18s %-8s %6s %-8s %6s  %-8s %s" net driver cells receiver cells budget "through"]
foreach port [lsort [array names driver]] {
  if {![info exists receivers($port)] || $driver_cells($port) == 0} {
    continue
  }
  foreach unit $receivers($port) {
    if {$receiver_cells($unit,$port) == 0} {
      continue
    }
    set budget none
    foreach pattern $patterns {
      if {[string match $pattern $port]} {
        set budget $pattern
        set used($pattern) 1
      }
    }
    if {$budget eq "none"} {
      incr unbudgeted
    }
    set through {}
    if {[llength $driver_from($port)]} {
      lappend through "from [join $driver_from($port) ,]"
    }
    if {[llength $receiver_to($unit,$port)]} {
      lappend through "to [join $receiver_to($unit,$port) ,]"
    }
    puts [format "%-18s %-8s %6d %-8s %6d  %-8s %s" $port $driver($port) $driver_cells($port) \
      $unit $receiver_cells($unit,$port) $budget [join $through "; "]]
  }
}

# A line that budgets no such net is left over from an older design
set unused 0
foreach pattern $patterns {
  if {![info exists used($pattern)]} {
    puts "ports: settle $pattern matches no net with logic at both ends"
    incr unused
  }
}
if {$unbudgeted || $unused} {
  error "ports: $unbudgeted nets without a budget and $unused budgets without a net in syn/constraints.sdc"
}
