# 320 MHz, in picoseconds
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk_i]

# Neighbours' flops sit at the end of a clock tree like this block's, so the port delays carry an
# estimate of its insertion delay. Without it a propagated clock puts every input 150 to 300 ps late
# for hold, which no neighbour would be. 150 ps is the routed insertion delay at the fast corner,
# where an estimate above it fails hold on the outputs. The estimate is also the clock latency before
# the tree is built, so that timing before placement is the same as with no latency at all.
set clk_latency 150
set_clock_latency $clk_latency [get_clocks clk]

# A fifth of the period is left for the neighbours' clock-to-output, setup and wiring. Inputs hold
# for at least a fast flop's clock-to-output after the edge, and outputs need no hold margin.
set_input_delay -clock clk -network_latency_included -max \
  [expr {$clk_latency + 0.20 * $clk_period}] [all_inputs -no_clocks]
set_input_delay -clock clk -network_latency_included -min \
  [expr {$clk_latency + 0.02 * $clk_period}] [all_inputs -no_clocks]
set_output_delay -clock clk -network_latency_included -max \
  [expr {0.20 * $clk_period - $clk_latency}] [all_outputs]
set_output_delay -clock clk -network_latency_included -min [expr {-$clk_latency}] [all_outputs]

# Inputs come from a small buffer. The outputs carry no load here, because with any load on them
# (1 or 4 fF, for setup alone or for both checks) hold repair on the registered outputs of the
# scheduler unit stopped at the resizer's buffer limit in clock tree synthesis, where the unloaded
# outputs needed 82 buffers. syn/timing.tcl and syn/check_pnr.tcl put 4 fF on every output for
# setup, and hold is checked unloaded, which is the harder case.
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]

# In the block tops the reset port reaches only the reset synchronizer, whose flops are cleared and
# released asynchronously by design, so that path is not timed. A unit laid out alone takes the
# reset port on the clear pin of every flop, so its recovery and removal are timed from the port.
set reset_port [get_ports -quiet rst_ni]
if {[llength $reset_port] > 0 && [current_design] in {sch_top sch_jtp_top}} {
  set_false_path -from $reset_port
}
