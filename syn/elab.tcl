# Elaboration check: latches, combinational loops, undriven and multiply driven nets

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

yosys read_slang -Irtl/include --top tn_top {*}$files
yosys hierarchy -check -top tn_top
yosys proc
yosys flatten
yosys opt_clean

# every latch is unintended here
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
yosys check -assert
