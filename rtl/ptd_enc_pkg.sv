// =============================================================================
// ptd_enc_pkg.sv : transmit path widths, job token and trellis tables
// =============================================================================

package ptd_enc_pkg;
  import ptd_pkg::*;

  // ===========================================================================
  // Lanes and input banks
  // ===========================================================================
  localparam int unsigned ENC_LANES = 16;
  localparam int unsigned HALF_LANES = ENC_LANES / 2;
  localparam int unsigned IN_BANKS = 8;
  localparam int unsigned IN_BANK_W = $clog2(IN_BANKS);
  localparam int unsigned IN_COPIES = 2;
  localparam int unsigned IN_BEAT_BITS = AXI_DATA_W;
  localparam int unsigned IN_BANK_BITS = IN_BEAT_BITS / IN_BANKS;
  localparam int unsigned IN_BIT_W = $clog2(IN_BANK_BITS);
  localparam int unsigned IN_ROWS = K_MAX / IN_BEAT_BITS;
  localparam int unsigned IN_ROW_W = $clog2(IN_ROWS);
  localparam int unsigned IN_DEPTH = 2 * (1 << IN_ROW_W);
  localparam int unsigned IN_ADDR_W = IN_ROW_W + 1;
  localparam int unsigned GROUPS_MAX = K_MAX / ENC_LANES;
  localparam int unsigned GROUP_W = $clog2(GROUPS_MAX + 1);
  localparam int unsigned NAT_GROUPS = IN_BEAT_BITS / ENC_LANES;
  localparam int unsigned NAT_SEL_W = $clog2(NAT_GROUPS);
  localparam int unsigned TABLE_ENTRY_W = 16;
  localparam int unsigned SEEN_ROWS = K_MAX / IN_BANKS;
  localparam int unsigned SEEN_ROW_W = $clog2(SEEN_ROWS);
  localparam int unsigned SEEN_PARTS = 2;
  localparam int unsigned SEEN_BANKS = IN_BANKS / SEEN_PARTS;

  typedef logic [IN_ADDR_W-1:0] in_addr_t;
  typedef logic [IN_ROW_W:0] in_rows_t;

  // ===========================================================================
  // Jobs in flight
  // ===========================================================================
  localparam int unsigned SLOTS = 16;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned LOADS_MAX = 8;
  localparam int unsigned DONE_DEPTH = 8;
  localparam int unsigned CONTEXTS = 4;
  localparam int unsigned PREP_DEPTH = 2;
  localparam int unsigned CTX_W = $clog2(CONTEXTS);

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [CTX_W-1:0] ctx_t;

  // ===========================================================================
  // Circular buffer storage
  // ===========================================================================
  // The systematic part (positions below K + 2m) and the parity part (from
  // K + 2m) are kept in two RAMs, each word at its own 64-position slot.
  localparam int unsigned CB_WORD = 64;
  localparam int unsigned CB_OFS_W = $clog2(CB_WORD);
  localparam int unsigned CB_WORD_W = NCB_W - CB_OFS_W;
  localparam int unsigned SYS_WORDS = (K_MAX + 2 * MEM_MAX + CB_WORD - 1) / CB_WORD;
  localparam int unsigned SYS_WORD_W = $clog2(SYS_WORDS);
  localparam int unsigned SYS_DEPTH = 2 * (1 << SYS_WORD_W);
  localparam int unsigned SYS_ADDR_W = SYS_WORD_W + 1;
  localparam int unsigned PAR_WORDS = (CB_WORD - 2 + 2 * K_MAX + 2 * MEM_MAX + CB_WORD - 1)
                                      / CB_WORD;
  localparam int unsigned PAR_WORD_W = $clog2(PAR_WORDS);
  localparam int unsigned PAR_DEPTH = 2 * (1 << PAR_WORD_W);
  localparam int unsigned PAR_ADDR_W = PAR_WORD_W + 1;
  localparam int unsigned TAIL_BITS = 2 * MEM_MAX;

  typedef logic [CB_WORD-1:0] cb_word_t;
  typedef logic [CB_WORD_W-1:0] cb_windex_t;
  typedef logic [SYS_ADDR_W-1:0] sys_addr_t;
  typedef logic [PAR_ADDR_W-1:0] par_addr_t;
  typedef logic [SYS_ADDR_W:0] sys_count_t;
  typedef logic [PAR_ADDR_W:0] par_count_t;

  // Input rows, systematic words and parity words a job takes
  function automatic in_rows_t in_rows_of(input k_t k);
    return in_rows_t'((K_W + 1)'(k) + (K_W + 1)'(IN_BEAT_BITS - 1) >> $clog2(IN_BEAT_BITS));
  endfunction

  function automatic sys_count_t sys_words_of(input k_t k, input logic [1:0] memory);
    logic [K_W:0] span;
    span = (K_W + 1)'(k) + (K_W + 1)'({memory, 1'b0}) + (K_W + 1)'(CB_WORD - 1);
    return sys_count_t'(span >> CB_OFS_W);
  endfunction

  function automatic par_count_t par_words_of(input k_t k, input logic [1:0] memory);
    ncb_t last_pos;
    ncb_t boundary;
    last_pos = ncb_of(k, memory) - 1'b1;
    boundary = ncb_t'(k) + ncb_t'({memory, 1'b0});
    return par_count_t'((last_pos >> CB_OFS_W) - (boundary >> CB_OFS_W)) + 1'b1;
  endfunction

  // ===========================================================================
  // Rate matching
  // ===========================================================================
  localparam int unsigned PATTERN_W = MASK_W + CB_WORD;
  localparam int unsigned PHASE_W = $clog2(MASK_W);
  localparam int unsigned COUNT_W = CB_OFS_W + 1;
  localparam int unsigned OUT_DEPTH = 64;
  localparam int unsigned FILL_W = $clog2(AXI_DATA_W);

  // ===========================================================================
  // Job token kept while a job is in the transmit path
  // ===========================================================================
  typedef struct packed {
    ring_e               ring;
    ring_idx_t           ring_index;
    logic [31:0]         tag;
    op_e                 op;
    k_t                  k;
    logic [1:0]          memory;
    logic [POLY_W-1:0]   poly_fb;
    logic [POLY_W-1:0]   poly_ff;
    ilv_mode_e           ilv_mode;
    k_t                  f1;
    k_t                  f2;
    logic [E_W-1:0]      e;
    ncb_t                k0;
    logic [MASK_W-1:0]   punct_mask;
    logic [PERIOD_W-1:0] punct_period;
    addr_t               in_addr;
    addr_t               table_addr;
    addr_t               out_addr;
    status_e             status;
    logic [7:0]          err_field;
  } enc_job_t;

  // The decode fields of the token are dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic enc_job_t enc_job_of(input job_t job);
    enc_job_t token;
    token.ring         = job.ring;
    token.ring_index   = job.ring_index;
    token.tag          = job.tag;
    token.op           = job.op;
    token.k            = job.k;
    token.memory       = job.memory;
    token.poly_fb      = job.poly_fb;
    token.poly_ff      = job.poly_ff;
    token.ilv_mode     = job.ilv_mode;
    token.f1           = job.f1;
    token.f2           = job.f2;
    token.e            = job.e;
    token.k0           = job.k0;
    token.punct_mask   = job.punct_mask;
    token.punct_period = job.punct_period;
    token.in_addr      = job.in_addr;
    token.table_addr   = job.table_addr;
    token.out_addr     = job.out_addr;
    token.status       = job.status;
    token.err_field    = job.err_field;
    return token;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields that encode jobs do not use return as zero
  function automatic job_t job_of(input enc_job_t token);
    job_t job;
    job              = '0;
    job.ring         = token.ring;
    job.ring_index   = token.ring_index;
    job.tag          = token.tag;
    job.op           = token.op;
    job.k            = token.k;
    job.memory       = token.memory;
    job.poly_fb      = token.poly_fb;
    job.poly_ff      = token.poly_ff;
    job.ilv_mode     = token.ilv_mode;
    job.f1           = token.f1;
    job.f2           = token.f2;
    job.e            = token.e;
    job.k0           = token.k0;
    job.punct_mask   = token.punct_mask;
    job.punct_period = token.punct_period;
    job.in_addr      = token.in_addr;
    job.table_addr   = token.table_addr;
    job.out_addr     = token.out_addr;
    job.status       = token.status;
    job.err_field    = token.err_field;
    return job;
  endfunction

  // Fields of a job kept until its completion record is handed on
  typedef struct packed {
    ring_e       ring;
    ring_idx_t   ring_index;
    logic [31:0] tag;
    op_e         op;
    status_e     status;
    logic [7:0]  err_field;
  } enc_done_t;

  // Only the record fields of the token are kept
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic enc_done_t done_of(input enc_job_t token);
    enc_done_t entry;
    entry.ring       = token.ring;
    entry.ring_index = token.ring_index;
    entry.tag        = token.tag;
    entry.op         = token.op;
    entry.status     = token.status;
    entry.err_field  = token.err_field;
    return entry;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic job_t job_of_done(input enc_done_t entry);
    job_t job;
    job            = '0;
    job.ring       = entry.ring;
    job.ring_index = entry.ring_index;
    job.tag        = entry.tag;
    job.op         = entry.op;
    job.status     = entry.status;
    job.err_field  = entry.err_field;
    return job;
  endfunction

  function automatic logic [7:0] dma_detail(input xfer_e xfer, input logic [1:0] resp);
    return {2'b00, resp, xfer};
  endfunction

  // ===========================================================================
  // Trellis response tables
  // ===========================================================================
  // Over 16 steps a_k is the XOR of an impulse-response term per input bit and
  // a linear function of the start state. Both depend only on feedback taps
  // 1 to 3 and are tabulated for the eight tap patterns.
  typedef logic [ENC_LANES-1:0] impulse_t;
  typedef logic [ENC_LANES-1:0][STATE_W-1:0] state_rows_t;

  function automatic impulse_t impulse_of(input logic [2:0] taps);
    logic [ENC_LANES+2:0] a;
    a = '0;
    for (int k = 0; k < ENC_LANES; k++) begin
      a[k+3] = (k == 0) ^ (taps[0] & a[k+2]) ^ (taps[1] & a[k+1]) ^ (taps[2] & a[k]);
    end
    return a[ENC_LANES+2:3];
  endfunction

  function automatic state_rows_t state_rows_of(input logic [2:0] taps);
    state_rows_t rows;
    logic [ENC_LANES+2:0] a;
    for (int bit_index = 0; bit_index < STATE_W; bit_index++) begin
      a = '0;
      a[2-bit_index] = 1'b1;
      for (int k = 0; k < ENC_LANES; k++) begin
        a[k+3] = (taps[0] & a[k+2]) ^ (taps[1] & a[k+1]) ^ (taps[2] & a[k]);
        rows[k][bit_index] = a[k+3];
      end
    end
    return rows;
  endfunction

  function automatic logic [7:0][ENC_LANES-1:0] build_impulse_table();
    logic [7:0][ENC_LANES-1:0] table_value;
    for (int taps = 0; taps < 8; taps++) begin
      table_value[taps] = impulse_of(3'(taps));
    end
    return table_value;
  endfunction

  function automatic logic [7:0][ENC_LANES-1:0][STATE_W-1:0] build_rows_table();
    logic [7:0][ENC_LANES-1:0][STATE_W-1:0] table_value;
    for (int taps = 0; taps < 8; taps++) begin
      table_value[taps] = state_rows_of(3'(taps));
    end
    return table_value;
  endfunction

  localparam logic [7:0][ENC_LANES-1:0] IMPULSE_TABLE = build_impulse_table();
  localparam logic [7:0][ENC_LANES-1:0][STATE_W-1:0] ROWS_TABLE = build_rows_table();

endpackage
