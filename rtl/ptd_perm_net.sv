// =============================================================================
// ptd_perm_net.sv : extrinsic crossbars with conflict serialization
// =============================================================================

module ptd_perm_net
  import ptd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    ptd_half_if.unit  half,
    ptd_addr_if.dst   addr,
    ptd_ext_rd_if.src ext_rd,
    ptd_ext_wr_if.dst ext_wr,
    ptd_bank_if.perm  banks
);

  localparam int unsigned PAIR_W = K_W - 1;
  localparam int unsigned SUBBANK_W = $clog2(EXT_SUBBANKS);
  localparam int unsigned FIFO_DEPTH = 4;
  localparam int unsigned FIFO_PTR_W = $clog2(FIFO_DEPTH);


  typedef logic [LANES-1:0][K_W-1:0] lane_addr_t;
  typedef logic [LANES-1:0][SUBBANK_W-1:0] lane_subbank_t;
  typedef logic [LANES-1:0][EXT_ROW_W-1:0] lane_row_t;
  typedef logic [LANES-1:0][PAIR_W-1:0] lane_pair_t;
  typedef logic [LANES-1:0][SOFT_W-1:0] lane_soft_t;
  typedef logic [LANES-1:0][EXT_ENTRY_W-1:0] lane_entry_t;

  // ===========================================================================
  // Active geometry
  // ===========================================================================
  k_t                               geom_k;
  logic [EXT_BANKS-1:0][PAIR_W-1:0] geom_start;
  logic                             geom_table;
  logic                             flush;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      geom_k     <= '0;
      geom_start <= '0;
      geom_table <= 1'b0;
    end else if (half.job_switch) begin
      geom_k     <= addr.geom_k;
      geom_table <= addr.geom_table;
      geom_start <= addr.geom_bank_start;
    end
  end

  assign banks.k          = geom_k;
  assign banks.bank_start = geom_start;

  // A new job or half-iteration drops whatever is left of the read stream
  assign flush            = half.job_switch || half.half_start;

  // ===========================================================================
  // Read requests
  // ===========================================================================
  lane_subbank_t             rd_map_subbank;
  lane_row_t                 rd_map_row;

  logic                      cur_valid;
  logic                      cur_first;
  logic          [LANES-1:0] cur_pending;
  logic          [LANES-1:0] cur_lane_en;
  lane_subbank_t             cur_subbank;
  lane_row_t                 cur_row;
  lane_addr_t                cur_addr;
  logic          [LANES-1:0] rd_blocked;
  logic          [LANES-1:0] rd_grant;
  logic                      cur_done;
  logic                      rd_space;
  logic                      addr_accept;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rd_map
    ptd_perm_map u_map (
        .addr      (addr.addr[lane]),
        .bank_start(geom_start),
        .subbank   (rd_map_subbank[lane]),
        .row       (rd_map_row[lane])
    );
  end

  ptd_perm_blocked #(
      .LANE_COUNT(LANES),
      .KEY_W     (SUBBANK_W)
  ) u_rd_blocked (
      .pending(cur_pending),
      .key    (cur_subbank),
      .blocked(rd_blocked)
  );

  assign rd_grant    = cur_pending & ~rd_blocked;
  assign cur_done    = cur_valid && ((cur_pending & rd_blocked) == '0);
  assign addr.ready  = (!cur_valid || cur_done) && rd_space && !flush;
  assign addr_accept = addr.valid && addr.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      cur_valid   <= 1'b0;
      cur_first   <= 1'b0;
      cur_pending <= '0;
    end else if (addr_accept) begin
      cur_valid   <= 1'b1;
      cur_first   <= 1'b1;
      cur_pending <= addr.lane_en;
    end else begin
      cur_first   <= 1'b0;
      cur_pending <= cur_pending & rd_blocked;
      if (cur_done) cur_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (addr_accept) begin
      cur_lane_en <= addr.lane_en;
      cur_subbank <= rd_map_subbank;
      cur_row     <= rd_map_row;
      cur_addr    <= addr.addr;
    end
  end

  // One-hot select of the granted lane of each sub-bank
  always_comb begin
    banks.rd_en  = '0;
    banks.rd_row = '0;
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (rd_grant[lane] && cur_subbank[lane] == SUBBANK_W'(s)) begin
          banks.rd_en[s]  = 1'b1;
          banks.rd_row[s] = banks.rd_row[s] | cur_row[lane];
        end
      end
    end
  end

  // ===========================================================================
  // Read data
  // ===========================================================================
  logic                      ret_done;
  logic          [LANES-1:0] ret_grant;
  lane_subbank_t             ret_subbank;
  lane_addr_t                beat_addr;
  logic          [LANES-1:0] beat_lane_en;
  lane_entry_t               gather;
  lane_entry_t               gather_next;
  lane_addr_t                push_addr;
  lane_entry_t               push_entry;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      ret_done  <= 1'b0;
      ret_grant <= '0;
    end else begin
      ret_done  <= cur_done;
      ret_grant <= rd_grant;
    end
  end

  always_ff @(posedge clk) begin
    ret_subbank <= cur_subbank;
    gather      <= gather_next;
    if (cur_done) begin
      beat_addr    <= cur_addr;
      beat_lane_en <= cur_lane_en;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      gather_next[lane] = ret_grant[lane] ? banks.rd_entry[ret_subbank[lane]] : gather[lane];
      push_addr[lane]   = beat_lane_en[lane] ? beat_addr[lane] : '0;
      push_entry[lane]  = beat_lane_en[lane] ? gather_next[lane] : '0;
    end
  end

  // ===========================================================================
  // Beat FIFO to the engines
  // ===========================================================================
  lane_addr_t                   fifo_addr   [FIFO_DEPTH];
  lane_entry_t                  fifo_entry  [FIFO_DEPTH];
  logic        [FIFO_PTR_W-1:0] fifo_wr_ptr;
  logic        [FIFO_PTR_W-1:0] fifo_rd_ptr;
  logic        [  FIFO_PTR_W:0] fifo_count;
  logic                         fifo_empty;
  logic                         fifo_push;
  logic                         fifo_pop;
  logic                         bypass;

  // A returning beat passes the empty FIFO in the cycle it arrives, which
  // saves a cycle at the start of every half-iteration
  assign fifo_empty = fifo_count == '0;
  assign bypass     = fifo_empty && ret_done;

  // Room for the beat being issued and the one returning, ignoring pops
  assign rd_space   = (int'(fifo_count) + int'(ret_done) + int'(cur_valid)) < FIFO_DEPTH;
  assign fifo_push  = ret_done && !(bypass && ext_rd.ready);
  assign fifo_pop   = !fifo_empty && ext_rd.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      fifo_wr_ptr <= '0;
      fifo_rd_ptr <= '0;
      fifo_count  <= '0;
    end else begin
      if (fifo_push) fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      if (fifo_pop) fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      fifo_count <= fifo_count + (FIFO_PTR_W + 1)'(fifo_push) - (FIFO_PTR_W + 1)'(fifo_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (fifo_push) begin
      fifo_addr[fifo_wr_ptr]  <= push_addr;
      fifo_entry[fifo_wr_ptr] <= push_entry;
    end
  end

  assign ext_rd.valid = !fifo_empty || ret_done;
  assign ext_rd.addr  = fifo_empty ? push_addr : fifo_addr[fifo_rd_ptr];

  for (genvar lane = 0; lane < LANES; lane++) begin : g_rd_entry
    assign ext_rd.entry[lane] = fifo_empty ? push_entry[lane] : fifo_entry[fifo_rd_ptr][lane];
  end

  // ===========================================================================
  // Writes
  // ===========================================================================
  lane_subbank_t             wr_map_subbank;
  lane_row_t                 wr_map_row;

  logic                      wcur_first;
  logic          [LANES-1:0] wcur_pending;
  lane_subbank_t             wcur_subbank;
  lane_row_t                 wcur_row;
  lane_pair_t                wcur_pair;
  lane_entry_t               wcur_entry;
  lane_soft_t                wcur_soft;
  logic          [LANES-1:0] wr_blocked;
  logic          [LANES-1:0] wr_grant;
  logic                      wr_accept;
  logic                      wr_set;
  logic          [LANES-1:0] next_pending;
  lane_subbank_t             next_subbank;
  logic          [LANES-1:0] next_blocked;
  logic                      wr_stuck;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_wr_map
    ptd_perm_map u_map (
        .addr      (ext_wr.addr[lane]),
        .bank_start(geom_start),
        .subbank   (wr_map_subbank[lane]),
        .row       (wr_map_row[lane])
    );
  end

  ptd_perm_blocked #(
      .LANE_COUNT(LANES),
      .KEY_W     (SUBBANK_W)
  ) u_wr_blocked (
      .pending(wcur_pending),
      .key    (wcur_subbank),
      .blocked(wr_blocked)
  );

  // ready stalls the whole array, so it comes from a flop. The conflicts of
  // next cycle's lanes are found one cycle ahead.
  ptd_perm_blocked #(
      .LANE_COUNT(LANES),
      .KEY_W     (SUBBANK_W)
  ) u_next_blocked (
      .pending(next_pending),
      .key    (next_subbank),
      .blocked(next_blocked)
  );

  // idle leaves out the soft-output merge stage, which lands in the next
  // cycle. The next half-iteration writes the other set, and the output stage
  // starts its read of a finished job later than that.
  assign wr_grant     = wcur_pending & ~wr_blocked;
  assign ext_wr.ready = !wr_stuck;
  assign wr_accept    = ext_wr.ready && (ext_wr.valid != '0);
  assign ext_wr.idle  = wcur_pending == '0;
  assign next_pending = ext_wr.ready ? ext_wr.valid : wcur_pending & wr_blocked;
  assign next_subbank = ext_wr.ready ? wr_map_subbank : wcur_subbank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wcur_first   <= 1'b0;
      wcur_pending <= '0;
      wr_stuck     <= 1'b0;
    end else begin
      wcur_first   <= wr_accept;
      wcur_pending <= next_pending;
      wr_stuck     <= (next_pending & next_blocked) != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_accept) begin
      wcur_subbank <= wr_map_subbank;
      wcur_row     <= wr_map_row;
      for (int lane = 0; lane < LANES; lane++) begin
        wcur_pair[lane]  <= ext_wr.addr[lane][K_W-1:1];
        wcur_entry[lane] <= ext_wr.entry[lane];
        wcur_soft[lane]  <= ext_wr.soft_llr[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_set <= 1'b0;
    end else if (half.half_start) begin
      wr_set <= half.hd_set;
    end
  end

  assign banks.wr_set = wr_set;

  always_comb begin
    banks.wr_en    = '0;
    banks.wr_row   = '0;
    banks.wr_pair  = '0;
    banks.wr_entry = '0;
    banks.wr_soft  = '0;
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (wr_grant[lane] && wcur_subbank[lane] == SUBBANK_W'(s)) begin
          banks.wr_en[s]    = 1'b1;
          banks.wr_row[s]   = banks.wr_row[s] | wcur_row[lane];
          banks.wr_pair[s]  = banks.wr_pair[s] | wcur_pair[lane];
          banks.wr_entry[s] = banks.wr_entry[s] | wcur_entry[lane];
          banks.wr_soft[s]  = banks.wr_soft[s] | wcur_soft[lane];
        end
      end
    end
  end

  // ===========================================================================
  // Parameter checks
  // ===========================================================================
  // Pointers wrap by overflow
  if (FIFO_DEPTH < 2 || !is_pow2(FIFO_DEPTH)) begin : g_fifo_check
    $error("FIFO_DEPTH must be a power of two, at least 2");
  end

endmodule
