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
set_input_delay -max $io_max -clock clk [all_inputs -no_clocks]
set_input_delay -min $io_min -clock clk [all_inputs -no_clocks]
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# EXCEPTIONS
# rst_ni asserts asynchronously and is released by a synchronizer in the
# enclosing system, so no path from it is a single-cycle path.
set_false_path -from [get_ports rst_ni]
