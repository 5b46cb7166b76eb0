# =============================================================================
# ptd_llr_store_flat.tcl : port arrivals of ptd_llr_store_flat
# =============================================================================
set chain {
  load_re 0.70 load_rbank* 0.70 load_rrow* 0.70 decode_half 0.30
}
