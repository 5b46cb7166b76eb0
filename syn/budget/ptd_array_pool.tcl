# =============================================================================
# ptd_array_pool.tcl : port arrivals of ptd_array_pool
# =============================================================================
set chain {
  constituent 0.20 edge_copy 0.20 first_run 0.20 tail_beta* 0.20
}
