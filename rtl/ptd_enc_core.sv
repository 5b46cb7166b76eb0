// =============================================================================
// ptd_enc_core.sv : encode stage, both constituents and their tails
// =============================================================================

module ptd_enc_core
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic                     start,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t                 job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     in_buffer,
    input  k_t       [ENC_LANES-1:0] pi_start,
    input  k_t       [ENC_LANES-1:0] step_start,
    input  k_t                       step_delta,
    output logic                     done,
    output logic                     tbl_failed,
    output logic     [          1:0] tbl_resp,
    output logic                     tbl_bad,

    // table stream
    output logic           tbl_req_valid,
    input  logic           tbl_req_ready,
    output addr_t          tbl_req_addr,
    output dma_len_t       tbl_req_len,
    input  logic           tbl_data_valid,
    output logic           tbl_data_ready,
    input  beat_t          tbl_data,
    input  logic           tbl_data_last,
    input  logic           tbl_data_err,
    input  logic     [1:0] tbl_data_resp,

    // input buffer reads
    output logic                                                     nat_re,
    output in_addr_t                                                 nat_raddr,
    input  beat_t                                                    nat_rdata,
    output logic     [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_re,
    output in_addr_t [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_raddr,
    input  logic     [IN_COPIES-1:0][IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_rdata,

    // circular buffer writes
    output logic                   sys_valid,
    output logic                   sys_half,
    output logic [  ENC_LANES-1:0] sys_bits,
    output logic                   par_valid,
    output logic                   par_half,
    output logic [2*ENC_LANES-1:0] par_bits,
    output logic                   tail_valid,
    output logic [  TAIL_BITS-1:0] tail_sys,
    output logic [  TAIL_BITS-1:0] tail_par,
    input  logic                   flush_done
);

  localparam int unsigned RSC_DEPTH = 2;

  // ===========================================================================
  // Job set-up
  // ===========================================================================
  logic        [GROUP_W-1:0] groups;
  logic                      half_last;
  impulse_t                  impulse;
  state_rows_t               state_rows;
  logic        [STATE_W-1:0] feedback_taps;
  logic        [ POLY_W-1:0] poly_ff;
  logic        [        1:0] memory;

  assign groups    = GROUP_W'((job.k + k_t'(ENC_LANES - 1)) >> $clog2(ENC_LANES));
  assign half_last = job.k[$clog2(HALF_LANES)];

  always_ff @(posedge clk) begin
    if (start) begin
      impulse       <= IMPULSE_TABLE[job.poly_fb[POLY_W-1:1]];
      state_rows    <= ROWS_TABLE[job.poly_fb[POLY_W-1:1]];
      feedback_taps <= job.poly_fb[POLY_W-1:1];
      poly_ff       <= job.poly_ff;
      memory        <= job.memory;
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  logic                 grp_valid;
  logic                 grp_first;
  logic                 grp_last;
  logic                 grp_half;
  logic [ENC_LANES-1:0] grp_natural;
  logic [ENC_LANES-1:0] grp_permuted;
  logic                 lanes_done;

  ptd_enc_lanes u_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .k             (job.k),
      .ilv_mode      (job.ilv_mode),
      .buffer        (in_buffer),
      .groups        (groups),
      .half_last     (half_last),
      .table_addr    (job.table_addr),
      .pi_start      (pi_start),
      .step_start    (step_start),
      .step_delta    (step_delta),
      .tbl_req_valid (tbl_req_valid),
      .tbl_req_ready (tbl_req_ready),
      .tbl_req_addr  (tbl_req_addr),
      .tbl_req_len   (tbl_req_len),
      .tbl_data_valid(tbl_data_valid),
      .tbl_data_ready(tbl_data_ready),
      .tbl_data      (tbl_data),
      .tbl_data_last (tbl_data_last),
      .tbl_data_err  (tbl_data_err),
      .tbl_data_resp (tbl_data_resp),
      .nat_re        (nat_re),
      .nat_raddr     (nat_raddr),
      .nat_rdata     (nat_rdata),
      .bank_re       (bank_re),
      .bank_raddr    (bank_raddr),
      .bank_rdata    (bank_rdata),
      .grp_valid     (grp_valid),
      .grp_first     (grp_first),
      .grp_last      (grp_last),
      .grp_half      (grp_half),
      .grp_natural   (grp_natural),
      .grp_permuted  (grp_permuted),
      .done          (lanes_done),
      .tbl_failed    (tbl_failed),
      .tbl_resp      (tbl_resp),
      .tbl_bad       (tbl_bad)
  );

  // ===========================================================================
  // Constituents
  // ===========================================================================
  logic                 natural_valid;
  logic                 permuted_valid;
  logic [ENC_LANES-1:0] natural_parity;
  logic [ENC_LANES-1:0] permuted_parity;
  logic [  STATE_W-1:0] natural_state;
  logic [  STATE_W-1:0] permuted_state;

  ptd_enc_rsc u_natural (
      .clk       (clk),
      .rst_n     (rst_n),
      .impulse   (impulse),
      .state_rows(state_rows),
      .poly_ff   (poly_ff),
      .in_valid  (grp_valid),
      .in_first  (grp_first),
      .in_half   (grp_half),
      .in_bits   (grp_natural),
      .out_valid (natural_valid),
      .out_parity(natural_parity),
      .state     (natural_state)
  );

  ptd_enc_rsc u_permuted (
      .clk       (clk),
      .rst_n     (rst_n),
      .impulse   (impulse),
      .state_rows(state_rows),
      .poly_ff   (poly_ff),
      .in_valid  (grp_valid),
      .in_first  (grp_first),
      .in_half   (grp_half),
      .in_bits   (grp_permuted),
      .out_valid (permuted_valid),
      .out_parity(permuted_parity),
      .state     (permuted_state)
  );

  // ===========================================================================
  // Circular buffer streams
  // ===========================================================================
  logic [RSC_DEPTH-1:0] half_pipe;
  logic [RSC_DEPTH-1:0] last_pipe;
  logic                 tail_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_pipe <= '0;
      last_pipe <= '0;
    end else begin
      half_pipe <= {half_pipe[RSC_DEPTH-2:0], grp_half};
      last_pipe <= {last_pipe[RSC_DEPTH-2:0], grp_valid && grp_last};
    end
  end

  assign sys_valid = grp_valid;
  assign sys_half  = grp_half;
  assign sys_bits  = grp_natural;

  always_comb begin
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      par_bits[2*lane]   = natural_parity[lane];
      par_bits[2*lane+1] = permuted_parity[lane];
    end
  end

  assign par_valid = natural_valid && permuted_valid;
  assign par_half  = half_pipe[RSC_DEPTH-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_pending <= 1'b0;
    end else begin
      tail_pending <= natural_valid && last_pipe[RSC_DEPTH-1];
    end
  end

  assign tail_valid = tail_pending;

  // ===========================================================================
  // Tails
  // ===========================================================================
  // Each tail step feeds back the register so that a = 0
  function automatic logic [2*MEM_MAX-1:0] tail_of(
      input logic [STATE_W-1:0] state, input logic [STATE_W-1:0] fb, input logic [STATE_W-1:0] ff);
    logic [  STATE_W-1:0] r;
    logic [2*MEM_MAX-1:0] bits;
    r = state;
    for (int i = 0; i < MEM_MAX; i++) begin
      bits[i]         = ^(fb & r);
      bits[MEM_MAX+i] = ^(ff & r);
      r               = {r[1:0], 1'b0};
    end
    return bits;
  endfunction

  logic [2*MEM_MAX-1:0] natural_tail;
  logic [2*MEM_MAX-1:0] permuted_tail;

  assign natural_tail  = tail_of(natural_state, feedback_taps, poly_ff[POLY_W-1:1]);
  assign permuted_tail = tail_of(permuted_state, feedback_taps, poly_ff[POLY_W-1:1]);

  // x(i) then x'(i) on the systematic side, z(K + i) and z'(K + i) interlaced
  always_comb begin
    tail_sys = '0;
    tail_par = '0;
    for (int i = 0; i < MEM_MAX; i++) begin
      if (2'(i) < memory) begin
        tail_sys[i]                = natural_tail[i];
        tail_sys[3'(i)+3'(memory)] = permuted_tail[i];
        tail_par[2*i]              = natural_tail[MEM_MAX+i];
        tail_par[2*i+1]            = permuted_tail[MEM_MAX+i];
      end
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================
  // A failed table read stops the lanes, and the groups still in the
  // constituents are let out before the stage reports.
  logic [RSC_DEPTH:0] fail_drain;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_drain <= '0;
      done       <= 1'b0;
    end else begin
      fail_drain <= {fail_drain[RSC_DEPTH-1:0], lanes_done && tbl_failed};
      done       <= flush_done || fail_drain[RSC_DEPTH];
    end
  end

endmodule
