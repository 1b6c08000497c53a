# Timing constraints: one clock near 600 MHz (ASAP7 units are ps)

set clk_period 1667
create_clock -name core_clock -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks core_clock]

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Port budgets assume a registered neighbour on each side, so a port may use
# at most 30 percent of the period in the surrounding logic.
set_input_delay -max [expr $clk_period * 0.30] -clock core_clock $data_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock core_clock $data_inputs
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock $data_outputs
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock $data_outputs

set_load 2.0 $data_outputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
