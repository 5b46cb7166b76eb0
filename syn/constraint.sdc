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
#   ptd_llr_store_flat  660 ps on the 393 um die of 30 % utilization, on
#                       placement parasitics after clock-tree synthesis. The
#                       tree reaches its 199 flops at 675 to 790 ps (mean
#                       711) and its 16 macros at 654 to 683 ps. The tail
#                       outputs fail hold at the fast corner above 620 ps,
#                       more of them the higher it is (91 by up to 66.7 ps
#                       at the flop mean), so the value lies near the low
#                       end of the tree. Before repair, 28 of those outputs
#                       failed hold by up to 16.2 ps. After repair (40
#                       buffers) setup passes by 62.1 ps and hold by 0.2 ps.
#   ptd_array_glue_flat 390 ps over 4,573 flops (365 to 418 ps) and 382 ps
#                       over its 16 macros on the 148 um die, on placement
#                       parasitics after clock-tree synthesis. Without it,
#                       5,265 endpoints failed hold by up to 258 ps and hold
#                       repair stopped at its buffer limit. With it, none
#                       failed setup or hold on the same parasitics.
#   ptd_agu_table_flat  650 ps on the 292 um die with its macros placed by
#                       script, on placement parasitics after clock-tree
#                       synthesis. The tree reaches its 7,006 flops at 607
#                       to 896 ps (mean 660) and its 96 macros at 556 to
#                       728 ps (mean 650). The 208 lane read flops above the
#                       macros take the late end, from 760 ps. Setup passes
#                       from 560 to 680 ps (+162.6 ps at 650), and the worst
#                       port hold path is least between 640 and 660 ps.
#                       Before repair at 650 ps, 81 endpoints fail hold: 22
#                       load outputs by up to 50.5 ps, 2 read_beat inputs by
#                       up to 43.8 ps, 52 macro write inputs by up to
#                       32.5 ps and 5 flops by up to 2.9 ps. These figures
#                       are from the placement made at 600 ps.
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
#   ptd_ext_banks_flat, ptd_ext_sets_flat
#                       600 ps, taken over from the whole store before it
#                       was split and not yet measured on either piece. On
#                       the store's 290 um die of 38 % utilization, on
#                       placement parasitics after clock-tree synthesis with
#                       one leaf buffer per macro, the tree reached its 3,944
#                       flops at 583 to 723 ps (mean 613) and its 176 macros
#                       at 536 to 725 ps, and setup passed from 500 to 700 ps.
#   ptd_derm_expand_flat
#                       240 ps over 1,170 flops (226 to 252 ps) on the 89 um
#                       die, on placement parasitics after clock-tree
#                       synthesis. Without it, 325 endpoints failed hold by up
#                       to 103 ps. Setup and hold both pass from 200 to 300 ps
#                       (+236.3 and +51.2 ps at 240).
#   ptd_derm_wb_flat    250 ps over 2,768 flops (235 to 261 ps) on the 92 um
#                       die, measured the same way. Without it, 695 endpoints
#                       failed hold by up to 114 ps. Setup and hold both pass
#                       from 200 to 300 ps (+202.4 and +38.0 ps at 250).
#   ptd_enc_core_flat   225 ps over 1,749 flops (212 to 243 ps) on the 78 um
#                       die, measured the same way. Without it, 1,052
#                       endpoints failed hold by up to 103 ps. Setup and hold
#                       both pass from 200 to 280 ps (+518.3 and +28.1 ps at
#                       225).
#   ptd_dma_body_flat   300 ps over 4,536 flops (283 to 311 ps) on the 113 um
#                       die, measured the same way. Without it, 858 endpoints
#                       failed hold by up to 161 ps. Setup and hold both pass
#                       from 300 to 350 ps (+383.0 and +23.5 ps at 300).
#   ptd_enc_seen        250 ps over 3,073 flops (238 to 256 ps) on the 91 um
#                       die, measured the same way. Without it, 8 endpoints
#                       failed hold by up to 29 ps. Setup and hold both pass
#                       from 200 to 300 ps (+480.6 and +64.6 ps at 250).
#   ptd_enc_output_flat 370 ps over 4,056 flops (356 to 390 ps) and 365 ps
#                       over its 11 macros on the 134 um die, measured the same
#                       way. Without it, 1,810 endpoints failed hold by up to
#                       243 ps. From 300 to 400 ps setup passes (+380.4 ps at
#                       350) and the same 39 internal endpoints fail hold by up
#                       to 16 ps, left to hold repair.
#   ptd_dma_rd_clients_flat
#                       450 ps on the 166 um die, measured the same way. The
#                       tree reaches its 7,110 flops at 456 to 505 ps (mean
#                       478) and its 20 macros at 399 to 534 ps. Without it,
#                       4,164 endpoints failed hold by up to 426 ps. From 350
#                       to 550 ps setup passes (+481.0 ps) and the worst hold
#                       path is an internal one of -88.6 ps. At 450 ps the
#                       fewest endpoints fail hold (27), left to hold repair.
#   ptd_encoder_body_flat
#                       400 ps on the 160 um die, measured the same way. The
#                       tree reaches its 6,561 flops at 413 to 479 ps (mean
#                       433) and its 20 macros at 349 to 437 ps. Without it,
#                       22 endpoints failed setup by up to 106 ps and 6,529
#                       failed hold by up to 332 ps. Setup and hold both pass
#                       from 350 to 400 ps (+294.3 and +48.0 ps at 400).
set piece_latency {
  ptd_derm_body_flat      220
  ptd_llr_store_flat      660
  ptd_array_glue_flat     390
  ptd_agu_table_flat      650
  ptd_job_queue_flat      400
  ptd_dma_wr_clients_flat 340
  ptd_ext_banks_flat      600
  ptd_ext_sets_flat       600
  ptd_derm_expand_flat    240
  ptd_derm_wb_flat        250
  ptd_enc_core_flat       225
  ptd_dma_body_flat       300
  ptd_enc_seen            250
  ptd_enc_output_flat     370
  ptd_dma_rd_clients_flat 450
  ptd_encoder_body_flat   400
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
