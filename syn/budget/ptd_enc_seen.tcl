# =============================================================================
# ptd_enc_seen.tcl : port arrivals of ptd_enc_seen
# =============================================================================
# The clear is the encode start of the body, wired past the core piece
set chain {
  clear 0.70
}
