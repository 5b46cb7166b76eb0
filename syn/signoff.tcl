# =============================================================================
# signoff.tcl : routed nets and slack per corner of a layout
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

if { [file exists $::env(RESULTS_DIR)/6_final.spef] } {
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set parasitics spef
} else {
  estimate_parasitics -global_routing
  set parasitics global_routing
}
set_propagated_clock [all_clocks]

set report [open $::env(REPORTS_DIR)/signoff.rpt w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "parasitics $parasitics"

# =============================================================================
# Routed nets
# =============================================================================
# A net with two or more pins is routed when it has a detailed-route wire
set nets     0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [lsearch {SIGNAL CLOCK} [$net getSigType]] < 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $report "nets $nets routed [expr { $nets - $unrouted }]"

# =============================================================================
# Worst slack per corner
# =============================================================================
foreach corner $::env(CORNERS) {
  foreach { check delay } { setup max hold min } {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
                 -group_path_count 1]
    if { $paths eq {} } {
      error "no $check path at corner $corner"
    }
    puts $report [format "%s %s %.1f" $check $corner \
      [get_property [lindex $paths 0] slack]]
  }
}
close $report
