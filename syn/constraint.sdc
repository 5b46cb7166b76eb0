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

# A piece listed here carries the insertion delay measured on its own tree,
# the mean clock arrival over its flops after clock-tree synthesis at WC, or
# where its flops spread widely a value in that range at which the port paths
# pass setup and hold on the same parasitics. Its
# virtual clock takes it as source latency, because the flow marks every clock
# propagated after clock-tree synthesis and a virtual clock then keeps only its
# source latency. The other pieces keep the ideal latency, so their ports lose
# it from clock-tree synthesis on.
#   ptd_derm_body_flat  220 ps over 2,997 flops (208 to 226 ps) on the 95 um
#                       die of 30 % utilization, on global-routing parasitics.
#                       Its row queue is loaded from ports of the expander
#                       piece, and without the latency hold repair ran out of
#                       buffers there. The 330 ps measured at 15 % left 987
#                       endpoints failing hold by up to 27 ps on this die.
#   ptd_llr_store_flat  620 ps on the 393 um die of 30 % utilization, on
#                       placement parasitics after clock-tree synthesis. The
#                       tree reaches its 199 flops at 684 to 818 ps (mean 709)
#                       and its 16 macros at 650 to 680 ps. Setup and hold
#                       both pass from 600 to 640 ps (+49.4 and +22.9 ps at
#                       620), and the mean left 93 endpoints failing hold by
#                       up to 110 ps at the tail outputs.
#   ptd_array_glue_flat 390 ps over 4,573 flops (365 to 418 ps) and 382 ps
#                       over its 16 macros on the 148 um die, on placement
#                       parasitics after clock-tree synthesis. Without it,
#                       5,265 endpoints failed hold by up to 258 ps and hold
#                       repair stopped at its buffer limit. With it, none
#                       failed setup or hold on the same parasitics.
#   ptd_agu_table_flat  600 ps on the 291 um die, on placement parasitics
#                       after clock-tree synthesis. The tree reaches its
#                       7,006 flops at 556 to 683 ps (mean 589) and its 96
#                       macros at 503 to 740 ps (mean 630). Setup passes from
#                       500 to 600 ps (+35.8 ps at 600). Before repair, 205
#                       endpoints fail hold at 600 ps, 72 of them ports by up
#                       to 45 ps and 133 macro write inputs by up to 86 ps,
#                       and the ports alone pass hold from 525 to 550 ps. On
#                       an earlier placement without the latency, 1,202
#                       endpoints failed hold by up to 467 ps.
#   ptd_job_queue_flat  400 ps on the 147 um die, on placement parasitics after
#                       clock-tree synthesis. The tree reaches its 7,263 flops
#                       at 410 to 459 ps (mean 432) and its 14 macros at 307
#                       to 378 ps. Setup and hold both pass from 300 to 400 ps
#                       (+157.7 and +37.2 ps at 400). Without it, 1,565
#                       endpoints failed hold by up to 296 ps.
#   ptd_dma_wr_clients_flat
#                       340 ps over 3,392 flops (326 to 358 ps) and 321 ps
#                       over its 14 macros on the 116 um die, on placement
#                       parasitics after clock-tree synthesis. Without it,
#                       3,147 endpoints failed hold by up to 204 ps and hold
#                       repair stopped at its buffer limit. With it, 191
#                       failed hold by up to 12 ps before repair.
#   ptd_ext_store_flat  880 ps on the 381 um die of 22 % utilization, on
#                       placement parasitics after clock-tree synthesis. Its
#                       tree reaches 3,944 flops at 829 to 1,140 ps (mean 885)
#                       and 176 macros at 725 to 1,045 ps. Setup passes from
#                       400 to 1,000 ps, but about 4,000 endpoints still fail
#                       hold before repair at any latency (at best by 147 ps
#                       from 850 to 900 ps), so hold repair has to close them.
set piece_latency {
  ptd_derm_body_flat      220
  ptd_llr_store_flat      620
  ptd_array_glue_flat     390
  ptd_agu_table_flat      600
  ptd_job_queue_flat      400
  ptd_dma_wr_clients_flat 340
  ptd_ext_store_flat      880
}
set piece [expr { [info exists ::env(DESIGN_NAME)] ? $::env(DESIGN_NAME) : "" }]
if { [dict exists $piece_latency $piece] } {
  set clk_latency [dict get $piece_latency $piece]
  set_clock_latency $clk_latency [get_clocks core_clock]
  set_clock_latency -source $clk_latency [get_clocks io_clock]
} else {
  set_clock_latency $clk_latency [get_clocks {core_clock io_clock}]
}

set inputs [delete_from_list [all_inputs] $clk_port]

# Ports carry separate maximum and minimum delays
set_input_delay  -max [expr $clk_period * 0.30] -clock io_clock $inputs
set_input_delay  -min [expr $clk_period * 0.05] -clock io_clock $inputs
set_output_delay -max [expr $clk_period * 0.30] -clock io_clock [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock io_clock [all_outputs]
