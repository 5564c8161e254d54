# Timing constraints, ASAP7 (ps)

set clk_period 2083
if {[info exists ::env(CLOCK_PERIOD_PS)]} {
  set clk_period $::env(CLOCK_PERIOD_PS)
}

# Core clock
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# Port budgets
# A neighbouring block is laid out by the same flow, so its flops are clocked
# through a tree as deep as this block's own. Every port delay is therefore
# counted from the clock pin of one rising-edge register of this block, whose
# latency the timer takes from the built tree at each corner. Before the tree
# exists that latency is zero. The minimum input delay is the clock-to-output
# of a neighbouring flop, 40 ps, less a skew margin of 20 ps for a neighbouring
# flop clocked ahead of the reference. The minimum output delay is minus the
# hold time of a neighbouring flop, 20 ps, less the same margin.
set skew_margin 20
set input_min [expr {40 - $skew_margin}]
set output_min [expr {-20 - $skew_margin}]

# Read the share of the period that each port may use inside the design
# The neighbour gets the rest as the maximum delay. Block synthesis sets
# IO_FRACTION and times every port with that one neighbour's share instead.
set shares {}
if {[info exists ::env(IO_FRACTION)]} {
  set default_input [expr {1 - $::env(IO_FRACTION)}]
  set default_output $default_input
} else {
  set table [file join [file dirname [file normalize [info script]]] budgets.tsv]
  if {[info exists ::env(PORT_BUDGETS)]} {
    set table $::env(PORT_BUDGETS)
  }
  set design {}
  if {[info exists ::env(DESIGN_NAME)]} {
    set design $::env(DESIGN_NAME)
  }
  set file [open $table]
  foreach line [split [read $file] "\n"] {
    if {$line eq {} || [string index $line 0] eq "#"} {
      continue
    }
    lassign [split $line "\t"] unit port share
    if {$unit eq "*"} {
      set default($port) $share
    } elseif {$unit eq $design} {
      lappend shares $port $share
    }
  }
  close $file
  foreach name {registered_output input} {
    if {![info exists default($name)]} {
      error "constraints: $table has no default share for $name"
    }
  }
  set default_input $default(input)
  set default_output $default(registered_output)
}

# Pick the reference register
# The middle one in name order is taken, so the choice does not depend on the
# tool run. A design without a register of its own is timed from the ideal
# edge.
set reference {}
set register_pins {}
foreach pin [get_pins -quiet [all_registers -rise_clock clk -edge_triggered -clock_pins]] {
  lappend register_pins [get_full_name $pin]
}
if {[llength $register_pins] > 0} {
  set register_pins [lsort $register_pins]
  set reference [list -reference_pin [get_pins [lindex $register_pins [expr {[llength $register_pins] / 2}]]]]
}

# Data ports
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {(1 - $default_input) * $clk_period}] -clock clk {*}$reference $data_inputs
set_input_delay -min $input_min -clock clk {*}$reference $data_inputs
set_output_delay -max [expr {(1 - $default_output) * $clk_period}] -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]

# Give the ports with a row of their own their share
# A row that names no port of the design stops the run, so that a renamed
# port cannot fall back to the default unnoticed.
foreach {port share} $shares {
  set bits [get_ports -quiet $port]
  if {[llength $bits] == 0} {
    error "constraints: no port $port for its budget row"
  }
  set delay [expr {(1 - $share) * $clk_period}]
  foreach bit $bits {
    if {[get_property $bit direction] eq "input"} {
      set_input_delay -max $delay -clock clk {*}$reference $bit
    } else {
      set_output_delay -max $delay -clock clk {*}$reference $bit
    }
  }
}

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
