# Block static timing

set out $::env(SYN_OUT)
set top $::env(SYN_TOP)
set input_block 4000
if {[info exists ::env(SYN_INPUT_BLOCK)]} {
  set input_block $::env(SYN_INPUT_BLOCK)
}

# Read the libraries and the netlist
suppress_msg 1212
foreach lib $::env(SYN_LIBS) {
  read_liberty $lib
}
set netlist $out/netlist.v
if {[info exists ::env(SYN_NETLIST)]} {
  set netlist $::env(SYN_NETLIST)
}
read_verilog $netlist
link_design $top

# Read the constraints and hold back the input delays
# OpenSTA gives every input delay arrival tags of its own, and with tens of
# thousands of input ports the first timing update grows far faster than
# the port count. A caller can therefore time the inputs one block of ports
# at a time, in runs of their own, which times every path as one run would.
set input_delays {}
rename set_input_delay sdc_set_input_delay
proc set_input_delay {args} {
  lappend ::input_delays $args
}
read_sdc [file join [file dirname [info script]] constraints.sdc]
rename set_input_delay {}
rename sdc_set_input_delay set_input_delay

set blocks 1
foreach delay $input_delays {
  set ports [llength [lindex $delay end]]
  set blocks [expr {max($blocks, ($ports + $input_block - 1) / $input_block)}]
}

# Apply the input delays to the ports from first to last of each list
proc apply_inputs {first last} {
  foreach delay $::input_delays {
    set ports [lrange [lindex $delay end] $first $last]
    if {[llength $ports] > 0} {
      set_input_delay {*}[lrange $delay 0 end-1] $ports
    }
  }
}

# Stop after the input slews of the models when only they are wanted
if {[info exists ::env(SYN_SLEWS_ONLY)]} {
  source [file join [file dirname [info script]] sta_slews.tcl]
  exit
}

# Group paths by block boundary
# A group with no pin at one end is left out, because OpenSTA refuses it.
set groups {}
foreach {name from to} [list \
    reg2reg [all_registers -clock_pins] [all_registers -data_pins] \
    in2reg [all_inputs -no_clocks] [all_registers -data_pins] \
    reg2out [all_registers -clock_pins] [all_outputs] \
    in2out [all_inputs -no_clocks] [all_outputs]] {
  if {[llength $from] > 0 && [llength $to] > 0} {
    group_path -name $name -from $from -to $to
    lappend groups $name
  }
}

# Time one block of inputs when a block is given
# Block -1 applies no input delay and times the paths from registers, and
# each other block times the paths from its own inputs. The caller takes the
# worst path of each group and the worst slack of each failing endpoint over
# all blocks.
if {[info exists ::env(SYN_INPUT_BLOCK_INDEX)]} {
  set block $::env(SYN_INPUT_BLOCK_INDEX)
  set block_groups {in2reg in2out}
  if {$block < 0} {
    puts "input blocks $blocks"
    check_setup -verbose -no_clock -multiple_clock -loops -generated_clocks
    set block_groups {reg2reg reg2out}
  } else {
    apply_inputs [expr {$block * $input_block}] [expr {($block + 1) * $input_block - 1}]
  }
  foreach group $block_groups {
    if {[lsearch -exact $groups $group] < 0} {
      continue
    }
    report_checks -path_delay max -path_group $group -digits 1 -fields {fanout}
    foreach path [find_timing_paths -path_delay max -path_group $group -slack_max 0 \
                    -group_path_count 1000000 -endpoint_path_count 1] {
      puts "failing [get_full_name [get_property $path endpoint]] [get_property $path slack]"
    }
  }
  puts "block done"
  exit
}
apply_inputs 0 end
check_setup -verbose

# Report the worst setup paths
report_checks -path_delay max -digits 1 -fields {fanout}
report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -format end
report_worst_slack -max -digits 1
report_tns -digits 1
set violators [find_timing_paths -path_delay max -slack_max 0 -group_path_count 1000000 \
                 -endpoint_path_count 1]
puts "violating endpoints [llength $violators]"
