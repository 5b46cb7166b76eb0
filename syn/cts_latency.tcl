# =============================================================================
# cts_latency.tcl : virtual clock on the built tree, then repair
# =============================================================================
# Sourced as POST_CTS_TCL. The flow's own repair in clock-tree synthesis is
# skipped (SKIP_CTS_REPAIR_TIMING), because it would fix hold against the
# ideal latency of the virtual clock.
#
# A virtual clock keeps one source latency at every corner, and the tree is
# about twice as fast at BC as at WC. It takes the midpoint of the mean
# arrival at the two corners, so that the difference is shared between the
# hold of the outputs at BC and the hold of the inputs at WC. Both pieces of a
# boundary are built on the same rule, so the two sides still meet.
set_propagated_clock [all_clocks]

# Mean clock arrival per corner
set late  0.0
set early 0.0
set sinks 0
foreach pin [all_registers -clock_pins] {
  set late_arrival  [get_property $pin arrival_max_rise]
  set early_arrival [get_property $pin arrival_min_rise]
  if { [string is double -strict $late_arrival] && [string is double -strict $early_arrival] } {
    set late  [expr { $late + $late_arrival }]
    set early [expr { $early + $early_arrival }]
    incr sinks
  }
}
if { $sinks == 0 || $late <= 0.0 || $early <= 0.0 } {
  error "cts_latency.tcl: no clock arrival on the register clock pins"
}
set late    [expr { $late / $sinks }]
set early   [expr { $early / $sinks }]
set latency [expr { round(($late + $early) / 2.0) }]
puts [format "cts_latency: io_clock source latency %d ps, mean arrival %.1f ps late and %.1f ps early over %d clock pins" \
  $latency $late $early $sinks]

set_clock_latency -source $latency [get_clocks io_clock]

# Repair
repair_timing_helper
set result [catch { detailed_placement } message]
if { $result != 0 } {
  error "cts_latency.tcl: detailed placement failed: $message"
}
check_placement -verbose
