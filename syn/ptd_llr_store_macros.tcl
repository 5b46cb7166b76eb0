# =============================================================================
# ptd_llr_store_macros.tcl : macro placement of the channel store
# =============================================================================
# The two halves of each bank face each other across a channel, because the
# decode data of a bank is a 2:1 mux of their read buses and every macro has
# its pins on one edge. The bank pairs stand in two rows of four, back to
# back, with a gap between the rows. The top row is flipped, so that the
# address pins and clock pin of every macro face the gap, next to the load
# controls and the registers, and the read pins face the nearest die edge,
# where the decode data of its bank leaves.
set macro_width  33.25
set macro_height 84.0
set channel      16.0
set gap          20.0
set pairs        4

set pitch        [expr { 2 * $macro_width + $channel }]
set block_width  [expr { $pairs * $pitch }]
set block_height [expr { 2 * $macro_height + $gap }]

set block      [ord::get_db_block]
set micron     [expr { double([$block getDbUnitsPerMicron]) }]
set core       [$block getCoreArea]
set core_left  [expr { [$core xMin] / $micron }]
set core_right [expr { [$core xMax] / $micron }]
set core_low   [expr { [$core yMin] / $micron }]
set core_high  [expr { [$core yMax] / $micron }]
if { $block_width > $core_right - $core_left || $block_height > $core_high - $core_low } {
  error "ptd_llr_store_macros: block of $block_width x $block_height um does not fit the core"
}
set left   [expr { round(($core_left + $core_right - $block_width) / 2.0) }]
set bottom [expr { round(($core_low + $core_high - $block_height) / 2.0) }]

# Macro of each half and bank, found by name because the netlist keeps the
# brackets of the generate blocks escaped
set index {\\?\[(\d+)\\?\]}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { ![regexp "g_half${index}\\.g_bank${index}\\." $name -> half bank] } {
    error "ptd_llr_store_macros: no place for macro $name"
  }
  set macro($half,$bank) $name
}

# Row, its first bank and the orientations of half 0 (pins right) and half 1
# (pins left)
set rows [list \
  [list $bottom 0 MY R0] \
  [list [expr { $bottom + $macro_height + $gap }] 4 R180 MX]]

foreach row $rows {
  lassign $row y first even odd
  for { set pair 0 } { $pair < $pairs } { incr pair } {
    set bank [expr { $first + $pair }]
    set x    [expr { $left + $pair * $pitch }]
    place_macro -macro_name $macro(0,$bank) -location [list $x $y] -orientation $even
    place_macro -macro_name $macro(1,$bank) \
      -location [list [expr { $x + $macro_width + $channel }] $y] -orientation $odd
  }
}

# Ports
# The decode tail is a mux of the tail registers selected by decode_half, a
# pass-through path of a tenth of the period. Its ports and the tail load take
# the left end of the gap, so that the registers and the mux sit beside them.
# The load controls take the right end, next to the address pins.
proc port_names { pattern } {
  set names {}
  foreach port [get_ports $pattern] {
    lappend names [get_full_name $port]
  }
  return $names
}

set gap_low       [expr { $bottom + $macro_height }]
set gap_high      [expr { $gap_low + $gap }]
set tail_ports    [lsort -unique [concat decode_half [port_names decode_tail*] \
                       [port_names load_tail*]]]
set control_ports [concat load_we load_half load_copy load_re load_rhalf load_loaded \
                     decode_release_half [port_names load_free*] [port_names load_bank*] \
                     [port_names load_row*] [port_names load_rbank*] [port_names load_rrow*]]
set_io_pin_constraint -pin_names $tail_ports -region left:${gap_low}-${gap_high}
set_io_pin_constraint -pin_names $control_ports -region right:${gap_low}-${gap_high}
