// =============================================================================
// ptd_jq_check.sv : descriptor decode and parameter checks
// =============================================================================

module ptd_jq_check
  import ptd_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // fetched descriptor
    input  logic                         in_valid,
    output logic                         in_ready,
    // reserved descriptor bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic      [DESC_BYTES*8-1:0] in_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input  ring_e                        in_ring,
    input  ring_idx_t                    in_index,
    input  logic                         in_err,
    input  logic      [             1:0] in_resp,

    // checked job
    output logic out_valid,
    input  logic out_ready,
    output job_t out_job
);

  localparam int unsigned CHECKS = 19;
  localparam int unsigned LAST_BEFORE_QPP = int'(FLD_ILV_MODE);
  localparam int unsigned ADDRS = 5;
  localparam int unsigned DESC_ADDR_W = 64;
  localparam int unsigned K20_W = K_W + 5;
  localparam int unsigned E19_W = E_W + 5;
  localparam int unsigned K5_W = K_W + 3;

  // Address slots for the range check
  localparam int unsigned SLOT_IN = 0;
  localparam int unsigned SLOT_HARQ = 1;
  localparam int unsigned SLOT_TABLE = 2;
  localparam int unsigned SLOT_OUT = 3;
  localparam int unsigned SLOT_SOFT = 4;
  localparam int unsigned ADDR_OFFSET[ADDRS] = '{
      DESC_IN_ADDR,
      DESC_HARQ_ADDR,
      DESC_TBL_ADDR,
      DESC_OUT_ADDR,
      DESC_SOFT_ADDR
  };

  typedef enum logic [1:0] {
    CHECK_IDLE,
    CHECK_TEST,
    CHECK_QPP,
    CHECK_DONE
  } check_state_e;

  check_state_e            state;

  job_t                    job;
  logic         [CHECKS:1] fail;
  logic         [CHECKS:1] unsupported;
  logic                    qpp_range;
  logic                    qpp_start;
  logic                    qpp_wanted;
  logic                    qpp_done;
  logic                    qpp_pass;
  logic                    result_ready;
  status_e                 result_status;
  logic         [     7:0] result_field;

  // ===========================================================================
  // Descriptor decode
  // ===========================================================================
  // Bit position of a field at a byte offset
  function automatic int unsigned at(input int unsigned offset, input int unsigned lsb);
    return offset * 8 + lsb;
  endfunction

  job_t             decoded;
  logic [ADDRS-1:0] addr_fits;
  logic             scale_fits;
  k_t               raw_k;
  logic [  E_W-1:0] raw_e;

  always_comb begin
    raw_k                = in_desc[at(DESC_CTRL0, C0_K_LSB)+:K_W];
    raw_e                = in_desc[at(DESC_RATE, RATE_E_LSB)+:E_W];

    decoded              = '0;
    decoded.ring         = in_ring;
    decoded.ring_index   = in_index;
    decoded.tag          = in_desc[at(DESC_TAG, 0)+:32];
    decoded.op           = op_e'(in_desc[at(DESC_CTRL0, C0_OP_LSB)+:C0_OP_W]);
    decoded.k            = raw_k;
    decoded.windows      = in_desc[at(DESC_CTRL0, C0_WIN_LSB)+:WIN_COUNT_W];
    decoded.memory       = in_desc[at(DESC_CTRL0, C0_MEM_LSB)+:2];
    decoded.ilv_mode     = ilv_mode_e'(in_desc[at(DESC_CTRL0, C0_ILV_BIT)]);
    decoded.poly_fb      = in_desc[at(DESC_CTRL1, C1_POLY_FB_LSB)+:POLY_W];
    decoded.poly_ff      = in_desc[at(DESC_CTRL1, C1_POLY_FF_LSB)+:POLY_W];
    decoded.harq_mode    = harq_mode_e'(in_desc[at(DESC_CTRL1, C1_HARQ_LSB)+:2]);
    decoded.soft_out     = in_desc[at(DESC_CTRL1, C1_SOFT_BIT)];
    decoded.in_shift     = in_desc[at(DESC_CTRL1, C1_IN_SHIFT_LSB)+:3];
    decoded.dec_shift    = in_desc[at(DESC_CTRL1, C1_DEC_SHIFT_LSB)+:2];
    decoded.f1           = in_desc[at(DESC_QPP, QPP_F1_LSB)+:K_W];
    decoded.f2           = in_desc[at(DESC_QPP, QPP_F2_LSB)+:K_W];
    decoded.e            = raw_e;
    decoded.k0           = in_desc[at(DESC_RATE, RATE_K0_LSB)+:NCB_W];
    decoded.punct_mask   = in_desc[at(DESC_MASK, 0)+:MASK_W];
    decoded.punct_period = in_desc[at(DESC_ITER, ITER_PERIOD_LSB)+:PERIOD_W];
    decoded.half_limit   = in_desc[at(DESC_ITER, ITER_LIMIT_LSB)+:HALF_W];
    decoded.min_half     = in_desc[at(DESC_ITER, ITER_MIN_LSB)+:HALF_W];
    decoded.stab_en      = in_desc[at(DESC_ITER, ITER_STAB_BIT)];
    decoded.crc_len      = in_desc[at(DESC_ITER, ITER_CRC_LEN_LSB)+:CRC_LEN_W];
    decoded.crc_poly     = in_desc[at(DESC_CRC, 0)+:CRC_W];
    decoded.in_addr      = in_desc[at(DESC_IN_ADDR, 0)+:ADDR_W];
    decoded.harq_addr    = in_desc[at(DESC_HARQ_ADDR, 0)+:ADDR_W];
    decoded.table_addr   = in_desc[at(DESC_TBL_ADDR, 0)+:ADDR_W];
    decoded.out_addr     = in_desc[at(DESC_OUT_ADDR, 0)+:ADDR_W];
    decoded.soft_addr    = in_desc[at(DESC_SOFT_ADDR, 0)+:ADDR_W];

    scale_fits           = 1'b1;
    for (int half = 0; half < HALF_MAX; half++) begin
      decoded.scale[half] = in_desc[at(DESC_SCALE+half, 0)+:SCALE_W];
      if (in_desc[at(DESC_SCALE+half, 0)+:8] > 8'(SCALE_MAX)) scale_fits = 1'b0;
    end

    for (int slot = 0; slot < ADDRS; slot++) begin
      addr_fits[slot] = in_desc[at(ADDR_OFFSET[slot], ADDR_W)+:DESC_ADDR_W-ADDR_W] == '0;
    end
  end

  // ===========================================================================
  // Job register
  // ===========================================================================
  // The products for the rate and offset checks are taken at capture so the
  // compares in CHECK_TEST need no adder in front of them.
  logic [ADDRS-1:0] job_addr_fits;
  logic             job_scale_fits;
  logic [K20_W-1:0] k_times_20;
  logic [E19_W-1:0] e_times_19;
  logic [ K5_W-1:0] k_times_5;
  ncb_t             ncb;

  always_ff @(posedge clk) begin
    if (state == CHECK_IDLE && in_valid) begin
      job            <= decoded;
      job_addr_fits  <= addr_fits;
      job_scale_fits <= scale_fits;
      k_times_20     <= K20_W'(raw_k) * K20_W'(20);
      e_times_19     <= E19_W'(raw_e) * E19_W'(19);
      k_times_5      <= K5_W'(raw_k) * K5_W'(5);
      ncb            <= ncb_of(raw_k, decoded.memory);

      // a failed fetch carries nothing from the descriptor
      if (in_err) begin
        job            <= '0;
        job.ring       <= in_ring;
        job.ring_index <= in_index;
        job.status     <= ST_FETCH_ERR;
        job.err_field  <= {2'b00, in_resp, XFER_DESC};
      end
    end else if (state == CHECK_QPP && result_ready) begin
      job.status    <= result_status;
      job.err_field <= result_field;
      if (job.windows == '0) job.windows <= (job.k[3:0] == '0) ? 4'd8 : 4'd4;
    end
  end

  // ===========================================================================
  // Field checks
  // ===========================================================================
  // fail[i] flags check code i, and unsupported[i] turns it into UNSUPPORTED
  logic              is_decode;
  logic [MASK_W-1:0] period_bits;

  always_comb begin
    is_decode   = job.ring == RING_DEC;
    fail        = '0;
    unsupported = '0;

    // OP
    if (is_decode) begin
      fail[FLD_OP] = job.op != OP_DECODE;
    end else if (ENCODER_EN) begin
      fail[FLD_OP] = job.op != OP_ENCODE;
    end else begin
      fail[FLD_OP]        = 1'b1;
      unsupported[FLD_OP] = 1'b1;
    end

    // K
    fail[FLD_K] = job.k[2:0] != '0 || job.k < K_W'(K_MIN) || job.k > K_W'(K_MAX);

    // WINDOWS, 8 windows need 16 | K
    if (is_decode) begin
      unique case (job.windows)
        4'd0, 4'd1, 4'd2, 4'd4: fail[FLD_WINDOWS] = 1'b0;
        4'd8:                   fail[FLD_WINDOWS] = job.k[3];
        default:                fail[FLD_WINDOWS] = 1'b1;
      endcase
    end

    // MEMORY and polynomials
    fail[FLD_MEMORY] = job.memory < 2'd2;
    if (job.memory == 2'd2) begin
      fail[FLD_POLY_FB] = !job.poly_fb[0] || !job.poly_fb[2] || job.poly_fb[3];
      fail[FLD_POLY_FF] = job.poly_ff == '0 || job.poly_ff[3];
    end else begin
      fail[FLD_POLY_FB] = !job.poly_fb[0] || !job.poly_fb[3];
      fail[FLD_POLY_FF] = job.poly_ff == '0;
    end

    // ILV_MODE
    if (!TABLE_EN && job.ilv_mode == ILV_TABLE) begin
      fail[FLD_ILV_MODE]        = 1'b1;
      unsupported[FLD_ILV_MODE] = 1'b1;
    end

    // QPP range part, the arithmetic part runs in ptd_jq_qpp
    qpp_range = job.f1 < job.k && job.f2 < job.k;
    fail[FLD_QPP] = job.ilv_mode == ILV_QPP && !qpp_range;

    // E, K0 and MASK
    fail[FLD_E] = E19_W'(k_times_20) > e_times_19 || job.e > k_times_5;
    fail[FLD_K0] = job.k0 >= ncb;
    period_bits = (job.punct_period >= PERIOD_W'(MASK_W)) ? '1 :
        ~(MASK_W'('1) << job.punct_period[PERIOD_W-2:0]);
    fail[FLD_MASK] = job.punct_period == '0 || job.punct_period > PERIOD_W'(MASK_W) ||
        (job.punct_mask & period_bits) == '0;

    // decode-only fields
    if (is_decode) begin
      if (job.harq_mode == HARQ_OFF) begin
        fail[FLD_HARQ_MODE] = 1'b0;
      end else if (job.harq_mode == HARQ_STORE || job.harq_mode == HARQ_COMBINE) begin
        fail[FLD_HARQ_MODE]        = !HARQ_EN;
        unsupported[FLD_HARQ_MODE] = !HARQ_EN;
      end else begin
        fail[FLD_HARQ_MODE] = 1'b1;
      end

      fail[FLD_SOFT_OUT] = job.soft_out && !SOFT_OUT_EN;
      unsupported[FLD_SOFT_OUT] = job.soft_out && !SOFT_OUT_EN;

      fail[FLD_IN_SHIFT] = job.in_shift == 3'sb100;
      fail[FLD_HALF_LIMIT] = job.half_limit == '0 || job.half_limit > HALF_W'(HALF_MAX);
      fail[FLD_MIN_HALF] = job.min_half > job.half_limit;
      fail[FLD_CRC] = job.crc_len > CRC_LEN_W'(CRC_W) || K_W'(job.crc_len) >= job.k ||
          (job.crc_poly >> job.crc_len) != '0;
      fail[FLD_SCALE] = !job_scale_fits;
    end

    // ADDR, only for the buffers the job touches
    fail[FLD_ADDR] = !job_addr_fits[SLOT_IN] || !job_addr_fits[SLOT_OUT] ||
        (job.ilv_mode == ILV_TABLE && !job_addr_fits[SLOT_TABLE]) ||
        (is_decode && job.harq_mode != HARQ_OFF && !job_addr_fits[SLOT_HARQ]) ||
        (is_decode && job.soft_out && !job_addr_fits[SLOT_SOFT]);
  end

  // ===========================================================================
  // Sequencing
  // ===========================================================================
  logic [CHECKS:1] fail_reg;
  logic [CHECKS:1] unsupported_reg;

  // The arithmetic test only matters when OP to ILV_MODE passed
  assign qpp_start = state == CHECK_TEST && fail[LAST_BEFORE_QPP:1] == '0 &&
      job.ilv_mode == ILV_QPP && qpp_range;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= CHECK_IDLE;
    end else begin
      unique case (state)
        CHECK_IDLE: if (in_valid) state <= in_err ? CHECK_DONE : CHECK_TEST;
        CHECK_TEST: state <= CHECK_QPP;
        CHECK_QPP:  if (result_ready) state <= CHECK_DONE;
        CHECK_DONE: if (out_ready) state <= CHECK_IDLE;
        default:    state <= CHECK_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == CHECK_TEST) begin
      fail_reg        <= fail;
      unsupported_reg <= unsupported;
      qpp_wanted      <= qpp_start;
    end
  end

  ptd_jq_qpp u_qpp (
      .clk  (clk),
      .rst_n(rst_n),
      .start(qpp_start),
      .k    (job.k),
      .f1   (job.f1),
      .f2   (job.f2),
      .done (qpp_done),
      .pass (qpp_pass)
  );

  // ===========================================================================
  // Result, first failing check wins
  // ===========================================================================
  logic [CHECKS:1] fail_all;

  always_comb begin
    result_ready      = !qpp_wanted || qpp_done;
    fail_all          = fail_reg;
    fail_all[FLD_QPP] = fail_reg[FLD_QPP] || (qpp_wanted && !qpp_pass);
    result_status     = ST_OK;
    result_field      = FLD_NONE;
    for (int check = CHECKS; check >= 1; check--) begin
      if (fail_all[check]) begin
        result_status = unsupported_reg[check] ? ST_UNSUPPORTED : ST_BAD_FIELD;
        result_field  = 8'(check);
      end
    end
  end

  assign in_ready  = state == CHECK_IDLE;
  assign out_valid = state == CHECK_DONE;
  assign out_job   = job;

endmodule
