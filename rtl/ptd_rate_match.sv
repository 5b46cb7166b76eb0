// =============================================================================
// ptd_rate_match.sv : circular-buffer scan, puncturing and bit packing
// =============================================================================

module ptd_rate_match
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // parameters, prepared for the next two jobs
    input  logic           setup_start,
    input  logic           setup_set,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t       setup_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           setup_free,
    input  logic           setup_free_set,
    output logic           setup_busy,
    output logic     [1:0] setup_ready,

    // job
    input  logic      start,
    input  logic      set,
    input  sys_addr_t sys_base,
    input  par_addr_t par_base,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t  job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      stop,

    // circular buffer reads
    output logic      sys_re,
    output sys_addr_t sys_raddr,
    input  cb_word_t  sys_rdata,
    output logic      par_re,
    output par_addr_t par_raddr,
    input  cb_word_t  par_rdata,

    // output beats
    input  logic  room,
    output logic  push,
    output beat_t push_data,
    output logic  push_last
);

  // ===========================================================================
  // Per-buffer parameters
  // ===========================================================================
  logic [1:0][PATTERN_W-1:0] set_pattern;
  logic [1:0][  PHASE_W-1:0] set_step;
  logic [1:0][  PHASE_W-1:0] set_boundary;
  logic [1:0][  PHASE_W-1:0] set_start;

  ptd_rm_setup u_setup (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (setup_start),
      .set           (setup_set),
      .k             (setup_job.k),
      .memory        (setup_job.memory),
      .start_word    (setup_job.k0[NCB_W-1:CB_OFS_W]),
      .punct_mask    (setup_job.punct_mask),
      .punct_period  (setup_job.punct_period),
      .free          (setup_free),
      .free_set      (setup_free_set),
      .busy          (setup_busy),
      .ready         (setup_ready),
      .pattern       (set_pattern),
      .phase_step    (set_step),
      .phase_boundary(set_boundary),
      .phase_start   (set_start)
  );

  // ===========================================================================
  // Job registers
  // ===========================================================================
  sys_addr_t                 job_sys_base;
  par_addr_t                 job_par_base;
  logic      [CB_WORD_W-1:0] boundary_word;
  logic      [ CB_OFS_W-1:0] boundary_ofs;
  logic                      scanning;
  logic      [CB_WORD_W-1:0] last_word;
  logic      [ CB_OFS_W-1:0] last_ofs;
  logic      [ CB_OFS_W-1:0] start_ofs;
  logic      [ PERIOD_W-1:0] period;
  logic      [PATTERN_W-1:0] pattern;
  logic      [  PHASE_W-1:0] phase_step;
  logic      [  PHASE_W-1:0] phase_boundary;

  k_t                        boundary;
  ncb_t                      last_pos;

  assign boundary = job.k + k_t'({job.memory, 1'b0});
  assign last_pos = ncb_of(job.k, job.memory) - 1'b1;

  always_ff @(posedge clk) begin
    if (start) begin
      job_sys_base   <= sys_base;
      job_par_base   <= par_base;
      boundary_word  <= CB_WORD_W'(boundary >> CB_OFS_W);
      boundary_ofs   <= boundary[CB_OFS_W-1:0];
      last_word      <= last_pos[NCB_W-1:CB_OFS_W];
      last_ofs       <= last_pos[CB_OFS_W-1:0];
      start_ofs      <= job.k0[CB_OFS_W-1:0];
      period         <= job.punct_period;
      pattern        <= set_pattern[set];
      phase_step     <= set_step[set];
      phase_boundary <= set_boundary[set];
    end
  end

  // ===========================================================================
  // Scan
  // ===========================================================================
  logic                 issue;
  logic [CB_WORD_W-1:0] word;
  logic [  PHASE_W-1:0] phase;
  logic [  PHASE_W-1:0] word_phase;
  logic [    PHASE_W:0] phase_sum;
  logic                 first;

  assign issue      = scanning && room;
  assign word_phase = (word == boundary_word) ? phase_boundary : phase;
  assign phase_sum  = {1'b0, word_phase} + {1'b0, phase_step};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning <= 1'b0;
    end else if (start) begin
      scanning <= 1'b1;
    end else if (stop) begin
      scanning <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      word  <= job.k0[NCB_W-1:CB_OFS_W];
      phase <= set_start[set];
      first <= 1'b1;
    end else if (issue) begin
      word <= (word == last_word) ? '0 : word + 1'b1;
      phase <= (phase_sum >= (PHASE_W + 1)'(period)) ? PHASE_W'(phase_sum - (PHASE_W + 1)'(period))
                                                      : PHASE_W'(phase_sum);
      first <= 1'b0;
    end
  end

  logic [PAR_WORD_W-1:0] parity_word;

  assign parity_word = PAR_WORD_W'(word - boundary_word);
  assign sys_re      = issue;
  assign sys_raddr   = job_sys_base + sys_addr_t'(word);
  assign par_re      = issue;
  assign par_raddr   = job_par_base + par_addr_t'(parity_word);

  // ===========================================================================
  // Word assembly and selection
  // ===========================================================================
  logic               read_valid;
  logic               read_before;
  logic               read_at;
  logic               read_first;
  logic               read_last;
  logic [PHASE_W-1:0] read_phase;

  // The bits of a word are counted two cycles after its read, so the scan
  // runs two words past E. Those words are dropped here and in the select stage.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_before <= word < boundary_word;
      read_at     <= word == boundary_word;
      read_first  <= first;
      read_last   <= word == last_word;
      read_phase  <= word_phase;
    end
  end

  cb_word_t                 merged;
  cb_word_t                 select;
  logic     [  COUNT_W-1:0] select_count;
  logic     [PATTERN_W-1:0] window;

  assign window = pattern >> read_phase;

  always_comb begin
    for (int j = 0; j < CB_WORD; j++) begin
      logic from_sys;
      logic in_range;
      from_sys = read_before || (read_at && CB_OFS_W'(j) < boundary_ofs);
      in_range = !(read_first && CB_OFS_W'(j) < start_ofs) &&
          !(read_last && CB_OFS_W'(j) > last_ofs);
      merged[j] = from_sys ? sys_rdata[j] : par_rdata[j];
      select[j] = in_range && (from_sys || window[j]);
    end
    select_count = '0;
    for (int j = 0; j < CB_WORD; j++) begin
      select_count = select_count + COUNT_W'(select[j]);
    end
  end

  logic                   select_valid;
  cb_word_t               select_data;
  cb_word_t               select_mask;
  logic     [COUNT_W-1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= read_valid && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      select_data <= merged;
      select_mask <= select;
      count       <= select_count;
    end
  end

  // ===========================================================================
  // Bit count
  // ===========================================================================
  logic [    E_W-1:0] remaining;
  logic               take_last;
  logic [COUNT_W-1:0] take_count;

  assign take_last  = {{(E_W - COUNT_W) {1'b0}}, count} >= remaining;
  assign take_count = take_last ? COUNT_W'(remaining) : count;
  assign stop       = select_valid && take_last;

  always_ff @(posedge clk) begin
    if (start) begin
      remaining <= job.e;
    end else if (select_valid) begin
      remaining <= remaining - E_W'(take_count);
    end
  end

  // ===========================================================================
  // Gather
  // ===========================================================================
  logic                   gathered_valid;
  cb_word_t               gathered_bits;

  logic     [  COUNT_W:0] gathered_side;
  logic     [COUNT_W-1:0] gathered_take;
  logic                   gathered_last;
  cb_word_t               take_mask;

  // Only the bits up to E are kept from a job's last word
  ptd_rm_compact #(
      .SIDE_W(COUNT_W + 1)
  ) u_compact (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select_valid),
      .in_data  (select_data),
      .in_select(select_mask),
      .in_side  ({take_last, take_count}),
      .out_valid(gathered_valid),
      .out_bits (gathered_bits),
      .out_side (gathered_side)
  );

  assign {gathered_last, gathered_take} = gathered_side;

  always_comb begin
    for (int j = 0; j < CB_WORD; j++) begin
      take_mask[j] = COUNT_W'(j) < gathered_take;
    end
  end

  logic                   pack_valid;
  cb_word_t               pack_bits;
  logic     [COUNT_W-1:0] pack_count;
  logic                   pack_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_valid <= 1'b0;
    end else begin
      pack_valid <= gathered_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (gathered_valid) begin
      pack_bits  <= gathered_bits & take_mask;
      pack_count <= gathered_take;
      pack_last  <= gathered_last;
    end
  end

  // ===========================================================================
  // Packing
  // ===========================================================================
  ptd_rm_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pack_valid),
      .in_bits  (pack_bits),
      .in_count (pack_count),
      .in_last  (pack_last),
      .push     (push),
      .push_data(push_data),
      .push_last(push_last)
  );

endmodule
