# =============================================================================
# timing.tcl : setup summary of one flow stage at WC
# =============================================================================
source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(TIMING_STAGE).odb $::env(TIMING_STAGE).sdc

set report_file $::env(REPORTS_DIR)/timing_$::env(TIMING_STAGE).rpt

# Before placement the reset net is unbuffered, so its slew would swamp every
# report. Reset is timed from placement on, with estimated wires.
if { [string match {[12]_*} $::env(TIMING_STAGE)] } {
  set_false_path -from [get_ports rst_n]
} else {
  estimate_parasitics -placement
}

# =============================================================================
# Path lines
# =============================================================================
# Depth counts cell outputs after the launching register or port
proc report_path_line { path_end } {
  set points [get_property $path_end points]
  set depth  -1
  foreach point $points {
    set pin [get_property $point pin]
    if { [get_property $pin direction] eq "output"
         && ![get_property $pin is_port] } {
      incr depth
    }
  }

  set delay [get_property [lindex $points end] arrival]
  if { [get_property [get_property [lindex $points 0] pin] is_port] } {
    incr depth
    set delay [expr { $delay - [get_property [lindex $points 0] arrival] }]
  }

  puts [format "  %-8.1f %-8.1f %-5d %s -> %s" \
    [get_property $path_end slack] $delay $depth \
    [get_full_name [get_property $path_end startpoint]] \
    [get_full_name [get_property $path_end endpoint]]]
}

proc report_paths { title path_ends } {
  puts $title
  puts [format "  %-8s %-8s %-5s %s" "slack" "delay" "depth" "start -> end"]
  foreach path_end $path_ends {
    report_path_line $path_end
  }
}

# =============================================================================
# Summary
# =============================================================================
set cells [llength [[ord::get_db_block] getInsts]]
set worst [expr { [sta::worst_slack_cmd max] * 1e12 }]
set tns   [expr { [sta::total_negative_slack_cmd max] * 1e12 }]
set fails [sta::endpoint_violation_count max]

puts "timing: $::env(DESIGN_NAME) stage $::env(TIMING_STAGE)"
puts [format "  %-18s %d"       "cells"             $cells]
puts [format "  %-18s %.1f ps"  "worst slack"       $worst]
puts [format "  %-18s %.1f ps"  "total negative"    $tns]
puts [format "  %-18s %d"       "failing endpoints" $fails]

# =============================================================================
# Worst paths
# =============================================================================
report_paths "worst endpoints" \
  [find_timing_paths -path_delay max -group_path_count 5 \
     -endpoint_path_count 1 -sort_by_slack -corner WC]
report_paths "worst register to register" \
  [find_timing_paths -path_delay max -from [all_registers] \
     -to [all_registers -data_pins] -corner WC]
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout slew cap} -digits 1 -corner WC > $report_file

# Register groups named in TIMING_FOCUS (pin patterns)
if { [info exists ::env(TIMING_FOCUS)] } {
  foreach pattern $::env(TIMING_FOCUS) {
    set pins [get_pins -hierarchical $pattern]
    report_paths "worst register path to $pattern ([llength $pins] pins)" \
      [find_timing_paths -path_delay max -from [all_registers] -to $pins \
         -corner WC]
    report_checks -path_delay max -from [all_registers] -to $pins \
      -fields {fanout slew cap} -digits 1 -corner WC >> $report_file
  }
}

# Units of a hierarchical design named in TIMING_UNITS (instance names).
# Small units are flattened into their parent, so a register name can start
# with the instance name and a dot as well as a slash.
if { [info exists ::env(TIMING_UNITS)] } {
  set data_pins [all_registers -data_pins]
  foreach unit $::env(TIMING_UNITS) {
    set pins {}
    foreach pin $data_pins {
      set name [get_full_name $pin]
      if { [string match "$unit/*" $name] || [string match "$unit.*" $name] } {
        lappend pins $pin
      }
    }
    if { $pins eq {} } {
      puts "no registers under $unit"
      continue
    }
    report_paths "worst paths into $unit ([llength $pins] pins)" \
      [find_timing_paths -path_delay max -to $pins -group_path_count 3 \
         -endpoint_path_count 1 -sort_by_slack -corner WC]
  }
}
