# One level of hierarchical timing

set module $::env(SYN_LEVEL_MODULE)

# Read the libraries, the models below and the netlist of this level
suppress_msg 1212
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SYN_NETLIST)
link_design $module

# Read the constraints without the input driving cell and port delays
# The parent drives each input through its own cell and times that delay, so
# the model's input arcs start from an ideal driver with a nominal slew.
# Without port delays a path from or to a port is unconstrained here, and
# the parent times it through the model. The delays are never set and
# removed again, because OpenSTA keeps the worst slack of the removed paths
# and crashes on some modules when the delays refer to a register clock pin.
foreach command {set_driving_cell set_input_delay set_output_delay} {
  rename $command sdc_$command
  proc $command {args} {}
}
read_sdc [file join [file dirname [info script]] constraints.sdc]
foreach command {set_driving_cell set_input_delay set_output_delay} {
  rename $command {}
  rename sdc_$command $command
}
set_input_transition $::env(SYN_LEVEL_SLEW) [all_inputs -no_clocks]

# Apply the slews that the parent drives, where a pass above has found them
if {[info exists ::env(SYN_LEVEL_SLEWS)]} {
  set slews [open $::env(SYN_LEVEL_SLEWS)]
  foreach line [split [string trim [read $slews]] "\n"] {
    lassign $line pin slew
    set_input_transition $slew [get_ports $pin]
  }
  close $slews
}
check_setup -verbose -no_clock -multiple_clock -loops -generated_clocks

# Stop after the input slews of the models when only they are wanted
if {[info exists ::env(SYN_SLEWS_ONLY)]} {
  source [file join [file dirname [info script]] sta_slews.tcl]
  exit
}

# Time the paths that start and end inside
report_checks -path_delay max -digits 1 -fields {fanout}
report_worst_slack -max -digits 1
report_tns -digits 1
set violators [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
                 -endpoint_path_count 1]
puts "violating endpoints [llength $violators]"

# Time hold inside, for the fast corner run
if {[info exists ::env(SYN_LEVEL_HOLD)] && $::env(SYN_LEVEL_HOLD)} {
  report_checks -path_delay min -digits 1 -fields {fanout}
  report_worst_slack -min -digits 1
}

# Write the model
# Every arc starts at an input with zero delay, and every output delay is a
# table over the load that the parent will present.
write_timing_model -library_name $::env(SYN_LEVEL_LIBRARY) -cell_name $module \
  $::env(SYN_LEVEL_MODEL)
puts "model written"
