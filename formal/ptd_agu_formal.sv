// =============================================================================
// ptd_agu_formal.sv : QPP stream proof harness for small K
// =============================================================================

module ptd_agu_formal
  import ptd_pkg::*;
#(
    parameter int unsigned K_VALUE   = 64,
    parameter int unsigned WIN_LOG   = 0,
    parameter int unsigned FINISH_BY = 80
) (
    input logic clk,
    input k_t   f1,
    input k_t   f2,
    input logic job_drop
);

  localparam int unsigned K_LIMIT = 64;
  localparam int unsigned A_W = $clog2(K_LIMIT);
  localparam int unsigned WINDOWS = 1 << WIN_LOG;
  localparam int unsigned STEPS = K_VALUE >> WIN_LOG;
  localparam int unsigned ROWS = (K_VALUE + 15) / 16;
  localparam int unsigned BANKS_PER_WINDOW = EXT_BANKS >> WIN_LOG;

  // ===========================================================================
  // Legal coefficients
  // ===========================================================================
  function automatic int unsigned gcd(input int unsigned a, input int unsigned b);
    int unsigned x = a;
    int unsigned y = b;
    while (y != 0) begin
      int unsigned r = x % y;
      x = y;
      y = r;
    end
    return x;
  endfunction

  // f1 is coprime to K
  function automatic logic [K_LIMIT-1:0] f1_table();
    logic [K_LIMIT-1:0] table_bits = '0;
    for (int unsigned f = 0; f < K_VALUE; f++) table_bits[f] = gcd(f, K_VALUE) == 1;
    return table_bits;
  endfunction

  // Every prime factor of K divides f2, tested as K dividing f2 to the twelfth
  function automatic logic [K_LIMIT-1:0] f2_table();
    logic [K_LIMIT-1:0] table_bits = '0;
    for (int unsigned f = 0; f < K_VALUE; f++) begin
      int unsigned power = 1;
      for (int i = 0; i < 12; i++) power = (power * f) % K_VALUE;
      table_bits[f] = power == 0;
    end
    return table_bits;
  endfunction

  localparam logic [K_LIMIT-1:0] F1_LEGAL = f1_table();
  localparam logic [K_LIMIT-1:0] F2_LEGAL = f2_table();

  // ===========================================================================
  // Job under test
  // ===========================================================================
  // The free coefficients are sampled in the first cycle and held
  logic [7:0] step = '0;
  k_t         f1_q;
  k_t         f2_q;

  always_ff @(posedge clk) begin
    if (step == '0) begin
      f1_q <= f1;
      f2_q <= f2;
    end
  end

  always_comb begin
    if (step != '0) begin
      assume (f1_q < k_t'(K_LIMIT) && F1_LEGAL[f1_q[A_W-1:0]]);
      assume (f2_q < k_t'(K_LIMIT) && F2_LEGAL[f2_q[A_W-1:0]]);
    end
  end

  // ===========================================================================
  // Reset, one job, hand-over, interleaved half-iteration
  // ===========================================================================
  logic rst_n;
  logic sent = 1'b0;
  logic switched = 1'b0;
  logic started = 1'b0;
  logic job_switch = 1'b0;
  logic half_start = 1'b0;

  ptd_job_if job_in ();
  ptd_job_if job_out ();
  ptd_job_if job_loaded ();
  ptd_dma_rd_if table_rd ();
  ptd_half_if half ();
  ptd_addr_if address ();

  assign rst_n = step > 8'd1;

  always_ff @(posedge clk) begin
    if (step != '1) step <= step + 1'b1;
    if (job_in.valid && job_in.ready) sent <= 1'b1;
    if (half.job_switch) switched <= 1'b1;
    if (half.half_start) started <= 1'b1;
  end

  always_comb begin
    job_in.valid        = rst_n && !sent;
    job_in.job          = '0;
    job_in.job.k        = k_t'(K_VALUE);
    job_in.job.windows  = WIN_COUNT_W'(WINDOWS);
    job_in.job.f1       = f1_q;
    job_in.job.f2       = f2_q;
    job_in.job.ilv_mode = ILV_QPP;
    job_in.job.status   = ST_OK;
    job_out.ready       = 1'b1;
    job_loaded.valid    = 1'b0;
    job_loaded.ready    = 1'b0;
    job_loaded.job      = '0;
    table_rd.req_ready  = 1'b0;
    table_rd.data_valid = 1'b0;
    table_rd.data       = '0;
    table_rd.data_bytes = '0;
    table_rd.data_last  = 1'b0;
    table_rd.data_err   = 1'b0;
    table_rd.data_resp  = '0;
    address.ready       = 1'b1;
  end

  always_ff @(posedge clk) begin
    job_switch       <= rst_n && half.agu_ready && !switched && !job_switch;
    half_start       <= switched && !started && !half_start;
    half.half_index  <= 6'd1;
    half.constituent <= 1'b1;
    half.hd_set      <= 1'b1;
  end

  // A prepared job may be dropped in any cycle
  assign half.job_switch = job_switch;
  assign half.half_start = half_start;
  assign half.job_drop   = job_drop;

  ptd_agu #(
      .TABLE_EN(1'b0)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .job_in  (job_in.dst),
      .job_out (job_out.src),
      .loaded  (job_loaded.mon),
      .table_rd(table_rd.client),
      .half    (half.agu),
      .addr    (address.src),
      .wb_note (1'b0)
  );

  // Direct form of the permutation, independent of the step recursion
  function automatic logic [19:0] qpp(input logic [19:0] j);
    return (20'(f1_q) * j + 20'(f2_q) * j * j) % 20'(K_VALUE);
  endfunction

  // ===========================================================================
  // Bank map
  // ===========================================================================
  // Window and chunk floors come from comparisons with constant multiples
  function automatic logic [3:0] subbank_of(input logic [A_W:0] a);
    logic [A_W:0] pair;
    logic [  2:0] window;
    logic [  2:0] chunk;
    window = '0;
    for (int w = 1; w < WINDOWS; w++) begin
      if (a >= (A_W + 1)'(STEPS * w)) window = 3'(w);
    end
    pair  = (a - (A_W + 1)'(STEPS) * (A_W + 1)'(window)) >> 1;
    chunk = '0;
    for (int c = 1; c < BANKS_PER_WINDOW; c++) begin
      if (pair >= (A_W + 1)'(ROWS * c)) chunk = 3'(c);
    end
    return {window * 3'(BANKS_PER_WINDOW) + chunk, a[0]};
  endfunction

  logic [     K_LIMIT-1:0] seen = '0;
  logic [     K_LIMIT-1:0] beat_mask;
  logic [EXT_SUBBANKS-1:0] bank_mask;
  logic [             4:0] lanes_on;
  logic [             4:0] addresses;
  logic [             4:0] subbanks;
  logic                    in_range;
  logic                    on_formula;
  logic                    done = 1'b0;
  logic [             4:0] beats = '0;

  always_comb begin
    beat_mask  = '0;
    bank_mask  = '0;
    lanes_on   = '0;
    in_range   = 1'b1;
    on_formula = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (address.lane_en[lane]) begin
        lanes_on = lanes_on + 1'b1;
        in_range = in_range && address.addr[lane] < k_t'(K_VALUE);
        on_formula = on_formula &&
            address.addr[lane] == k_t'(qpp(20'(lane / 2 * STEPS + lane % 2 + 2 * beats)));
        beat_mask = beat_mask | (K_LIMIT'(1) << address.addr[lane][A_W-1:0]);
        bank_mask = bank_mask | (EXT_SUBBANKS'(1) << subbank_of((A_W + 1)'(address.addr[lane])));
      end
    end
    addresses = 5'($countones(beat_mask));
    subbanks  = 5'($countones(bank_mask));
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  always_ff @(posedge clk) begin
    if (rst_n && address.valid && address.ready) begin
      seen  <= seen | beat_mask;
      beats <= beats + 1'b1;
      if (address.last) done <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && address.valid) begin
      a_lanes : assert (lanes_on == 5'(2 * WINDOWS));
      a_range : assert (in_range);
      a_qpp : assert (on_formula);
      a_distinct : assert (addresses == lanes_on);
      a_fresh : assert ((seen & beat_mask) == '0);
      a_conflict_free : assert (subbanks == lanes_on);
      a_no_overrun : assert (!done);
    end
    if (done) begin
      a_complete : assert (seen == {K_LIMIT{1'b1}} >> (K_LIMIT - K_VALUE));
    end
    a_finished : assert (step < 8'(FINISH_BY) || done);
    c_done : cover (done);
  end

endmodule
