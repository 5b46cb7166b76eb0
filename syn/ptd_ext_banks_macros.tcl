# =============================================================================
# ptd_ext_banks_macros.tcl : macro placement of the extrinsic sub-banks
# =============================================================================
# Every macro has its pins on one edge, so the macros stand in column pairs
# that face each other across a logic channel and abut back to back. The two
# parities of a bank share a channel, because the bank's reads and writes
# come in for both at once.
set ext_width  8.36
set ext_height 33.6
set channel    10.0
set rows       3

set pitch        [expr { 2 * $ext_width + $channel }]
set block_width  [expr { 8 * $pitch }]
set block_height [expr { $rows * $ext_height }]

set block      [ord::get_db_block]
set micron     [expr { double([$block getDbUnitsPerMicron]) }]
set core       [$block getCoreArea]
set core_left  [expr { [$core xMin] / $micron }]
set core_right [expr { [$core xMax] / $micron }]
set core_low   [expr { [$core yMin] / $micron }]
set core_high  [expr { [$core yMax] / $micron }]
if { $block_width > $core_right - $core_left || $block_height > $core_high - $core_low } {
  error "ptd_ext_banks_macros: block of $block_width x $block_height um does not fit the core"
}
set left   [expr { round(($core_left + $core_right - $block_width) / 2.0) }]
set bottom [expr { round(($core_low + $core_high - $block_height) / 2.0) }]

# Macros by sub-bank and row, found by name because the netlist keeps the
# brackets of the generate blocks escaped
set index {\\?\[(\d+)\\?\]}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp "g_bank${index}\\..*g_row${index}" $name -> bank row] } {
    set ext($bank,$row) $name
  } else {
    error "ptd_ext_banks_macros: no place for macro $name"
  }
}

# Sub-bank 2b with its pins right and 2b + 1 with its pins left, rows from
# the bottom
for { set bank 0 } { $bank < 8 } { incr bank } {
  set x [expr { $left + $bank * $pitch }]
  for { set row 0 } { $row < $rows } { incr row } {
    set y [expr { $bottom + $row * $ext_height }]
    place_macro -macro_name $ext([expr { 2 * $bank }],$row) -location [list $x $y] -orientation MY
    place_macro -macro_name $ext([expr { 2 * $bank + 1 }],$row) \
      -location [list [expr { $x + $ext_width + $channel }] $y] -orientation R0
  }
}
