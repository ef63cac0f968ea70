# CLOCK
# The flow reads the period from the line below for ABC, so it stays a plain number.
set clk_period 1739
create_clock -name clk -period $clk_period [get_ports clk_i]
# Setup margin covers skew and jitter before the clock tree exists.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# PORT DELAYS
# Neighbouring blocks register their side of every port, so a third of the
# period is given to the wire and logic outside. The minimum is one flop's
# clock-to-output at the fast corner.
set io_max [expr {$clk_period / 3.0}]
set io_min 20

# Port delays refer to a virtual clock whose latency stands for the insertion
# delay that the neighbouring flops share with ours. It is zero while the
# clock is ideal. The layout flow sets GSK_IO_LATENCY to a unit's tree delay
# between the corners, because against a zero latency every input would need
# about 100 ps of hold buffering once the tree is built.
set io_latency 0
if {[info exists ::env(GSK_IO_LATENCY)]} {
  set io_latency $::env(GSK_IO_LATENCY)
}
create_clock -name clk_io -period $clk_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_uncertainty -setup 50 [get_clocks clk_io]
set_clock_uncertainty -hold 20 [get_clocks clk_io]

set_input_delay -max $io_max -clock clk_io [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk_io [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk_io [all_outputs]
set_output_delay -min $io_min -clock clk_io [all_outputs]

# EXCEPTIONS
# rst_ni asserts asynchronously and is released by a synchronizer in the
# enclosing system, so no path from it is a single-cycle path.
set_false_path -from [get_ports rst_ni]
