// =============================================================================
// ptd_derm_expand.sv : puncture expansion, combining and row assembly
// =============================================================================

module ptd_derm_expand
  import ptd_pkg::*;
  import ptd_derm_pkg::*;
#(
    parameter int unsigned IN_COUNT_W   = 8,
    parameter int unsigned HARQ_COUNT_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic flush,

    // job settings
    input logic        [      E_W-1:0] e,
    input logic        [PATTERN_W-1:0] pattern,
    input logic signed [          2:0] in_shift,
    input logic                        combine,
    input logic        [  TWO_M_W-1:0] two_m,

    // chunks from the walk
    input  logic   chunk_valid,
    output logic   chunk_ready,
    input  chunk_t chunk,

    // received LLR stream
    input  beat_t                  in_window,
    input  logic  [IN_COUNT_W-1:0] in_avail,
    output logic  [  BEAT_OFS_W:0] in_consume,

    // old HARQ stream
    input  beat_t                    harq_window,
    input  logic  [HARQ_COUNT_W-1:0] harq_avail,
    output logic  [    BEAT_OFS_W:0] harq_consume,

    // row FIFO
    input  logic             row_room,
    output logic       [1:0] row_push,
    output row_entry_t [1:0] row_entry,

    // status
    output logic  r_done,
    output logic  idle,
    output tail_t tail
);

  localparam int unsigned COUNT_W = LEN_W;

  // ===========================================================================
  // Pipeline registers
  // ===========================================================================
  logic s1_valid_q;
  chunk_t s1_chunk_q;
  logic [ROW_LANES-1:0] s1_punct_q;

  logic s2_valid_q;
  region_e s2_region_q;
  logic [LEN_W-1:0] s2_len_q;
  logic s2_upper_q;
  logic s2_unit_last_q;
  logic s2_first_pass_q;
  logic [CH_BANK_W-1:0] s2_bank_q;
  logic [SLOT_W-1:0] s2_slot_q;
  logic [ROW_LANES-1:0] s2_sent_q;
  logic [ROW_LANES-1:0][COUNT_W-1:0] s2_prefix_q;
  logic [COUNT_W-1:0] s2_total_q;

  logic s3_valid_q;
  region_e s3_region_q;
  logic s3_upper_q;
  logic s3_unit_last_q;
  logic s3_first_pass_q;
  logic [CH_BANK_W-1:0] s3_bank_q;
  logic [SLOT_W-1:0] s3_slot_q;
  logic [ROW_LANES-1:0] s3_kept_q;
  lanes_t s3_value_q;
  lanes_t s3_base_q;

  logic [E_W-1:0] remain_q;
  logic remain_zero_q;
  lanes_t p1_q;
  lanes_t p2_q;
  logic unit_any_q;
  tail_t tail_q;

  logic s1_fire;
  logic s1_free;
  logic s2_fire;
  logic s2_free;
  logic s3_fire;
  logic s3_free;

  // ===========================================================================
  // Transmitted lanes and prefix count
  // ===========================================================================
  logic [ROW_LANES-1:0] punct;
  logic [ROW_LANES-1:0] len_mask;
  logic [ROW_LANES-1:0] skip_mask;
  logic [ROW_LANES-1:0] sent;
  logic [ROW_LANES-1:0][COUNT_W-1:0] inclusive;
  logic [ROW_LANES-1:0][COUNT_W-1:0] prefix;

  // The pattern arrives late from the set-up, so each chunk takes its window
  // of it on entry. The pattern is fixed while the job loads.
  assign punct = (chunk.region == REGION_SYS || chunk.region == REGION_TSYS) ? '1 :
      ROW_LANES'(pattern >> chunk.phase);
  assign len_mask = ROW_LANES'(({1'b0, {ROW_LANES{1'b1}}}) >> (LEN_W'(ROW_LANES) - s1_chunk_q.len));
  assign skip_mask = ROW_LANES'({ROW_LANES{1'b1}} << s1_chunk_q.skip);
  assign sent = s1_punct_q & len_mask & skip_mask;

  // Kogge-Stone prefix sum
  always_comb begin
    logic [ROW_LANES-1:0][COUNT_W-1:0] level;
    for (int i = 0; i < ROW_LANES; i++) begin
      level[i] = COUNT_W'(sent[i]);
    end
    for (int d = 1; d < ROW_LANES; d = d * 2) begin
      for (int i = ROW_LANES - 1; i >= d; i--) begin
        level[i] = level[i] + level[i-d];
      end
    end
    inclusive = level;
    prefix[0] = '0;
    for (int i = 1; i < ROW_LANES; i++) begin
      prefix[i] = inclusive[i-1];
    end
  end

  assign s1_fire     = s1_valid_q && s2_free;
  assign s1_free     = !s1_valid_q || s1_fire;
  assign chunk_ready = s1_free;

  // ===========================================================================
  // Stream bytes spread over the lanes
  // ===========================================================================
  logic [COUNT_W-1:0] take;
  logic [ROW_LANES-1:0] kept;
  lanes_t value;
  lanes_t base;
  logic use_harq;
  logic in_ok;
  logic harq_ok;

  assign take = ({{(E_W - COUNT_W) {1'b0}}, s2_total_q} > remain_q) ? COUNT_W'(remain_q) :
      s2_total_q;
  assign use_harq = combine && s2_first_pass_q;
  assign in_ok = (in_avail >= IN_COUNT_W'(take));
  assign harq_ok = !use_harq || (harq_avail >= HARQ_COUNT_W'(s2_len_q));

  // The row entries leave this unit without a register, so the input shift is
  // applied here and only the combining add stays in front of them.
  always_comb begin
    for (int i = 0; i < ROW_LANES; i++) begin
      kept[i]  = s2_sent_q[i] && (remain_q > E_W'(s2_prefix_q[i]));
      value[i] = kept[i] ? shift_in(in_window[8*s2_prefix_q[i][LANE_W-1:0]+:8], in_shift) : '0;
      base[i]  = (use_harq && (i < s2_len_q)) ? harq_window[8*i+:8] : '0;
    end
  end

  assign s2_fire      = s2_valid_q && in_ok && harq_ok && s3_free;
  assign s2_free      = !s2_valid_q || s2_fire;
  assign in_consume   = s2_fire ? take : '0;
  assign harq_consume = (s2_fire && use_harq) ? s2_len_q : '0;
  assign r_done       = remain_zero_q;

  // ===========================================================================
  // Combine and row assembly
  // ===========================================================================
  lanes_t sum;
  lanes_t p1_row;
  lanes_t p2_row;
  logic   any_kept;
  logic   push_needed;

  always_comb begin
    for (int i = 0; i < ROW_LANES; i++) begin
      sum[i] = add_sat8(s3_base_q[i], s3_value_q[i]);
    end
  end

  // Even lanes hold parity 1 and odd lanes parity 2 of one step
  always_comb begin
    p1_row = '0;
    p2_row = '0;
    for (int i = 0; i < HALF_ROW; i++) begin
      if (s3_upper_q) begin
        p1_row[i]          = p1_q[i];
        p2_row[i]          = p2_q[i];
        p1_row[HALF_ROW+i] = sum[2*i];
        p2_row[HALF_ROW+i] = sum[2*i+1];
      end else begin
        p1_row[i] = sum[2*i];
        p2_row[i] = sum[2*i+1];
      end
    end
  end

  assign any_kept = |s3_kept_q;

  always_comb begin
    row_push          = '0;
    row_entry         = '0;
    push_needed       = 1'b0;
    row_entry[0].rmw  = !s3_first_pass_q;
    row_entry[0].bank = s3_bank_q;
    row_entry[1].rmw  = !s3_first_pass_q;
    row_entry[1].bank = s3_bank_q;
    unique case (s3_region_q)
      REGION_SYS: begin
        push_needed       = s3_first_pass_q || any_kept;
        row_entry[0].row  = row_of(FIELD_SYS, s3_slot_q);
        row_entry[0].data = sum;
        row_push          = {1'b0, push_needed && s3_fire};
      end
      REGION_PAR: begin
        push_needed = s3_unit_last_q && (s3_first_pass_q || any_kept || (s3_upper_q && unit_any_q));
        row_entry[0].row = row_of(FIELD_P1, s3_slot_q);
        row_entry[0].data = p1_row;
        row_entry[1].row = row_of(FIELD_P2, s3_slot_q);
        row_entry[1].data = p2_row;
        row_push = {2{push_needed && s3_fire}};
      end
      default: push_needed = 1'b0;
    endcase
  end

  assign s3_fire = s3_valid_q && (!push_needed || row_room);
  assign s3_free = !s3_valid_q || s3_fire;
  assign idle    = !s1_valid_q && !s2_valid_q && !s3_valid_q;
  assign tail    = tail_q;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_q    <= 1'b0;
      s2_valid_q    <= 1'b0;
      s3_valid_q    <= 1'b0;
      unit_any_q    <= 1'b0;
      remain_q      <= '0;
      remain_zero_q <= 1'b1;
    end else begin
      // r_done leaves for the walk from a flop. A step that takes the whole
      // rest empties the count, so the flag follows from the total alone.
      if (start) begin
        remain_q      <= e;
        remain_zero_q <= (e == '0);
        unit_any_q    <= 1'b0;
      end else if (s2_fire) begin
        remain_q      <= remain_q - E_W'(take);
        remain_zero_q <= ({{(E_W - COUNT_W) {1'b0}}, s2_total_q} >= remain_q);
      end

      if (s1_free) begin
        s1_valid_q <= chunk_valid;
      end
      if (s2_free) begin
        s2_valid_q <= s1_valid_q;
      end
      if (s3_free) begin
        s3_valid_q <= s2_fire;
      end

      if (s3_fire && s3_region_q == REGION_PAR) begin
        unit_any_q <= !s3_unit_last_q && any_kept;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_free && chunk_valid) begin
      s1_chunk_q <= chunk;
      s1_punct_q <= punct;
    end
    if (s1_fire) begin
      s2_region_q     <= s1_chunk_q.region;
      s2_len_q        <= s1_chunk_q.len;
      s2_upper_q      <= s1_chunk_q.upper;
      s2_unit_last_q  <= s1_chunk_q.unit_last;
      s2_first_pass_q <= s1_chunk_q.first_pass;
      s2_bank_q       <= s1_chunk_q.bank;
      s2_slot_q       <= s1_chunk_q.slot;
      s2_sent_q       <= sent;
      s2_prefix_q     <= prefix;
      s2_total_q      <= inclusive[ROW_LANES-1];
    end
    if (s2_fire) begin
      s3_region_q     <= s2_region_q;
      s3_upper_q      <= s2_upper_q;
      s3_unit_last_q  <= s2_unit_last_q;
      s3_first_pass_q <= s2_first_pass_q;
      s3_bank_q       <= s2_bank_q;
      s3_slot_q       <= s2_slot_q;
      s3_kept_q       <= kept;
      s3_value_q      <= value;
      s3_base_q       <= base;
    end
    if (s3_fire && s3_region_q == REGION_PAR && !s3_unit_last_q) begin
      p1_q <= p1_row;
      p2_q <= p2_row;
    end

    // tail LLRs
    if (start) begin
      tail_q <= '0;
    end
    if (s3_fire && s3_region_q == REGION_TSYS) begin
      for (int j = 0; j < TAIL_LLRS; j++) begin
        if (j < int'(two_m)) begin
          tail_q[j] <= s3_first_pass_q ? sum[j] : add_sat8(tail_q[j], s3_value_q[j]);
        end
      end
    end
    if (s3_fire && s3_region_q == REGION_TPAR) begin
      for (int j = 0; j < TAIL_LLRS; j++) begin
        if (j >= int'(two_m) && j < 2 * int'(two_m)) begin
          tail_q[j] <= s3_first_pass_q ? sum[j-int'(two_m)] :
              add_sat8(tail_q[j], s3_value_q[j-int'(two_m)]);
        end
      end
    end
  end

endmodule
