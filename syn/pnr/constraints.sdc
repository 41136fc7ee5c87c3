# Layout constraints of every unit, times in ps

set clk_period 2777
set in_max [expr {0.20 * $clk_period}]
set in_min [expr {0.02 * $clk_period}]
set out_max [expr {0.20 * $clk_period}]
set out_min 0

# Clock
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Inputs
# The reset is timed like the data inputs. The integrator releases rst_n
# synchronously to clk, so its recovery and removal checks hold against the
# same budget once layout has buffered the net.
set inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $in_max $inputs
set_input_delay -clock clk -min $in_min $inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs

# Outputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]
