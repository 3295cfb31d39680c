current_design sch_top

# 320 MHz, in picoseconds
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# Neighbours are registered on the same clock, and a fifth of the period is left for their
# clock-to-output, setup and wiring. Inputs hold for at least a fast flop's clock-to-output after the
# edge, and outputs need no hold margin.
set_input_delay -clock clk -max [expr {0.20 * $clk_period}] [all_inputs -no_clocks]
set_input_delay -clock clk -min [expr {0.02 * $clk_period}] [all_inputs -no_clocks]
set_output_delay -clock clk -max [expr {0.20 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# No timed path from the reset port, because the reset is asserted asynchronously and released
# through the reset synchronizer.
set_false_path -from [get_ports rst_ni]
