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

# =============================================================================
# Virtual clock on the routed tree
# =============================================================================
# The virtual clock of the port delays takes the midpoint of the mean clock
# arrival at WC and BC, as in syn/cts_latency.tcl, but of the routed tree.
# The tree of clock-tree synthesis is an estimate, and the routed trees came
# out 40 to 120 ps earlier at both corners.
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
  error "signoff.tcl: no clock arrival on the register clock pins"
}
set late    [expr { $late / $sinks }]
set early   [expr { $early / $sinks }]
set latency [expr { round(($late + $early) / 2.0) }]
set_clock_latency -source $latency [get_clocks io_clock]

set report [open $::env(REPORTS_DIR)/signoff.rpt w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "parasitics $parasitics"
puts $report [format "latency %d late %.1f early %.1f" $latency $late $early]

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
# The search returns the worst path of each path group, the core clock for
# paths into flops and the virtual clock for paths to the outputs, so the
# worst of them is taken.
foreach corner $::env(CORNERS) {
  foreach { check delay } { setup max hold min } {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
                 -group_path_count 1]
    if { $paths eq {} } {
      error "no $check path at corner $corner"
    }
    set worst {}
    foreach path $paths {
      set slack [get_property $path slack]
      if { $worst eq {} || $slack < $worst } {
        set worst $slack
      }
    }
    puts $report [format "%s %s %.1f" $check $corner $worst]
  }
}
close $report
