# =============================================================================
# ptd_llr_store_macros.tcl : macro placement of the channel store
# =============================================================================
# The two halves of each bank face each other across a channel, because the
# decode data of a bank is a 2:1 mux of their read buses and every macro has
# its pins on one edge. Banks 0 to 3 share the left channel and banks 4 to 7
# the right one, four high, so the broadcast write data and the read-back mux
# span a compact block in the middle of the die.
set macro_width   33.25
set macro_height  84.0
set channel       40.0
set row_gap       10.0

set block_width  [expr { 4 * $macro_width + 2 * $channel + $row_gap }]
set block_height [expr { 4 * $macro_height + 3 * $row_gap }]
set die          [[ord::get_db_block] getDieArea]
set die_width    [expr { [$die dx] / double([[ord::get_db_block] getDbUnitsPerMicron]) }]
set die_height   [expr { [$die dy] / double([[ord::get_db_block] getDbUnitsPerMicron]) }]
set left         [expr { round(($die_width - $block_width) / 2.0) }]
set bottom       [expr { round(($die_height - $block_height) / 2.0) }]

# Half, first bank, orientation (MY puts the pins on the right edge) and the
# space to the next column
set columns [list \
  [list 0 0 MY $channel] \
  [list 1 0 R0 $row_gap] \
  [list 0 4 MY $channel] \
  [list 1 4 R0 0]]

# Macro of each half and bank, found by name because the netlist keeps the
# brackets of the generate blocks escaped
foreach inst [[ord::get_db_block] getInsts] {
  set name [$inst getName]
  if { [[$inst getMaster] isBlock] && [regexp {g_half\\?\[(\d)\\?\]\.g_bank\\?\[(\d)\\?\]} $name -> half bank] } {
    set macro($half,$bank) $name
  }
}

set x $left
foreach entry $columns {
  lassign $entry half first orient space
  for { set row 0 } { $row < 4 } { incr row } {
    set y [expr { $bottom + $row * ($macro_height + $row_gap) }]
    place_macro -macro_name $macro($half,[expr { $first + $row }]) -location [list $x $y] \
      -orientation $orient
  }
  set x [expr { $x + $macro_width + $space }]
}

# Ports
# The decode tail is a mux of the tail registers selected by decode_half into
# the output register, 96 bits wide. Its ports and the tail load take the left
# edge beside the middle row gap, so that the registers and the mux sit
# together next to them.
source [file join [file dirname [info script]] ptd_port_names.tcl]

set middle     [expr { $bottom + 2 * $macro_height + 1.5 * $row_gap }]
set tail_ports [lsort -unique [concat decode_half [port_names decode_tail*] \
                    [port_names load_tail*]]]
set_io_pin_constraint -pin_names $tail_ports \
  -region left:[expr { $middle - 15.0 }]-[expr { $middle + 15.0 }]
