# Block timing constraints, ASAP7 (ps)

set period 2083
if {[info exists ::env(CLOCK_PERIOD_PS)]} {
  set period $::env(CLOCK_PERIOD_PS)
}
set io_fraction 0.3
if {[info exists ::env(IO_FRACTION)]} {
  set io_fraction $::env(IO_FRACTION)
}
set io_delay [expr {$io_fraction * $period}]

# Core clock
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 4 [all_outputs]

# Leave the reset out until its tree is built in layout, because the
# unbuffered net would otherwise set every recovery check
set_false_path -from [get_ports rst_ni]
