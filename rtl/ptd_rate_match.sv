// =============================================================================
// ptd_rate_match.sv : circular-buffer scan, puncturing and bit packing
// =============================================================================

// The scan reads one 64-position word per cycle from k0 on, wrapping after
// the word that holds Ncb - 1, and keeps the transmitted positions until E
// bits have been sent. The few words still in flight when the count is
// reached are dropped.
module ptd_rate_match
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // parameters, prepared while the job is encoded
    input  logic           setup_start,
    input  logic           setup_set,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t       setup_job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           setup_busy,
    output logic     [1:0] setup_ready,

    // job
    input  logic     start,
    input  logic     buffer,
    // Each stage reads only its own fields of the job token
    /* verilator lint_off UNUSEDSIGNAL */
    input  enc_job_t job,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     done,

    // circular buffer reads
    output logic                      sys_re,
    output logic     [SYS_ADDR_W-1:0] sys_raddr,
    input  cb_word_t                  sys_rdata,
    output logic                      par_re,
    output logic     [PAR_ADDR_W-1:0] par_raddr,
    input  cb_word_t                  par_rdata,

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
  logic                 job_buffer;
  logic [CB_WORD_W-1:0] boundary_word;
  logic [ CB_OFS_W-1:0] boundary_ofs;
  logic [CB_WORD_W-1:0] last_word;
  logic [ CB_OFS_W-1:0] last_ofs;
  logic [ CB_OFS_W-1:0] start_ofs;
  logic [ PERIOD_W-1:0] period;
  logic [PATTERN_W-1:0] pattern;
  logic [  PHASE_W-1:0] phase_step;
  logic [  PHASE_W-1:0] phase_boundary;

  k_t                   boundary;
  ncb_t                 last_pos;

  assign boundary = job.k + k_t'({job.memory, 1'b0});
  assign last_pos = ncb_of(job.k, job.memory) - 1'b1;

  always_ff @(posedge clk) begin
    if (start) begin
      job_buffer     <= buffer;
      boundary_word  <= CB_WORD_W'(boundary >> CB_OFS_W);
      boundary_ofs   <= boundary[CB_OFS_W-1:0];
      last_word      <= last_pos[NCB_W-1:CB_OFS_W];
      last_ofs       <= last_pos[CB_OFS_W-1:0];
      start_ofs      <= job.k0[CB_OFS_W-1:0];
      period         <= job.punct_period;
      pattern        <= set_pattern[buffer];
      phase_step     <= set_step[buffer];
      phase_boundary <= set_boundary[buffer];
    end
  end

  // ===========================================================================
  // Scan
  // ===========================================================================
  logic                 scanning;
  logic                 issue;
  logic [CB_WORD_W-1:0] word;
  logic [  PHASE_W-1:0] phase;
  logic [  PHASE_W-1:0] word_phase;
  logic [    PHASE_W:0] phase_sum;
  logic                 first;
  logic                 stop;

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
      phase <= set_start[buffer];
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
  assign sys_raddr   = {job_buffer, word[SYS_WORD_W-1:0]};
  assign par_re      = issue;
  assign par_raddr   = {job_buffer, parity_word[PAR_WORD_W-1:0]};

  // ===========================================================================
  // Word assembly and selection
  // ===========================================================================
  logic               read_valid;
  logic               read_before;
  logic               read_at;
  logic               read_first;
  logic               read_last;
  logic [PHASE_W-1:0] read_phase;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
    end else begin
      read_valid <= issue;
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
  logic     [PATTERN_W-1:0] window;

  assign window = pattern >> read_phase;

  always_comb begin
    for (int j = 0; j < CB_WORD; j++) begin
      logic from_sys;
      logic in_range;
      from_sys = read_before || (read_at && CB_OFS_W'(j) < boundary_ofs);
      in_range  = !(read_first && CB_OFS_W'(j) < start_ofs) && !(read_last && CB_OFS_W'(j) > last_ofs);
      merged[j] = from_sys ? sys_rdata[j] : par_rdata[j];
      select[j] = in_range && (from_sys || window[j]);
    end
  end

  logic     select_valid;
  cb_word_t select_data;
  cb_word_t select_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_valid <= 1'b0;
    end else begin
      select_valid <= read_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid) begin
      select_data <= merged;
      select_mask <= select;
    end
  end

  // ===========================================================================
  // Gather
  // ===========================================================================
  logic                   compact_busy;
  logic                   gathered_valid;
  cb_word_t               gathered_bits;
  logic     [COUNT_W-1:0] gathered_count;

  ptd_rm_compact u_compact (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (select_valid),
      .in_data  (select_data),
      .in_select(select_mask),
      .busy     (compact_busy),
      .out_valid(gathered_valid),
      .out_bits (gathered_bits),
      .out_count(gathered_count)
  );

  // ===========================================================================
  // Bit count
  // ===========================================================================
  logic     [    E_W-1:0] remaining;
  logic                   counting;
  logic                   take_last;
  logic     [COUNT_W-1:0] take_count;
  cb_word_t               take_mask;

  assign take_last  = {{(E_W - COUNT_W) {1'b0}}, gathered_count} >= remaining;
  assign take_count = take_last ? COUNT_W'(remaining) : gathered_count;

  always_comb begin
    for (int j = 0; j < CB_WORD; j++) begin
      take_mask[j] = COUNT_W'(j) < take_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counting <= 1'b0;
    end else if (start) begin
      counting <= 1'b1;
    end else if (gathered_valid && counting && take_last) begin
      counting <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      remaining <= job.e;
    end else if (gathered_valid && counting) begin
      remaining <= remaining - E_W'(take_count);
    end
  end

  assign stop = gathered_valid && counting && take_last;

  logic                   pack_valid;
  cb_word_t               pack_bits;
  logic     [COUNT_W-1:0] pack_count;
  logic                   pack_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pack_valid <= 1'b0;
    end else begin
      pack_valid <= gathered_valid && counting;
    end
  end

  always_ff @(posedge clk) begin
    if (gathered_valid) begin
      pack_bits  <= gathered_bits & take_mask;
      pack_count <= take_count;
      pack_last  <= take_last;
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

  // The job ends with its last beat, once the dropped words have left
  logic busy_pipe;
  logic ending;

  assign busy_pipe = read_valid || select_valid || compact_busy || gathered_valid || pack_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ending <= 1'b0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (push && push_last) ending <= 1'b1;
      if (ending && !scanning && !busy_pipe) begin
        ending <= 1'b0;
        done   <= 1'b1;
      end
    end
  end

endmodule
