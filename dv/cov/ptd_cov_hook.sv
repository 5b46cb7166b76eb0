// =============================================================================
// ptd_cov_hook.sv : names the coverage data file of a run
// =============================================================================

module ptd_cov_hook;
  import "DPI-C" function void ptd_cov_file_open();

  initial ptd_cov_file_open();
endmodule

// Testbench tops of the unit and top-level tests; a bind to a module that is
// not in a build is ignored
bind ptd_tb_top ptd_cov_hook u_cov_hook ();
bind ptd_agu_tb ptd_cov_hook u_cov_hook ();
bind ptd_array_tb ptd_cov_hook u_cov_hook ();
bind ptd_derm_tb ptd_cov_hook u_cov_hook ();
bind ptd_output_tb ptd_cov_hook u_cov_hook ();
bind ptd_dma_tb ptd_cov_hook u_cov_hook ();
bind ptd_enc_tb ptd_cov_hook u_cov_hook ();
bind tb_jq ptd_cov_hook u_cov_hook ();
bind tb_jq_check ptd_cov_hook u_cov_hook ();
bind ptd_perm_tb ptd_cov_hook u_cov_hook ();
bind ptd_siso_engine_tb ptd_cov_hook u_cov_hook ();
bind ptd_ram_tb ptd_cov_hook u_cov_hook ();
bind ptd_regs_dump ptd_cov_hook u_cov_hook ();
bind ptd_csr_tb ptd_cov_hook u_cov_hook ();
