# =============================================================================
# constraint.sdc : 450 MHz clock and port budgets
# =============================================================================
set clk_period 2222
set clk_port   [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# =============================================================================
# Virtual clock
# =============================================================================
# Port delays are taken from a virtual clock, because the piece on the other
# side of each port launches and captures behind a tree of its own. Both
# clocks carry the same ideal latency until the tree is built. After clock-tree
# synthesis syn/cts_latency.tcl gives the virtual clock the clock arrival of
# this piece as source latency, the only latency a virtual clock keeps once
# the flow marks the clocks propagated.
create_clock -name io_clock -period $clk_period
set_clock_latency 300 [get_clocks {core_clock io_clock}]

# =============================================================================
# Port budgets
# =============================================================================
# Every port has one arrival time at its boundary, a fraction of the period.
# The sender meets it (output delay = period - arrival) and the receiver
# starts from it (input delay = arrival), so the two sides of a flop-to-flop
# boundary, and every piece of a pass-through chain, share one period.
#
# A piece finds its pass-through ports from its own netlist. A port that
# reaches or is reached from the other side of the piece through logic alone
# arrives at 0.45 on an input and leaves at 0.55 on an output, every other
# port arrives at 0.55 on an input and leaves at 0.45 on an output. This holds
# at every boundary except between two pass-through ports, and those chains
# take the fractions of the table below on both sides.
set pass_input   0.45
set pass_output  0.55
set flop_input   0.55
set flop_output  0.45

# Reset leaves its synchronizer outside the pieces and takes a quarter period
set reset_input  0.25

# Chains of pass-through pieces, and pass-through paths longer than the 0.10
# of the period left by the fractions above, take their arrivals from the
# piece's own file in syn/budget (PTD_BUDGET). Each boundary of a chain has
# the same arrival in the files of both of its sides.
set chain {}
if { [info exists ::env(PTD_BUDGET)] && $::env(PTD_BUDGET) ne "" } {
  source $::env(PTD_BUDGET)
}

# Earliest change of every port after the edge. The sender holds its outputs
# to it and the receiver counts on it, at both corners.
set hold_floor 25

set inputs  [delete_from_list [all_inputs] $clk_port]
set outputs [all_outputs]

# Pass-through ports
set pass {}
foreach pin [get_fanin -to $outputs -startpoints_only -flat] {
  if { [get_property $pin is_port] } {
    dict set pass [get_full_name $pin] 1
  }
}
foreach pin [get_fanout -from $inputs -endpoints_only -flat] {
  if { [get_property $pin is_port] } {
    dict set pass [get_full_name $pin] 1
  }
}

proc port_arrival { name pass chain default_pass default_flop } {
  foreach { pattern arrival } $chain {
    if { [string match $pattern $name] } {
      return $arrival
    }
  }
  return [expr { [dict exists $pass $name] ? $default_pass : $default_flop }]
}

# Delays
foreach port $inputs {
  set name [get_full_name $port]
  if { $name eq "rst_n" } {
    set arrival $reset_input
  } else {
    set arrival [port_arrival $name $pass $chain $pass_input $flop_input]
  }
  set_input_delay -max [expr { $clk_period * $arrival }] -clock io_clock $port
  set_input_delay -min $hold_floor -clock io_clock $port
}
foreach port $outputs {
  set arrival [port_arrival [get_full_name $port] $pass $chain $pass_output $flop_output]
  set_output_delay -max [expr { $clk_period * (1.0 - $arrival) }] -clock io_clock $port
  set_output_delay -min [expr { -$hold_floor }] -clock io_clock $port
}

# =============================================================================
# Port drive and load
# =============================================================================
# A boundary net is driven by a small buffer of the neighbour and loads a few
# of its gates
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.0 $outputs
