// =============================================================================
// ptd_enc_core_flat.sv : encoder lanes and table path, for layout
// =============================================================================

module ptd_enc_core_flat
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job
    input  logic                      start,
    input  enc_job_t                  job,
    input  in_addr_t                  in_base,
    input  sys_addr_t                 sys_base,
    input  par_addr_t                 par_base,
    input  k_t        [ENC_LANES-1:0] pi_start,
    input  k_t        [ENC_LANES-1:0] step_start,
    input  k_t                        step_delta,
    output logic                      idle,
    output logic                      finishing,
    output logic                      rows_done,
    output logic                      tbl_done,
    output logic                      tbl_failed,
    output logic      [          1:0] tbl_resp,
    output logic                      tbl_bad,

    // Table stream
    input  logic        tbl_data_valid,
    output logic        tbl_data_ready,
    input  beat_t       tbl_data,
    input  logic        tbl_data_last,
    input  logic        tbl_data_err,
    input  logic  [1:0] tbl_data_resp,

    // Input ring
    output logic                                                     nat_re,
    output in_addr_t                                                 nat_raddr,
    input  beat_t                                                    nat_rdata,
    output logic     [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_re,
    output in_addr_t [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_raddr,
    input  logic     [IN_COPIES-1:0][IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_rdata,

    // Circular buffer groups
    output logic                        cb_valid,
    output logic                        cb_first,
    output logic                        cb_last,
    output logic                        cb_half,
    output logic      [  ENC_LANES-1:0] cb_sys_bits,
    output logic      [2*ENC_LANES-1:0] cb_par_bits,
    output logic      [  TAIL_BITS-1:0] cb_tail_sys,
    output logic      [  TAIL_BITS-1:0] cb_tail_par,
    output logic      [            1:0] cb_memory,
    output sys_addr_t                   cb_sys_base,
    output par_addr_t                   cb_par_base,
    output logic      [   CB_OFS_W-1:0] cb_boundary_ofs
);

  ptd_enc_core u_core (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (start),
      .job            (job),
      .in_base        (in_base),
      .sys_base       (sys_base),
      .par_base       (par_base),
      .pi_start       (pi_start),
      .step_start     (step_start),
      .step_delta     (step_delta),
      .idle           (idle),
      .finishing      (finishing),
      .rows_done      (rows_done),
      .tbl_done       (tbl_done),
      .tbl_failed     (tbl_failed),
      .tbl_resp       (tbl_resp),
      .tbl_bad        (tbl_bad),
      .tbl_data_valid (tbl_data_valid),
      .tbl_data_ready (tbl_data_ready),
      .tbl_data       (tbl_data),
      .tbl_data_last  (tbl_data_last),
      .tbl_data_err   (tbl_data_err),
      .tbl_data_resp  (tbl_data_resp),
      .nat_re         (nat_re),
      .nat_raddr      (nat_raddr),
      .nat_rdata      (nat_rdata),
      .bank_re        (bank_re),
      .bank_raddr     (bank_raddr),
      .bank_rdata     (bank_rdata),
      .cb_valid       (cb_valid),
      .cb_first       (cb_first),
      .cb_last        (cb_last),
      .cb_half        (cb_half),
      .cb_sys_bits    (cb_sys_bits),
      .cb_par_bits    (cb_par_bits),
      .cb_tail_sys    (cb_tail_sys),
      .cb_tail_par    (cb_tail_par),
      .cb_memory      (cb_memory),
      .cb_sys_base    (cb_sys_base),
      .cb_par_base    (cb_par_base),
      .cb_boundary_ofs(cb_boundary_ofs)
  );

endmodule
