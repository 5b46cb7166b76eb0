# =============================================================================
# ptd_port_names.tcl : port name lists for pin constraints
# =============================================================================
proc port_names { pattern } {
  set names {}
  foreach port [get_ports $pattern] {
    lappend names [get_full_name $port]
  }
  return $names
}
