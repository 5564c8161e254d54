# Timing constraints, ASAP7 (ps)

set clk_period 2083
if {[info exists ::env(CLOCK_PERIOD_PS)]} {
  set clk_period $::env(CLOCK_PERIOD_PS)
}
set io_fraction 0.3
if {[info exists ::env(IO_FRACTION)]} {
  set io_fraction $::env(IO_FRACTION)
}

# Port budgets
# The neighbouring block gets the same share of the cycle at each side. Its
# flops are clocked through a tree as deep as this block's, about 150 ps at
# the slow corner, so the earliest input change is taken as 200 ps after
# the ideal edge. The negative minimum output delay is the hold time of a
# neighbouring flop, which must balance its own insertion delay.
set input_max [expr {$io_fraction * $clk_period}]
set input_min 200
set output_max [expr {$io_fraction * $clk_period}]
set output_min -20

# Core clock
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Reset
# The reset comes from a synchronizer flop and is released on a clock edge,
# so layout times it like any other input once the flow has buffered it.
# Synthesis alone leaves it out (SYNTH_RESET_UNTIMED), because its net has
# no buffer tree before placement and would set every recovery check.
if {[info exists ::env(SYNTH_RESET_UNTIMED)] && $::env(SYNTH_RESET_UNTIMED)} {
  set_false_path -from [get_ports rst_ni]
}

# The fabric top feeds its reset port only to the synchronizer, whose flops
# take it asynchronously and release it two edges later, so the port itself
# has no timing relation to the clock.
if {[info exists ::env(DESIGN_NAME)] && [string match msf_fabric_cell* $::env(DESIGN_NAME)]} {
  set_false_path -from [get_ports rst_ni]
}
