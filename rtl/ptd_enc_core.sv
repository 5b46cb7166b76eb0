// =============================================================================
// ptd_enc_core.sv : encode stage, both constituents and their tails
// =============================================================================

// Each started job takes one of four contexts, which hold its trellis and
// circular-buffer bases until its last group has reached the buffer.
module ptd_enc_core
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic                      start,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t                  job,
    /* verilator lint_on UNUSEDSIGNAL */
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

    // table stream
    input  logic        tbl_data_valid,
    output logic        tbl_data_ready,
    input  beat_t       tbl_data,
    input  logic        tbl_data_last,
    input  logic        tbl_data_err,
    input  logic  [1:0] tbl_data_resp,

    // input ring reads
    output logic                                                     nat_re,
    output in_addr_t                                                 nat_raddr,
    input  beat_t                                                    nat_rdata,
    output logic     [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_re,
    output in_addr_t [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_raddr,
    input  logic     [IN_COPIES-1:0][IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_rdata,

    // groups towards the circular buffer, tails with the last one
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

  localparam int unsigned RSC_DEPTH = 2;

  typedef struct packed {
    impulse_t           impulse;
    state_rows_t        state_rows;
    logic [STATE_W-1:0] feedback;
    logic [POLY_W-1:0]  poly_ff;
  } trellis_t;

  typedef struct packed {
    logic [1:0]          memory;
    sys_addr_t           sys_base;
    par_addr_t           par_base;
    logic [CB_OFS_W-1:0] boundary_ofs;
  } place_t;

  // ===========================================================================
  // Contexts
  // ===========================================================================
  trellis_t [CONTEXTS-1:0] trellis;
  place_t   [CONTEXTS-1:0] place;
  ctx_t                    next_ctx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ctx <= '0;
    end else if (start) begin
      next_ctx <= next_ctx + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      trellis[next_ctx] <= '{
          impulse: IMPULSE_TABLE[job.poly_fb[POLY_W-1:1]],
          state_rows: ROWS_TABLE[job.poly_fb[POLY_W-1:1]],
          feedback: job.poly_fb[POLY_W-1:1],
          poly_ff: job.poly_ff
      };
      place[next_ctx] <= '{
          memory: job.memory,
          sys_base: sys_base,
          par_base: par_base,
          boundary_ofs: job.k[CB_OFS_W-1:0] + CB_OFS_W'({job.memory, 1'b0})
      };
    end
  end

  // ===========================================================================
  // Lanes
  // ===========================================================================
  logic [  GROUP_W-1:0] groups;
  logic                 half_last;
  logic                 grp_valid;
  logic                 grp_first;
  logic                 grp_last;
  logic                 grp_half;
  ctx_t                 grp_ctx;
  logic [ENC_LANES-1:0] grp_natural;
  logic [ENC_LANES-1:0] grp_permuted;

  assign groups    = GROUP_W'((job.k + k_t'(ENC_LANES - 1)) >> $clog2(ENC_LANES));
  assign half_last = job.k[$clog2(HALF_LANES)];

  ptd_enc_lanes u_lanes (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .k             (job.k),
      .ilv_mode      (job.ilv_mode),
      .base          (in_base),
      .ctx           (next_ctx),
      .groups        (groups),
      .half_last     (half_last),
      .pi_start      (pi_start),
      .step_start    (step_start),
      .step_delta    (step_delta),
      .idle          (idle),
      .finishing     (finishing),
      .rows_done     (rows_done),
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
      .grp_ctx       (grp_ctx),
      .grp_natural   (grp_natural),
      .grp_permuted  (grp_permuted),
      .done          (tbl_done),
      .tbl_failed    (tbl_failed),
      .tbl_resp      (tbl_resp),
      .tbl_bad       (tbl_bad)
  );

  // ===========================================================================
  // Constituents
  // ===========================================================================
  trellis_t                 grp_context;
  logic                     natural_valid;
  logic     [ENC_LANES-1:0] natural_parity;
  logic     [TAIL_BITS-1:0] natural_tail;
  logic                     permuted_valid;
  logic     [ENC_LANES-1:0] permuted_parity;
  logic     [TAIL_BITS-1:0] permuted_tail;

  assign grp_context = trellis[grp_ctx];

  ptd_enc_rsc u_natural (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (grp_valid),
      .in_first     (grp_first),
      .in_last      (grp_last),
      .in_half      (grp_half),
      .in_bits      (grp_natural),
      .in_impulse   (grp_context.impulse),
      .in_state_rows(grp_context.state_rows),
      .in_feedback  (grp_context.feedback),
      .in_poly_ff   (grp_context.poly_ff),
      .out_valid    (natural_valid),
      .out_parity   (natural_parity),
      .out_tail     (natural_tail)
  );

  ptd_enc_rsc u_permuted (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (grp_valid),
      .in_first     (grp_first),
      .in_last      (grp_last),
      .in_half      (grp_half),
      .in_bits      (grp_permuted),
      .in_impulse   (grp_context.impulse),
      .in_state_rows(grp_context.state_rows),
      .in_feedback  (grp_context.feedback),
      .in_poly_ff   (grp_context.poly_ff),
      .out_valid    (permuted_valid),
      .out_parity   (permuted_parity),
      .out_tail     (permuted_tail)
  );

  // ===========================================================================
  // Systematic bits, delayed to meet their parity
  // ===========================================================================
  logic [RSC_DEPTH-1:0]                sys_valid_pipe;
  logic [RSC_DEPTH-1:0]                first_pipe;
  logic [RSC_DEPTH-1:0]                last_pipe;
  logic [RSC_DEPTH-1:0]                half_pipe;
  ctx_t [RSC_DEPTH-1:0]                ctx_pipe;
  logic [RSC_DEPTH-1:0][ENC_LANES-1:0] bits_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sys_valid_pipe <= '0;
    end else begin
      sys_valid_pipe <= {sys_valid_pipe[RSC_DEPTH-2:0], grp_valid};
    end
  end

  always_ff @(posedge clk) begin
    first_pipe <= {first_pipe[RSC_DEPTH-2:0], grp_first};
    last_pipe  <= {last_pipe[RSC_DEPTH-2:0], grp_last};
    half_pipe  <= {half_pipe[RSC_DEPTH-2:0], grp_half};
    ctx_pipe   <= {ctx_pipe[RSC_DEPTH-2:0], grp_ctx};
    bits_pipe  <= {bits_pipe[RSC_DEPTH-2:0], grp_natural};
  end

  // ===========================================================================
  // Stream towards the circular buffer
  // ===========================================================================
  place_t out_context;

  assign out_context     = place[ctx_pipe[RSC_DEPTH-1]];
  assign cb_valid        = natural_valid && permuted_valid && sys_valid_pipe[RSC_DEPTH-1];
  assign cb_first        = first_pipe[RSC_DEPTH-1];
  assign cb_last         = last_pipe[RSC_DEPTH-1];
  assign cb_half         = half_pipe[RSC_DEPTH-1];
  assign cb_sys_bits     = bits_pipe[RSC_DEPTH-1];
  assign cb_memory       = out_context.memory;
  assign cb_sys_base     = out_context.sys_base;
  assign cb_par_base     = out_context.par_base;
  assign cb_boundary_ofs = out_context.boundary_ofs;

  always_comb begin
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      cb_par_bits[2*lane]   = natural_parity[lane];
      cb_par_bits[2*lane+1] = permuted_parity[lane];
    end
  end

  // x(i) then x'(i) on the systematic side, z(K + i) and z'(K + i) interlaced
  always_comb begin
    cb_tail_sys = '0;
    cb_tail_par = '0;
    for (int i = 0; i < MEM_MAX; i++) begin
      if (2'(i) < cb_memory) begin
        cb_tail_sys[i]                   = natural_tail[i];
        cb_tail_sys[3'(i)+3'(cb_memory)] = permuted_tail[i];
        cb_tail_par[2*i]                 = natural_tail[MEM_MAX+i];
        cb_tail_par[2*i+1]               = permuted_tail[MEM_MAX+i];
      end
    end
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (CONTEXTS < 2 || !is_pow2(CONTEXTS)) begin : g_contexts_check
    $error("CONTEXTS must be a power of two, at least 2");
  end

endmodule
