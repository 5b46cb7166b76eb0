# =============================================================================
# ptd_ext_sets_flat.tcl : port arrivals of ptd_ext_sets_flat
# =============================================================================
# The read set selects drive a wide mux and a priority encode, and their
# senders launch them from flops
set chain {
  crc_rd_set 0.45 crc_rd_word* 0.45 out_rd_set 0.45 out_rd_word* 0.45
}
