// =============================================================================
// ptd_agu.sv : interleaver address generator
// =============================================================================

module ptd_agu
  import ptd_pkg::*;
#(
    parameter bit TABLE_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    ptd_job_if.dst       job_in,
    ptd_job_if.src       job_out,
    ptd_job_if.mon       loaded,
    ptd_dma_rd_if.client table_rd,
    ptd_half_if.agu      half,
    ptd_addr_if.src      addr,

    // write-back outcome of a token passed on before its write-back ended
    input logic wb_note
);

  localparam int unsigned PAIR_W = K_W - 1;
  localparam int unsigned FIFO_DEPTH = 2;


  typedef logic [LANES-1:0][K_W-1:0] lane_addr_t;

  typedef enum logic [2:0] {
    JOB_IDLE,
    JOB_WAIT,
    JOB_PREP,
    JOB_HOLD,
    JOB_TABLE,
    JOB_OUT
  } job_state_e;

  function automatic k_t mod_add(input k_t a, input k_t b, input k_t modulus);
    logic [K_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? k_t'(sum - {1'b0, modulus}) : k_t'(sum);
  endfunction

  function automatic logic [1:0] log_of(input logic [WIN_COUNT_W-1:0] windows);
    unique case (windows)
      4'd2:    return 2'd1;
      4'd4:    return 2'd2;
      4'd8:    return 2'd3;
      default: return 2'd0;
    endcase
  endfunction

  // ===========================================================================
  // Job intake
  // ===========================================================================
  job_state_e       job_state;
  job_t             job_q;
  logic             table_job;
  logic             prep_start;
  logic             prep_done;
  // Used only by the table RAM, which TABLE_EN = 0 leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic             load_start;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             load_done;
  status_e          load_status;
  logic       [7:0] load_detail;
  logic             commit;
  logic             handed;
  logic             early_out;
  logic             wb_pending;

  logic             shadow_valid;
  logic             shadow_table;
  logic             shadow_slot;
  k_t               shadow_k;
  logic       [1:0] shadow_log;

  assign table_job = TABLE_EN && job_q.ilv_mode == ILV_TABLE;
  assign job_in.ready = job_state == JOB_IDLE;

  // A QPP job cannot fail its set-up, so its token leaves as soon as the
  // preparation starts and the load stage starts its reads 30 cycles earlier.
  // The decode stage still waits for agu_ready before it uses the shadow.
  assign early_out = !table_job && (job_state == JOB_PREP) && !handed;
  assign job_out.valid = ((job_state == JOB_OUT) && !handed) || early_out;

  always_comb begin
    job_out.job = job_q;
    if (early_out) job_out.job.setup_held = 1'b1;
  end

  assign prep_start = job_state == JOB_WAIT && !shadow_valid;
  assign load_start = table_job && !wb_pending &&
                      ((job_state == JOB_PREP && prep_done) || job_state == JOB_HOLD);
  assign commit = (job_state == JOB_PREP && prep_done && !table_job) ||
                  (job_state == JOB_TABLE && load_done && load_status == ST_OK);
  assign half.agu_ready = shadow_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state <= JOB_IDLE;
      handed    <= 1'b0;
    end else begin
      if (job_state == JOB_IDLE) begin
        handed <= 1'b0;
      end else if (job_out.valid && job_out.ready) begin
        handed <= 1'b1;
      end
      unique case (job_state)
        JOB_IDLE: begin
          if (job_in.valid) job_state <= (job_in.job.status == ST_OK) ? JOB_WAIT : JOB_OUT;
        end
        JOB_WAIT:  if (prep_start) job_state <= JOB_PREP;
        JOB_PREP: begin
          if (prep_done) job_state <= !table_job ? JOB_OUT : wb_pending ? JOB_HOLD : JOB_TABLE;
        end
        JOB_HOLD:  if (!wb_pending) job_state <= JOB_TABLE;
        JOB_TABLE: if (load_done) job_state <= JOB_OUT;
        JOB_OUT:   if (handed || job_out.ready) job_state <= JOB_IDLE;
        default:   job_state <= JOB_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (job_state == JOB_IDLE && job_in.valid) begin
      job_q            <= job_in.job;
      job_q.setup_held <= 1'b0;
    end else if (commit) begin
      job_q.setup_held <= 1'b1;
    end else if (job_state == JOB_TABLE && load_done && load_status != ST_OK) begin
      job_q.status    <= load_status;
      job_q.err_field <= load_detail;
    end
  end

  // A HARQ job that found both channel-store halves free leaves the load stage
  // with HARQ_STATE PENDING, and its write-back ends at wb_note. Table reads
  // wait for the note, because no read of a later job on the same HARQ buffer
  // may start before the last write response.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_pending <= 1'b0;
    end else if (loaded.valid && loaded.ready && loaded.job.harq_state == HARQ_PENDING) begin
      wb_pending <= 1'b1;
    end else if (wb_note) begin
      wb_pending <= 1'b0;
    end
  end

  // ===========================================================================
  // Shadow configuration
  // ===========================================================================
  logic       [   PAIR_W-1:0]                prep_win_pairs;
  logic       [EXT_BANKS-1:0][   PAIR_W-1:0] prep_bank_start;
  logic       [  ENGINES-1:0][   PAIR_W-1:0] prep_win_start;
  logic       [  ENGINES-1:0][EXT_ROW_W-1:0] prep_win_row;
  lane_addr_t                                prep_lane_pi;
  lane_addr_t                                prep_lane_step;
  k_t                                        prep_lane_inc;

  ptd_agu_prep u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .start     (prep_start),
      .k         (job_q.k),
      .win_log   (log_of(job_q.windows)),
      .f1        (job_q.f1),
      .f2        (job_q.f2),
      .done      (prep_done),
      .win_pairs (prep_win_pairs),
      .bank_start(prep_bank_start),
      .win_start (prep_win_start),
      .win_row   (prep_win_row),
      .lane_pi   (prep_lane_pi),
      .lane_step (prep_lane_step),
      .lane_inc  (prep_lane_inc)
  );

  logic act_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_valid <= 1'b0;
    end else if (commit) begin
      shadow_valid <= 1'b1;
    end else if (half.job_switch || half.job_drop) begin
      shadow_valid <= 1'b0;
    end
  end

  // A table job loads the slot the decoding job does not use
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_table <= 1'b0;
      shadow_slot  <= 1'b0;
      shadow_k     <= '0;
      shadow_log   <= '0;
    end else if (commit) begin
      shadow_table <= table_job;
      shadow_slot  <= !act_slot;
      shadow_k     <= job_q.k;
      shadow_log   <= log_of(job_q.windows);
    end
  end

  // ===========================================================================
  // Active configuration
  // ===========================================================================
  k_t                                      act_k;
  logic                                    act_table;
  logic       [ENGINES-1:0]                act_win_en;
  logic       [ PAIR_W-1:0]                act_win_pairs;
  logic       [ENGINES-1:0][   PAIR_W-1:0] act_win_start;
  // Used only by the table RAM, which TABLE_EN = 0 leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [ENGINES-1:0][EXT_ROW_W-1:0] act_win_row;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_addr_t                              act_lane_pi;
  lane_addr_t                              act_lane_step;
  k_t                                      act_lane_inc;
  logic       [  LANES-1:0]                act_lane_en;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_k         <= '0;
      act_table     <= 1'b0;
      act_slot      <= 1'b0;
      act_win_en    <= '0;
      act_win_pairs <= '0;
    end else if (half.job_switch) begin
      act_k         <= shadow_k;
      act_table     <= shadow_table;
      act_slot      <= shadow_slot;
      act_win_pairs <= prep_win_pairs;
      for (int w = 0; w < ENGINES; w++) begin
        act_win_en[w] <= (w >> shadow_log) == 0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (half.job_switch) begin
      act_win_start <= prep_win_start;
      act_win_row   <= prep_win_row;
      act_lane_pi   <= prep_lane_pi;
      act_lane_step <= prep_lane_step;
      act_lane_inc  <= prep_lane_inc;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_en
    assign act_lane_en[lane] = act_win_en[lane/2];
  end

  // ===========================================================================
  // Address stream
  // ===========================================================================
  logic                        streaming;
  logic                        stream_table;
  logic       [    PAIR_W-1:0] issue_beat;
  logic                        issue_last;
  logic                        issue;
  lane_addr_t                  lane_pi;
  lane_addr_t                  lane_step;
  k_t                          lane_inc;
  logic                        s1_valid;
  logic                        s1_table;
  logic                        s1_last;
  lane_addr_t                  s1_pi;
  // Used only by the table RAM, which TABLE_EN = 0 leaves out
  /* verilator lint_off UNUSEDSIGNAL */
  logic                        table_read;
  logic       [    PAIR_W-1:0] table_beat;
  /* verilator lint_on UNUSEDSIGNAL */
  lane_addr_t                  table_addr;
  lane_addr_t                  s1_addr;

  lane_addr_t                  fifo_addr    [FIFO_DEPTH];
  logic       [FIFO_DEPTH-1:0] fifo_last;
  logic                        fifo_wr_ptr;
  logic                        fifo_rd_ptr;
  logic       [           1:0] fifo_count;
  logic                        fifo_empty;
  logic                        fifo_push;
  logic                        fifo_pop;

  // A new beat passes the empty FIFO in the cycle it leaves s1, which saves a
  // cycle at the start of every half-iteration
  assign issue_last = issue_beat == act_win_pairs - 1'b1;
  assign fifo_empty = fifo_count == '0;
  assign fifo_pop = addr.valid && addr.ready && !fifo_empty;
  assign fifo_push = s1_valid && !(addr.valid && addr.ready && fifo_empty);
  // The slot freed by a pop in this cycle counts, so the stream runs at one
  // beat per cycle with two entries
  assign issue = streaming && (int'(fifo_count) + int'(s1_valid) - int'(fifo_pop)) < FIFO_DEPTH;

  always_ff @(posedge clk) begin
    if (!rst_n || half.job_switch) begin
      streaming    <= 1'b0;
      stream_table <= 1'b0;
      issue_beat   <= '0;
    end else if (half.half_start) begin
      streaming    <= 1'b1;
      stream_table <= half.constituent && act_table;
      issue_beat   <= '0;
    end else if (issue) begin
      issue_beat <= issue_beat + 1'b1;
      if (issue_last) streaming <= 1'b0;
    end
  end

  // Natural order runs the same recursion with pi(wS) = wS and a step of 2
  always_ff @(posedge clk) begin
    if (half.half_start) begin
      for (int w = 0; w < ENGINES; w++) begin
        for (int parity = 0; parity < 2; parity++) begin
          if (half.constituent) begin
            lane_pi[2*w+parity]   <= act_lane_pi[2*w+parity];
            lane_step[2*w+parity] <= act_lane_step[2*w+parity];
          end else begin
            lane_pi[2*w+parity]   <= {act_win_start[w], parity[0]};
            lane_step[2*w+parity] <= k_t'(2);
          end
        end
      end
      lane_inc <= half.constituent ? act_lane_inc : '0;
    end else if (issue) begin
      for (int lane = 0; lane < LANES; lane++) begin
        lane_pi[lane]   <= mod_add(lane_pi[lane], lane_step[lane], act_k);
        lane_step[lane] <= mod_add(lane_step[lane], lane_inc, act_k);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || half.job_switch || half.half_start) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      s1_table <= stream_table;
      s1_last  <= issue_last;
      s1_pi    <= lane_pi;
    end
  end

  // The table RAM output is registered, so each beat is read one cycle ahead
  // of its issue, beat 0 in the half_start cycle and every later beat in the
  // issue cycle of the beat before. Its lanes then reach s1 with the QPP lanes.
  assign table_read = (half.half_start && half.constituent && act_table) ||
                      (issue && stream_table && !issue_last);
  assign table_beat = half.half_start ? '0 : issue_beat + 1'b1;

  assign s1_addr = s1_table ? table_addr : s1_pi;

  always_ff @(posedge clk) begin
    if (!rst_n || half.job_switch || half.half_start) begin
      fifo_wr_ptr <= 1'b0;
      fifo_rd_ptr <= 1'b0;
      fifo_count  <= '0;
    end else begin
      if (fifo_push) fifo_wr_ptr <= !fifo_wr_ptr;
      if (fifo_pop) fifo_rd_ptr <= !fifo_rd_ptr;
      fifo_count <= fifo_count + 2'(fifo_push) - 2'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_addr[fifo_wr_ptr] <= s1_addr;
      fifo_last[fifo_wr_ptr] <= s1_last;
    end
  end

  // Beats left over from an abandoned half-iteration are dropped at the
  // switch, so valid is forced low in that cycle
  assign addr.valid           = (!fifo_empty || s1_valid) && !half.job_switch;
  assign addr.addr            = fifo_empty ? s1_addr : fifo_addr[fifo_rd_ptr];
  assign addr.lane_en         = act_lane_en;
  assign addr.last            = addr.valid && (fifo_empty ? s1_last : fifo_last[fifo_rd_ptr]);
  assign addr.geom_k          = shadow_k;
  assign addr.geom_table      = shadow_table;
  assign addr.geom_bank_start = prep_bank_start;

  // ===========================================================================
  // Table RAM
  // ===========================================================================
  if (TABLE_EN) begin : g_table
    ptd_agu_table u_table (
        .clk           (clk),
        .rst_n         (rst_n),
        .table_rd      (table_rd),
        .load_start    (load_start),
        .load_addr     (job_q.table_addr),
        .load_k        (job_q.k),
        .load_slot     (!act_slot),
        .load_win_start(prep_win_start),
        .load_win_row  (prep_win_row),
        .load_done     (load_done),
        .load_status   (load_status),
        .load_detail   (load_detail),
        .read_en       (table_read),
        .read_beat     (table_beat),
        .read_slot     (act_slot),
        .read_win_en   (act_win_en),
        .read_win_row  (act_win_row),
        .read_addr     (table_addr)
    );
  end else begin : g_no_table
    ptd_dma_rd_idle u_table_idle (.port(table_rd));
    assign load_done   = 1'b0;
    assign load_status = ST_OK;
    assign load_detail = '0;
    assign table_addr  = '0;
  end

endmodule
