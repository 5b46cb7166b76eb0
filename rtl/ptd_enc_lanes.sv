// =============================================================================
// ptd_enc_lanes.sv : natural and interleaved input bits, 16 per group
// =============================================================================

// Lanes 0 to 7 read bank copy 0 and lanes 8 to 15 copy 1, each lane in bank
// pi mod 8. With QPP, pi(j) mod 8 follows j mod 8 and is a permutation of the
// banks, so every group is served in one cycle. Table entries can collide and
// a collision holds the group until every lane has been served. A QPP job can
// start on the clock edge that issues the last group of the one before.
module ptd_enc_lanes
  import ptd_pkg::*;
  import ptd_enc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // job
    input  logic                      start,
    input  k_t                        k,
    input  ilv_mode_e                 ilv_mode,
    input  in_addr_t                  base,
    input  ctx_t                      ctx,
    input  logic      [  GROUP_W-1:0] groups,
    input  logic                      half_last,
    input  k_t        [ENC_LANES-1:0] pi_start,
    input  k_t        [ENC_LANES-1:0] step_start,
    input  k_t                        step_delta,
    output logic                      idle,
    output logic                      finishing,
    output logic                      rows_done,

    // table stream
    input  logic        tbl_data_valid,
    output logic        tbl_data_ready,
    input  beat_t       tbl_data,
    input  logic        tbl_data_last,
    input  logic        tbl_data_err,
    input  logic  [1:0] tbl_data_resp,

    // input buffer reads
    output logic                                                     nat_re,
    output in_addr_t                                                 nat_raddr,
    input  beat_t                                                    nat_rdata,
    output logic     [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_re,
    output in_addr_t [IN_COPIES-1:0][IN_BANKS-1:0]                   bank_raddr,
    input  logic     [IN_COPIES-1:0][IN_BANKS-1:0][IN_BANK_BITS-1:0] bank_rdata,

    // groups of 16 steps, in order
    output logic                 grp_valid,
    output logic                 grp_first,
    output logic                 grp_last,
    output logic                 grp_half,
    output ctx_t                 grp_ctx,
    output logic [ENC_LANES-1:0] grp_natural,
    output logic [ENC_LANES-1:0] grp_permuted,

    // outcome
    output logic       done,
    output logic       tbl_failed,
    output logic [1:0] tbl_resp,
    output logic       tbl_bad
);

  localparam int unsigned KEY_W = IN_BANK_W + 1;

  function automatic k_t mod_add(input k_t a, input k_t b, input k_t modulus);
    logic [K_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum >= {1'b0, modulus}) ? k_t'(sum - {1'b0, modulus}) : k_t'(sum);
  endfunction

  // ===========================================================================
  // Job registers
  // ===========================================================================
  k_t                     job_k;
  logic                   job_table;
  in_addr_t               job_base;
  ctx_t                   job_ctx;
  logic     [GROUP_W-1:0] job_groups;
  logic                   job_half_last;
  k_t                     job_delta;
  logic                   table_open;
  logic                   outcome_pending;

  always_ff @(posedge clk) begin
    if (start) begin
      job_k         <= k;
      job_base      <= base;
      job_ctx       <= ctx;
      job_groups    <= groups;
      job_half_last <= half_last;
      job_delta     <= step_delta;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_table <= 1'b0;
    end else if (start) begin
      job_table <= ilv_mode == ILV_TABLE;
    end
  end

  // ===========================================================================
  // Table stream
  // ===========================================================================
  // Beats are taken only for a table job in the lanes
  beat_t [1:0]      queue_data;
  logic  [1:0]      queue_err;
  logic  [1:0][1:0] queue_resp;
  logic  [1:0]      queue_count;
  logic             queue_push;
  logic             queue_pop;

  assign tbl_data_ready = table_open && queue_count != 2'd2;
  assign queue_push     = tbl_data_valid && tbl_data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_count + 2'(queue_push) - 2'(queue_pop);
    end
  end

  // Entry 0 is the head
  always_ff @(posedge clk) begin
    if (queue_pop) begin
      queue_data[0] <= queue_data[1];
      queue_err[0]  <= queue_err[1];
      queue_resp[0] <= queue_resp[1];
    end
    if (queue_push) begin
      if (queue_count == 2'd0 || (queue_count == 2'd1 && queue_pop)) begin
        queue_data[0] <= tbl_data;
        queue_err[0]  <= tbl_data_err;
        queue_resp[0] <= tbl_data_resp;
      end else begin
        queue_data[1] <= tbl_data;
        queue_err[1]  <= tbl_data_err;
        queue_resp[1] <= tbl_data_resp;
      end
    end
  end

  // ===========================================================================
  // Group issue
  // ===========================================================================
  logic                            active;
  logic                            loaded;
  logic [  GROUP_W-1:0]            group;
  k_t   [ENC_LANES-1:0]            lane_pi;
  k_t   [ENC_LANES-1:0]            lane_step;
  logic [ENC_LANES-1:0]            pending;
  logic [ENC_LANES-1:0][KEY_W-1:0] lane_key;
  logic [ENC_LANES-1:0]            blocked;
  logic [ENC_LANES-1:0]            grant;
  logic                            group_done;
  logic                            group_is_last;
  logic                            take_beat;
  logic [  GROUP_W-1:0]            next_group;
  logic [ENC_LANES-1:0]            next_lanes;
  logic [ENC_LANES-1:0]            beat_in_range;

  assign group_is_last = group == job_groups - 1'b1;
  assign group_done = active && loaded && (pending & ~grant) == '0;
  // A QPP group is never held by a bank conflict, so the chained start does
  // not wait for the conflict check
  assign finishing = active && loaded && group_is_last && !job_table;
  assign rows_done = group_done && group_is_last;
  assign idle = !active && !outcome_pending;
  assign next_group = group_done ? group + 1'b1 : group;
  assign next_lanes = (next_group == job_groups - 1'b1 && job_half_last)
                    ? ENC_LANES'({HALF_LANES{1'b1}}) : '1;

  // A table group is fetched while the current one finishes
  assign take_beat = active && job_table && (!loaded || group_done)
                  && !(group_done && group_is_last) && queue_count != '0;
  assign queue_pop = take_beat;

  always_comb begin
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      beat_in_range[lane] = queue_data[0][lane*TABLE_ENTRY_W+:TABLE_ENTRY_W]
                          < TABLE_ENTRY_W'(job_k);
      lane_key[lane] = {lane >= HALF_LANES, lane_pi[lane][IN_BANK_W-1:0]};
    end
  end

  ptd_perm_blocked #(
      .LANE_COUNT(ENC_LANES),
      .KEY_W     (KEY_W)
  ) u_blocked (
      .pending(pending),
      .key    (lane_key),
      .blocked(blocked)
  );

  assign grant = (active && loaded) ? pending & ~blocked : '0;

  // A failed table beat ends the job with one empty last group, so that the
  // circular buffer still closes the job in order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active     <= 1'b0;
      loaded     <= 1'b0;
      table_open <= 1'b0;
    end else if (start) begin
      active     <= 1'b1;
      loaded     <= ilv_mode == ILV_QPP;
      table_open <= ilv_mode == ILV_TABLE;
    end else begin
      if (group_done && group_is_last) active <= 1'b0;
      if (queue_push && tbl_data_last) table_open <= 1'b0;
      if (job_table) begin
        if (take_beat) loaded <= 1'b1;
        else if (group_done) loaded <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      group     <= '0;
      lane_pi   <= pi_start;
      lane_step <= step_start;
      pending   <= (groups == GROUP_W'(1) && half_last) ? ENC_LANES'({HALF_LANES{1'b1}}) : '1;
    end else begin
      group <= next_group;
      if (job_table) begin
        if (take_beat && queue_err[0]) begin
          group   <= job_groups - 1'b1;
          pending <= '0;
        end else if (take_beat) begin
          for (int lane = 0; lane < ENC_LANES; lane++) begin
            lane_pi[lane] <= queue_data[0][lane*TABLE_ENTRY_W+:K_W];
          end
          pending <= next_lanes & beat_in_range;
        end else begin
          pending <= pending & ~grant;
        end
      end else if (group_done) begin
        for (int lane = 0; lane < ENC_LANES; lane++) begin
          lane_pi[lane]   <= mod_add(lane_pi[lane], lane_step[lane], job_k);
          lane_step[lane] <= mod_add(lane_step[lane], job_delta, job_k);
        end
        pending <= next_lanes;
      end else begin
        pending <= pending & ~grant;
      end
    end
  end

  // ===========================================================================
  // Bank reads
  // ===========================================================================
  logic [IN_COPIES-1:0][IN_BANKS-1:0]          bank_grant;
  logic [IN_COPIES-1:0][IN_BANKS-1:0][K_W-1:0] bank_pi;

  always_comb begin
    bank_grant = '0;
    bank_pi    = '0;
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      for (int bank = 0; bank < IN_BANKS; bank++) begin
        if (grant[lane] && lane_pi[lane][IN_BANK_W-1:0] == IN_BANK_W'(bank)) begin
          bank_grant[lane/HALF_LANES][bank] = 1'b1;
          bank_pi[lane/HALF_LANES][bank]    = bank_pi[lane/HALF_LANES][bank] | lane_pi[lane];
        end
      end
    end
    for (int copy = 0; copy < IN_COPIES; copy++) begin
      for (int bank = 0; bank < IN_BANKS; bank++) begin
        bank_re[copy][bank]    = bank_grant[copy][bank];
        bank_raddr[copy][bank] = job_base + in_addr_t'(bank_pi[copy][bank][K_W-1-:IN_ROW_W]);
      end
    end
  end

  assign nat_re    = group_done;
  assign nat_raddr = job_base + in_addr_t'(group[NAT_SEL_W+:IN_ROW_W]);

  // ===========================================================================
  // Data stage
  // ===========================================================================
  logic [ENC_LANES-1:0]                              grant_q;
  logic [ENC_LANES-1:0][IN_BANK_W-1:0]               lane_bank_q;
  logic [IN_COPIES-1:0][ IN_BANKS-1:0][IN_BIT_W-1:0] bank_bit_sel_q;
  logic [IN_COPIES-1:0][ IN_BANKS-1:0]               bank_bit;
  logic                                              done_q;
  logic [NAT_SEL_W-1:0]                              nat_sel_q;
  logic                                              first_q;
  logic                                              last_q;
  logic                                              half_q;
  ctx_t                                              ctx_q;
  logic [ENC_LANES-1:0]                              collected;
  logic [ENC_LANES-1:0]                              permuted_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q <= '0;
      done_q  <= 1'b0;
    end else begin
      grant_q <= grant;
      done_q  <= group_done;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      lane_bank_q[lane] <= lane_pi[lane][IN_BANK_W-1:0];
    end
    for (int copy = 0; copy < IN_COPIES; copy++) begin
      for (int bank = 0; bank < IN_BANKS; bank++) begin
        bank_bit_sel_q[copy][bank] <= bank_pi[copy][bank][IN_BANK_W+:IN_BIT_W];
      end
    end
    nat_sel_q <= group[NAT_SEL_W-1:0];
    first_q   <= group == '0;
    last_q    <= group_is_last;
    half_q    <= group_is_last && job_half_last;
    ctx_q     <= job_ctx;
  end

  always_comb begin
    for (int copy = 0; copy < IN_COPIES; copy++) begin
      for (int bank = 0; bank < IN_BANKS; bank++) begin
        bank_bit[copy][bank] = bank_rdata[copy][bank][bank_bit_sel_q[copy][bank]];
      end
    end
    for (int lane = 0; lane < ENC_LANES; lane++) begin
      permuted_now[lane] = collected[lane]
                         | (grant_q[lane] & bank_bit[lane/HALF_LANES][lane_bank_q[lane]]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || done_q) begin
      collected <= '0;
    end else begin
      collected <= permuted_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grp_valid <= 1'b0;
    end else begin
      grp_valid <= done_q;
    end
  end

  always_ff @(posedge clk) begin
    if (done_q) begin
      grp_first    <= first_q;
      grp_last     <= last_q;
      grp_half     <= half_q;
      grp_ctx      <= ctx_q;
      grp_permuted <= permuted_now;
      grp_natural  <= nat_rdata[nat_sel_q*ENC_LANES+:ENC_LANES];
    end
  end

  // ===========================================================================
  // Table check
  // ===========================================================================
  // The marks leave here registered, so that each part of the map can be laid
  // out on its own
  logic [ IN_COPIES-1:0][IN_BANKS-1:0]                 mark_q;
  logic [ IN_COPIES-1:0][IN_BANKS-1:0][SEEN_ROW_W-1:0] mark_row_q;
  logic [SEEN_PARTS-1:0]                               repeated;

  always_ff @(posedge clk) begin
    if (!rst_n || start) begin
      mark_q <= '0;
    end else begin
      mark_q <= job_table ? bank_grant : '0;
    end
  end

  always_ff @(posedge clk) begin
    for (int copy = 0; copy < IN_COPIES; copy++) begin
      for (int bank = 0; bank < IN_BANKS; bank++) begin
        mark_row_q[copy][bank] <= bank_pi[copy][bank][K_W-1:IN_BANK_W];
      end
    end
  end

  for (genvar part = 0; part < SEEN_PARTS; part++) begin : g_seen
    logic [IN_COPIES-1:0][SEEN_BANKS-1:0]                 part_mark;
    logic [IN_COPIES-1:0][SEEN_BANKS-1:0][SEEN_ROW_W-1:0] part_row;

    for (genvar copy = 0; copy < IN_COPIES; copy++) begin : g_copy
      assign part_mark[copy] = mark_q[copy][part*SEEN_BANKS+:SEEN_BANKS];
      assign part_row[copy]  = mark_row_q[copy][part*SEEN_BANKS+:SEEN_BANKS];
    end

    ptd_enc_seen u_seen (
        .clk     (clk),
        .rst_n   (rst_n),
        .clear   (start),
        .mark    (part_mark),
        .mark_row(part_row),
        .repeated(repeated[part])
    );
  end

  // ===========================================================================
  // Outcome
  // ===========================================================================
  // The outcome of a table job is held until its own last group has left, and
  // the next job waits for it. The last group of the job before can still be
  // in the data stage when a table job starts. QPP jobs leave every flag
  // clear.

  // Range flag here, repeat flags in the map parts
  logic range_bad;

  assign tbl_bad = range_bad || repeated != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tbl_failed      <= 1'b0;
      tbl_resp        <= RESP_OKAY;
      range_bad       <= 1'b0;
      done            <= 1'b0;
      outcome_pending <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        tbl_failed      <= 1'b0;
        tbl_resp        <= RESP_OKAY;
        range_bad       <= 1'b0;
        outcome_pending <= ilv_mode == ILV_TABLE;
      end else begin
        if (take_beat && queue_err[0]) begin
          tbl_failed <= 1'b1;
          tbl_resp   <= queue_resp[0];
        end
        if (take_beat && !queue_err[0] && (next_lanes & ~beat_in_range) != '0) range_bad <= 1'b1;
        if (grp_valid && grp_last && grp_ctx == job_ctx && outcome_pending) begin
          done            <= 1'b1;
          outcome_pending <= 1'b0;
        end
      end
    end
  end

endmodule
