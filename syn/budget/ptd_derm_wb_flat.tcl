# =============================================================================
# ptd_derm_wb_flat.tcl : port arrivals of ptd_derm_wb_flat
# =============================================================================
set chain {
  chunk_valid* 0.40 chunk_region* 0.30 chunk_slot* 0.30 chunk_upper* 0.30
  chunk_bank* 0.30 re 0.55 rbank* 0.55 rrow* 0.55 ncb* 0.50 start 0.65
}
