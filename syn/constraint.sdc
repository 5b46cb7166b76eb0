# =============================================================================
# constraint.sdc : 450 MHz clock and port delays
# =============================================================================
set clk_period  2222
set clk_latency 300
set clk_port    [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

# Port delays are taken from a virtual clock that carries the insertion delay
# of a unit's clock tree, because the unit on the other side of each port
# launches and captures behind a tree of the same depth. Without it every flop
# loaded straight from a port fails hold by the depth of its own tree. The
# core clock has the same ideal latency until the tree is built.
create_clock -name io_clock -period $clk_period
set_clock_latency $clk_latency [get_clocks {core_clock io_clock}]

set inputs [delete_from_list [all_inputs] $clk_port]

# Ports carry separate maximum and minimum delays
set_input_delay  -max [expr $clk_period * 0.30] -clock io_clock $inputs
set_input_delay  -min [expr $clk_period * 0.05] -clock io_clock $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock io_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock io_clock [all_outputs]
