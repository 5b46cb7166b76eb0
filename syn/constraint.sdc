# =============================================================================
# constraint.sdc : 450 MHz clock and port delays
# =============================================================================
set clk_period 2222
set clk_port [get_ports clk]
create_clock -name core_clock -period $clk_period $clk_port

set inputs [delete_from_list [all_inputs] $clk_port]

# Ports carry separate maximum and minimum delays
set_input_delay  -max [expr $clk_period * 0.30] -clock core_clock $inputs
set_input_delay  -min [expr $clk_period * 0.05] -clock core_clock $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock core_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock core_clock [all_outputs]
