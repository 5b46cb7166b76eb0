# =============================================================================
# units.tcl : cells, flops, macros and area per unit
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(UNITS_STAGE).odb $::env(UNITS_STAGE).sdc

set block       [ord::get_db_block]
set dbu         [$block getDbUnitsPerMicron]
set expand      [expr { [info exists ::env(UNITS_EXPAND)] ? $::env(UNITS_EXPAND) : {} }]
set reg_min     [expr { [info exists ::env(UNITS_REG_MIN)] ? $::env(UNITS_REG_MIN) : 1024 }]
set report_file $::env(REPORTS_DIR)/units_$::env(UNITS_STAGE).rpt

# =============================================================================
# Tally
# =============================================================================
# Kept modules join with a slash and flattened ones with a dot. Cells of the
# top module itself are counted under (top).
proc unit_of { name expand } {
  if { ![regexp {^([^./]+)[./](.*)$} $name -> unit rest] } {
    return "(top)"
  }
  if { [lsearch -exact $expand $unit] >= 0 && [regexp {^([^./]+)[./]} $rest -> child] } {
    return "$unit/$child"
  }
  return $unit
}

# A register is named by its path without bit and entry indices, keeping the
# indices of generate blocks (g_*) so that copies stay apart
proc register_of { name } {
  regsub {\$_[A-Za-z0-9_]+_$} $name {} name
  regsub -all {((?:^|[./])(?!g_)[A-Za-z0-9_$]*)(?:\\\[[0-9]+\\\])+} $name {\1} name
  return $name
}

array set cells   {}
array set flops   {}
array set macros  {}
array set area    {}
array set storage {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set name   [$inst getName]
  set unit   [unit_of $name $expand]
  if { ![info exists cells($unit)] } {
    set cells($unit)  0
    set flops($unit)  0
    set macros($unit) 0
    set area($unit)   0.0
  }

  incr cells($unit)
  set area($unit) [expr { $area($unit) + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
  if { [$master isBlock] } {
    incr macros($unit)
  } elseif { [$master isSequential] } {
    incr flops($unit)
    incr storage([register_of $name])
  }
}

# =============================================================================
# Report
# =============================================================================
set row_format "  %-36s %10s %10s %7s %14s"
set lines [list "units: $::env(DESIGN_NAME) stage $::env(UNITS_STAGE)" \
  [format $row_format unit cells flops macros "area (um2)"]]

array set total {cells 0 flops 0 macros 0 area 0.0}
foreach unit [lsort [array names cells]] {
  lappend lines [format $row_format $unit $cells($unit) $flops($unit) $macros($unit) \
    [format %.1f $area($unit)]]
  incr total(cells) $cells($unit)
  incr total(flops) $flops($unit)
  incr total(macros) $macros($unit)
  set total(area) [expr { $total(area) + $area($unit) }]
}
lappend lines [format $row_format total $total(cells) $total(flops) $total(macros) \
  [format %.1f $total(area)]]

lappend lines "registers of $reg_min flops or more"
foreach {register count} [lsort -stride 2 -index 1 -integer -decreasing [array get storage]] {
  if { $count < $reg_min } {
    break
  }
  lappend lines [format "  %8d  %s" $count $register]
}

set out [open $report_file w]
foreach line $lines {
  puts $line
  puts $out $line
}
close $out
