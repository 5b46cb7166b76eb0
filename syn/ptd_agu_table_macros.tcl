# =============================================================================
# ptd_agu_table_macros.tcl : macro placement of the AGU table RAM
# =============================================================================
# Every macro has its pins on one edge, so the six macros of each sub-bank
# stand in a column and the two parities of a bank face each other across a
# channel. The channel holds the row mux of both columns and the leaf buffers
# of the clock tree, and the column pairs abut back to back. The block sits
# across the middle of the die, with the load path and the seen map below it
# and the lane read rotation above it.
set macro_width  8.36
set macro_height 33.6
set channel      14.0
set rows         6
set banks        8
set load_share   0.64

set pitch        [expr { 2 * $macro_width + $channel }]
set block_width  [expr { $banks * $pitch }]
set block_height [expr { $rows * $macro_height }]

set block      [ord::get_db_block]
set micron     [expr { double([$block getDbUnitsPerMicron]) }]
set core       [$block getCoreArea]
set core_left  [expr { [$core xMin] / $micron }]
set core_right [expr { [$core xMax] / $micron }]
set core_low   [expr { [$core yMin] / $micron }]
set core_high  [expr { [$core yMax] / $micron }]
set spare      [expr { $core_high - $core_low - $block_height }]
set left       [expr { round(($core_left + $core_right - $block_width) / 2.0) }]
set bottom     [expr { round($core_low + $load_share * $spare) }]

# Macro of each sub-bank and row, found by name because the netlist keeps the
# brackets of the generate blocks escaped
set index {\\?\[(\d+)\\?\]}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp "g_ram${index}\\..*g_row${index}" $name -> sub_bank row] } {
    error "ptd_agu_table_macros: no place for macro $name"
  }
  set macro($sub_bank,$row) $name
}

# Sub-bank 2b with its pins on the right, 2b + 1 with its pins on the left
for { set bank 0 } { $bank < $banks } { incr bank } {
  set x [expr { $left + $bank * $pitch }]
  for { set row 0 } { $row < $rows } { incr row } {
    set y [expr { $bottom + $row * $macro_height }]
    place_macro -macro_name $macro([expr { 2 * $bank }],$row) -location [list $x $y] \
      -orientation MY
    place_macro -macro_name $macro([expr { 2 * $bank + 1 }],$row) \
      -location [list [expr { $x + $macro_width + $channel }] $y] -orientation R0
  }
}

# Ports
# The table load and its check take the bottom edge and the lane reads the
# top edge, next to their logic.
source [file join [file dirname [info script]] ptd_port_names.tcl]

set_io_pin_constraint -pin_names [concat [port_names table_rd_*] [port_names load_*]] \
  -region bottom:*
set_io_pin_constraint -pin_names [port_names read_*] -region top:*
