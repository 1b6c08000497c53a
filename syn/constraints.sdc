# Timing constraints: one clock near 600 MHz (ASAP7 units are ps)

set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports clk]

# Setup gets 50 ps for cycle jitter and for the skew we cannot see before
# the clock tree exists. Hold compares two flops on the same edge, so jitter
# cancels and the propagated tree already holds the skew. The 10 ps left is
# margin for the extraction.
set_clock_uncertainty -setup 50 [get_clocks core_clock]
set_clock_uncertainty -hold 10 [get_clocks core_clock]

set reset_port [get_ports rst_n]
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_n"} {
    lappend data_inputs $port
  }
}
set data_outputs [all_outputs]

# The flops on the far side of a port hang off the same balanced clock tree
# as ours, so port delays are measured from the clock at one of our own
# flops. Without that reference an input would be launched before our tree's
# insertion delay and every input flop would need hold buffers that the real
# chip does not.
set reference_pin {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match "*DFF*" [get_property [get_cells -of_objects $pin] ref_name]]} {
    set reference_pin $pin
    break
  }
}
set reference {}
if {[llength $reference_pin]} {
  set reference [list -reference_pin $reference_pin]
}

# Every unit port faces a flop in a neighbouring unit or, at the block edge,
# in the system. A late input is that flop's clock-to-output at the slow
# corner (about 60 ps) plus a buffered top-level route across the block
# (about 400 ps), 0.30 of the period. An early input is the same flop at the
# fast corner over the shortest route, about 35 ps or 0.02 of the period.
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock {*}$reference $data_inputs
set_input_delay -min [expr {$clk_period * 0.02}] -clock core_clock {*}$reference $data_inputs

# Outputs mirror the inputs: the route and the neighbour's setup time take
# 0.30 of the period. The minimum is negative, so an output must hold for
# 0.02 of the period after the edge to cover the neighbour's hold time.
set_output_delay -max [expr {$clk_period * 0.30}] -clock core_clock {*}$reference $data_outputs
set_output_delay -min [expr {-$clk_period * 0.02}] -clock core_clock {*}$reference $data_outputs

# A unit's rst_n comes from the reset synchronizer's flop in tn_top through
# the top-level share of the reset tree, so it gets the data budget.
set_input_delay -max [expr {$clk_period * 0.30}] -clock core_clock {*}$reference $reset_port
set_input_delay -min [expr {$clk_period * 0.02}] -clock core_clock {*}$reference $reset_port

set_load 2.0 $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [concat $data_inputs $reset_port]

# Reset exceptions. The asynchronous reset reaches every flop on one net
# until placement buffers it, so its recovery and removal checks mean
# nothing before then and would send the early repair steps after a single
# unbuffered net. We leave the reset out here, and syn/reset_timing.tcl
# times it again from clock tree synthesis on. In tn_top, rst_n only enters
# the synchronizer, which exists to make its release safe, so that port
# stays untimed there.
set_false_path -from $reset_port
set reset_sync [get_cells -quiet -hierarchical *u_reset_sync*sync_q*]
if {[llength $reset_sync]} {
  set_false_path -from $reset_sync
}
