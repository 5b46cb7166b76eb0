# =============================================================================
# ptd_ext_sets_macros.tcl : macro placement of the output sets
# =============================================================================
# Every macro has its pins on one edge, so the macros stand in column pairs
# that face each other across a logic channel and abut back to back. The two
# parities of a bank share a channel in each band, because the natural-order
# reads take both parities of a bank at once. The soft-output sets form the
# bottom band and the hard-decision sets the top band, with room between and
# above them for the read assembly.
set small_width  6.08
set small_height 16.8

set soft_channel 14.56
set hd_channel   12.0
set band_gap     12.0

set soft_pitch [expr { 2 * $small_width + $soft_channel }]
set hd_pitch   [expr { 2 * $small_width + $hd_channel }]
set soft_rows  6
set hd_rows    2

set block_width  [expr { 8 * max($soft_pitch, $hd_pitch) }]
set block_height [expr { $soft_rows * $small_height + $band_gap + $hd_rows * $small_height }]

set block      [ord::get_db_block]
set micron     [expr { double([$block getDbUnitsPerMicron]) }]
set core       [$block getCoreArea]
set core_left  [expr { [$core xMin] / $micron }]
set core_right [expr { [$core xMax] / $micron }]
set core_low   [expr { [$core yMin] / $micron }]
set core_high  [expr { [$core yMax] / $micron }]
if { $block_width > $core_right - $core_left || $block_height > $core_high - $core_low } {
  error "ptd_ext_sets_macros: block of $block_width x $block_height um does not fit the core"
}
set left   [expr { round(($core_left + $core_right - $block_width) / 2.0) }]
set bottom [expr { round(($core_low + $core_high - $block_height) / 2.0) }]

# Macros by group, found by name because the netlist keeps the brackets of
# the generate blocks escaped
set index {\\?\[(\d+)\\?\]}
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp "g_soft\\.u_soft\\.g_set${index}\\.g_bank${index}\\..*g_col${index}" $name -> \
          set bank col] } {
    set soft($bank,$set,$col) $name
  } elseif { [regexp "u_(crc|out)_port\\.g_slice${index}\\." $name -> port slice] } {
    set hd($slice,$port) $name
  } else {
    error "ptd_ext_sets_macros: no place for macro $name"
  }
}

# Column pair of sub-banks 2b (pins right) and 2b + 1 (pins left), the
# macros of each column listed from the bottom
proc place_pair { x y width height channel even odd } {
  for { set row 0 } { $row < [llength $even] } { incr row } {
    set row_y [expr { $y + $row * $height }]
    place_macro -macro_name [lindex $even $row] -location [list $x $row_y] -orientation MY
    place_macro -macro_name [lindex $odd $row] -location \
      [list [expr { $x + $width + $channel }] $row_y] -orientation R0
  }
}

# Soft-output band
# The two sets of each column of the row alternate, because the merge
# register of a sub-bank reads and writes the same bits in either set.
set y $bottom
for { set bank 0 } { $bank < 8 } { incr bank } {
  set column {}
  foreach parity {0 1} {
    set stack {}
    foreach col {0 1 2} {
      foreach set {0 1} {
        lappend stack $soft([expr { 2 * $bank + $parity }],$set,$col)
      }
    }
    lappend column $stack
  }
  set x [expr { $left + $bank * $soft_pitch }]
  place_pair $x $y $small_width $small_height $soft_channel {*}$column
}

# Hard-decision band
set y [expr { $y + $soft_rows * $small_height + $band_gap }]
set hd_left [expr { $left + ($block_width - 8 * $hd_pitch) / 2.0 }]
for { set bank 0 } { $bank < 8 } { incr bank } {
  set column {}
  foreach parity {0 1} {
    set slice [expr { 2 * $bank + $parity }]
    lappend column [list $hd($slice,crc) $hd($slice,out)]
  }
  set x [expr { $hd_left + $bank * $hd_pitch }]
  place_pair $x $y $small_width $small_height $hd_channel {*}$column
}

# Ports
# The set and word inputs of the two hard-decision read ports pass through
# about fifteen levels of address logic to the port registers above the band
# gap. Both ports take the middle of the top edge, the nearest edge to those
# registers.
source [file join [file dirname [info script]] ptd_port_names.tcl]

set middle [expr { ($core_left + $core_right) / 2.0 }]
set_io_pin_constraint -pin_names [concat [port_names crc_rd_*] [port_names out_rd_*]] \
  -region top:[expr { $middle - 40.0 }]-[expr { $middle + 40.0 }]
