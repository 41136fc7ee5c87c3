# Accordion-FEC timing constraints, times in ps (the ASAP7 library unit)

set clk_period 2777
set in_max [expr {0.20 * $clk_period}]
set in_min [expr {0.02 * $clk_period}]
set out_max [expr {0.20 * $clk_period}]
set out_min 0

# Clock
# A block without a clock port (the compaction network) is timed port to port
# against a virtual clock of the same period.
set clk_port [get_ports -quiet clk]
if {[llength $clk_port] > 0} {
  create_clock -name clk -period $clk_period $clk_port
} else {
  create_clock -name clk -period $clk_period
}
set_clock_uncertainty -setup 50 [get_clocks clk]

# Inputs
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $in_max $data_inputs
set_input_delay -clock clk -min $in_min $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Outputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# The reset net gets its buffer tree only in layout, so before that its
# recovery and removal paths would show the fanout of one unbuffered net.
# We time data pins only until then. The integrator releases rst_n
# synchronously to clk.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
