# =============================================================================
# ptd_derm_expand_flat.tcl : port arrivals of ptd_derm_expand_flat
# =============================================================================
set chain {
  in_avail* 0.20 harq_avail* 0.20 row_room* 0.20 combine* 0.20
  in_consume* 0.65 harq_consume* 0.65 chunk_ready* 0.65 r_done* 0.20
  start 0.65
}
