// =============================================================================
// ptd_array_pool.sv : boundary metric pool and window start vectors
// =============================================================================

module ptd_array_pool
  import ptd_pkg::*;
  import ptd_array_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Job and half-iteration
    input logic       [WIN_COUNT_W-1:0] windows,
    input subwin_t                      subwins,
    input logic                         constituent,
    input logic                         first_run,
    input logic                         edge_copy,
    input state_vec_t [            1:0] tail_beta,

    // Forward start vectors
    output state_vec_t [ENGINES-1:0] alpha0,
    input  logic       [ENGINES-1:0] aend_valid,
    input  state_vec_t [ENGINES-1:0] aend_vec,

    // Backward end vectors, answered in the cycle after the request
    input  logic       [ENGINES-1:0] bend_req,
    input  subwin_t    [ENGINES-1:0] bend_idx,
    output state_vec_t [ENGINES-1:0] bend_vec,

    // Backward metrics at sub-window starts
    input logic       [ENGINES-1:0] bstart_valid,
    input subwin_t    [ENGINES-1:0] bstart_idx,
    input state_vec_t [ENGINES-1:0] bstart_vec
);

  localparam int unsigned EDGES = ENGINES - 1;

  typedef enum logic [1:0] {
    SRC_ZERO = 2'd0,
    SRC_POOL = 2'd1,
    SRC_EDGE = 2'd2,
    SRC_TAIL = 2'd3
  } source_e;

  // Stored vectors, indexed by constituent, copy and window
  state_vec_t [        1:0][     EDGES-1:0]            alpha_end;
  state_vec_t [        1:0][           1:0][EDGES-1:0] edge_beta;

  // Boundary stores, one per engine
  logic       [ENGINES-1:0]                            store_re;
  logic       [ENGINES-1:0][POOL_ROW_W-1:0]            store_raddr;
  state_vec_t [ENGINES-1:0]                            store_rdata;
  logic       [ENGINES-1:0]                            store_we;
  logic       [ENGINES-1:0][POOL_ROW_W-1:0]            store_waddr;
  state_vec_t [ENGINES-1:0]                            store_wdata;

  // Per-engine requests
  source_e    [ENGINES-1:0]                            source;
  source_e    [ENGINES-1:0]                            source_q;
  logic       [ENGINES-1:0][  ENGINE_W-1:0]            read_bank;
  logic       [ENGINES-1:0][  ENGINE_W-1:0]            read_bank_q;
  logic       [ENGINES-1:0][POOL_ROW_W-1:0]            read_row;
  logic       [ENGINES-1:0]                            read_pool;
  logic       [ENGINES-1:0]                            write_pool;
  logic       [ENGINES-1:0][  ENGINE_W-1:0]            write_bank;
  logic       [ENGINES-1:0][POOL_ROW_W-1:0]            write_row;
  state_vec_t [ENGINES-1:0]                            edge_vec;

  // Rows 0 to 23 hold constituent 1, rows 24 to 47 constituent 2
  function automatic logic [POOL_ROW_W-1:0] pool_row(input logic constituent_bit,
                                                     input logic [BOUNDARY_W-1:0] offset);
    return constituent_bit ? POOL_ROW_W'(BOUNDARY_ROWS) + POOL_ROW_W'(offset) : POOL_ROW_W'(offset);
  endfunction

  // ===========================================================================
  // Forward start vectors
  // ===========================================================================
  for (genvar w = 0; w < ENGINES; w++) begin : g_alpha
    if (w == 0) begin : g_block_start
      for (genvar s = 0; s < STATES; s++) begin : g_state
        assign alpha0[w][s] = (s == 0) ? '0 : METRIC_LOW;
      end
    end else begin : g_inner
      assign alpha0[w] = first_run ? '0 : alpha_end[constituent][w-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int w = 0; w < EDGES; w++) begin
      if (aend_valid[w]) alpha_end[constituent][w] <= aend_vec[w];
    end
  end

  // ===========================================================================
  // Window-edge backward metrics
  // ===========================================================================
  // Engine w + 1 writes the edge of window w early in a run and engine w reads
  // it near the end, so each run writes one copy and reads the other.
  always_ff @(posedge clk) begin
    for (int w = 1; w < ENGINES; w++) begin
      if (bstart_valid[w] && (bstart_idx[w] == '0)) begin
        edge_beta[constituent][edge_copy][w-1] <= bstart_vec[w];
      end
    end
  end

  // ===========================================================================
  // Requests
  // ===========================================================================
  for (genvar w = 0; w < ENGINES; w++) begin : g_engine
    subwin_t slot;
    logic    last_subwin;

    assign last_subwin  = (bend_idx[w] == subwins - 1'b1);
    assign read_bank[w] = bank_of(w, windows, chunk_of(bend_idx[w]));
    assign read_row[w]  = pool_row(constituent, offset_of(bend_idx[w]));

    always_comb begin
      if (last_subwin) begin
        if (w == 32'(windows) - 1) source[w] = SRC_TAIL;
        else if (first_run) source[w] = SRC_ZERO;
        else source[w] = SRC_EDGE;
      end else begin
        source[w] = first_run ? SRC_ZERO : SRC_POOL;
      end
    end

    assign read_pool[w] = bend_req[w] && (source[w] == SRC_POOL);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        source_q[w] <= SRC_ZERO;
      end else if (bend_req[w]) begin
        source_q[w] <= source[w];
      end
    end

    always_ff @(posedge clk) begin
      if (bend_req[w]) read_bank_q[w] <= read_bank[w];
    end

    // The last engine always closes the block, so it never reads an edge
    if (w < EDGES) begin : g_edge
      assign edge_vec[w] = edge_beta[constituent][!edge_copy][w];
    end else begin : g_no_edge
      assign edge_vec[w] = '0;
    end

    always_comb begin
      unique case (source_q[w])
        SRC_POOL: bend_vec[w] = store_rdata[read_bank_q[w]];
        SRC_EDGE: bend_vec[w] = edge_vec[w];
        SRC_TAIL: bend_vec[w] = tail_beta[constituent];
        default:  bend_vec[w] = '0;
      endcase
    end

    // The start of sub-window n ends sub-window n - 1, stored in slot n - 1
    assign slot          = bstart_idx[w] - 1'b1;
    assign write_pool[w] = bstart_valid[w] && (bstart_idx[w] != '0);
    assign write_bank[w] = bank_of(w, windows, chunk_of(slot));
    assign write_row[w]  = pool_row(constituent, offset_of(slot));
  end

  // ===========================================================================
  // Boundary stores
  // ===========================================================================
  // Window groups are disjoint, so at most one engine reaches a store per port
  always_comb begin
    store_re    = '0;
    store_raddr = '0;
    store_we    = '0;
    store_waddr = '0;
    store_wdata = '0;
    for (int b = 0; b < ENGINES; b++) begin
      for (int w = 0; w < ENGINES; w++) begin
        if (read_pool[w] && (read_bank[w] == ENGINE_W'(b))) begin
          store_re[b]    = 1'b1;
          store_raddr[b] = store_raddr[b] | read_row[w];
        end
        if (write_pool[w] && (write_bank[w] == ENGINE_W'(b))) begin
          store_we[b]    = 1'b1;
          store_waddr[b] = store_waddr[b] | write_row[w];
          store_wdata[b] = store_wdata[b] | bstart_vec[w];
        end
      end
    end
  end

  for (genvar b = 0; b < ENGINES; b++) begin : g_store
    ptd_ram_1r1w #(
        .WIDTH(VEC_W),
        .DEPTH(POOL_ROWS)
    ) u_store (
        .clk  (clk),
        .we   (store_we[b]),
        .waddr(store_waddr[b]),
        .wdata(store_wdata[b]),
        .re   (store_re[b]),
        .raddr(store_raddr[b]),
        .rdata(store_rdata[b])
    );
  end

endmodule
