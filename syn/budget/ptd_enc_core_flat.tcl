# =============================================================================
# ptd_enc_core_flat.tcl : port arrivals of ptd_enc_core_flat
# =============================================================================
set chain {
  idle 0.30 finishing 0.40 start 0.70 job* 0.60 in_base* 0.60 bank_raddr* 0.60
  tbl_data_valid 0.60 tbl_data_ready 0.30 tbl_bad 0.60
}
