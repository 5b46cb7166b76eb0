# =============================================================================
# ptd_siso_engine.tcl : port arrivals of ptd_siso_engine
# =============================================================================
set chain {
  out_* 0.35 busy* 0.35
}

# The reset of an engine leaves the array's clear gate, a tenth of the period
# after the reset of the other pieces
set reset_input 0.35
