// =============================================================================
// tb_jq_check.sv : parameter checker testbench
// =============================================================================

module tb_jq_check
  import ptd_pkg::*;
  import jq_ref_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
);

  localparam int WATCHDOG_CYCLES = 2_000_000;
  // The encode ring's three checkers in rotation must pass one job every
  // 33.2 cycles (K = 504, E = 531 at 16 bits per cycle). A checker also
  // spends a cycle taking the descriptor and a cycle handing the job over.
  localparam int ENC_CHECKERS = 3;
  localparam real ENCODE_JOB_CYCLES = 33.2;
  localparam int MAX_LATENCY = int'($floor(ENC_CHECKERS * ENCODE_JOB_CYCLES)) - 2;
  localparam int RANDOM_JOBS = 4000;
  localparam int TRIPLES_PER_K = 8;

  localparam build_t OPT = '{
      encoder: ENCODER_EN,
      harq: HARQ_EN,
      table_mode: TABLE_EN,
      soft_export: SOFT_OUT_EN
  };

  // Set at declaration so that no process sees a clock edge or a released
  // reset at time zero
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  initial forever #5 clk = !clk;

  // ===========================================================================
  // Device under test
  // ===========================================================================
  logic                         in_valid;
  logic                         in_ready;
  logic      [DESC_BYTES*8-1:0] in_desc;
  ring_e                        in_ring;
  ring_idx_t                    in_index;
  logic                         in_err;
  logic      [             1:0] in_resp;
  logic                         out_valid;
  logic                         out_ready;
  job_t                         out_job;

  ptd_jq_check #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_desc  (in_desc),
      .in_ring  (in_ring),
      .in_index (in_index),
      .in_err   (in_err),
      .in_resp  (in_resp),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_job  (out_job)
  );

  // ===========================================================================
  // Handshake rules on the output
  // ===========================================================================
  property held_until_taken;
    @(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid && $stable(
        out_job
    );
  endproperty
  assert property (held_until_taken);

  // ===========================================================================
  // Driver
  // ===========================================================================
  int errors = 0;
  int jobs = 0;
  int worst_latency = 0;
  int worst_k504 = 0;
  int accepted = 0;
  int rejected[int];

  function automatic logic [DESC_BYTES*8-1:0] flatten(const ref desc_t d);
    logic [DESC_BYTES*8-1:0] bits;
    for (int i = 0; i < DESC_BYTES; i++) bits[i*8+:8] = d[i];
    return bits;
  endfunction

  task automatic run_job(input desc_t d, input int ring, input bit err, input int resp,
                         output job_t job);
    int latency;
    in_valid <= 1'b1;
    in_desc  <= flatten(d);
    in_ring  <= ring_e'(ring);
    in_index <= ring_idx_t'($urandom);
    in_err   <= err;
    in_resp  <= 2'(resp);
    @(posedge clk);
    while (!in_ready) @(posedge clk);
    in_valid <= 1'b0;
    in_desc  <= {DESC_BYTES * 8 / 32{$urandom}};
    latency = 0;
    @(posedge clk);
    while (!out_valid) begin
      latency++;
      @(posedge clk);
    end
    if (latency > worst_latency) worst_latency = latency;
    if (get(d, 'h04, 8, 13) == 504 && latency > worst_k504) worst_k504 = latency;
    if (latency > MAX_LATENCY) begin
      errors++;
      $display("ERROR: %s", $sformatf("check took %0d cycles, limit %0d", latency, MAX_LATENCY));
    end
    repeat ($urandom_range(0, 2)) @(posedge clk);
    out_ready <= 1'b1;
    job = out_job;
    @(posedge clk);
    out_ready <= 1'b0;
    jobs++;
  endtask

  // ===========================================================================
  // Comparison
  // ===========================================================================
  task automatic compare(input string name, input desc_t d, input int ring, input job_t job,
                         input verdict_t want);
    string where;
    where = $sformatf("%s (ring %0d)", name, ring);
    if (int'(job.status) != want.status || int'(job.err_field) != want.field) begin
      errors++;
      $display("ERROR: %s", $sformatf("%s: status %0d field %0d, expected %0d field %0d", where,
                                      job.status, job.err_field, want.status, want.field));
    end
    if (int'(job.ring) != ring || job.tag != 32'(get(d, 'h00, 0, 32))) begin
      errors++;
      $display("ERROR: %s", $sformatf("%s: identity ring %0d tag %h", where, job.ring, job.tag));
    end
    if (job.stats != '0 || job.harq_state != HARQ_UNCHANGED || job.ch_half || job.hd_set) begin
      errors++;
      $display("ERROR: %s", $sformatf("%s: outcome fields not clear", where));
    end
    if (want.status == ST_OK) begin
      automatic bit same = 1;
      same &= int'(job.op) == int'(get(d, 'h04, 0, 4));
      same &= int'(job.k) == int'(get(d, 'h04, 8, 13));
      same &= int'(job.memory) == int'(get(d, 'h04, 28, 2));
      same &= int'(job.ilv_mode) == int'(get(d, 'h04, 31, 1));
      same &= int'(job.poly_fb) == int'(get(d, 'h08, 0, 4));
      same &= int'(job.poly_ff) == int'(get(d, 'h08, 4, 4));
      same &= int'(job.f1) == int'(get(d, 'h0C, 0, 13));
      same &= int'(job.f2) == int'(get(d, 'h0C, 16, 13));
      same &= int'(job.e) == int'(get(d, 'h10, 0, 16));
      same &= int'(job.k0) == int'(get(d, 'h10, 16, 15));
      same &= job.punct_mask == 32'(get(d, 'h14, 0, 32));
      same &= int'(job.punct_period) == int'(get(d, 'h18, 0, 6));
      same &= job.in_addr == ADDR_W'(get(d, 'h20, 0, 48));
      same &= job.table_addr == ADDR_W'(get(d, 'h30, 0, 48));
      same &= job.out_addr == ADDR_W'(get(d, 'h38, 0, 48));
      if (ring == 0) begin
        same &= int'(job.windows) == resolved_windows(
            int'(get(d, 'h04, 8, 13)), int'(get(d, 'h04, 24, 4))
        );
        same &= int'(job.harq_mode) == int'(get(d, 'h08, 8, 2));
        same &= int'(job.soft_out) == int'(get(d, 'h08, 12, 1));
        same &= int'(job.in_shift) == int'(get(d, 'h08, 16, 3)) - (get(d, 'h08, 18, 1) ? 8 : 0);
        same &= int'(job.dec_shift) == int'(get(d, 'h08, 20, 2));
        same &= int'(job.half_limit) == int'(get(d, 'h18, 8, 6));
        same &= int'(job.min_half) == int'(get(d, 'h18, 16, 6));
        same &= int'(job.stab_en) == int'(get(d, 'h18, 23, 1));
        same &= int'(job.crc_len) == int'(get(d, 'h18, 24, 5));
        same &= int'(job.crc_poly) == int'(get(d, 'h1C, 0, 24));
        same &= job.harq_addr == ADDR_W'(get(d, 'h28, 0, 48));
        same &= job.soft_addr == ADDR_W'(get(d, 'h40, 0, 48));
        for (int h = 0; h < 32; h++) same &= int'(job.scale[h]) == int'(d['h60+h]);
      end
      if (!same) begin
        errors++;
        $display("ERROR: %s", $sformatf("%s: token fields differ from the descriptor", where));
      end
    end
    if (want.status == ST_OK) accepted++;
    else rejected[want.field]++;
  endtask

  // One descriptor through the DUT against the reference
  task automatic check_one(input string name, input fields_t f, input int ring);
    desc_t    d;
    job_t     job;
    verdict_t want;
    pack(f, d);
    want = ref_check(d, ring, OPT);
    run_job(d, ring, 0, 0, job);
    compare(name, d, ring, job, want);
  endtask

  // A directed case whose outcome is stated by the test, in a full build.
  // Removed options turn the named field into UNSUPPORTED.
  task automatic expect_case(input string name, input fields_t f, input int ring, input int field);
    desc_t    d;
    verdict_t want;
    verdict_t stated;
    pack(f, d);
    want          = ref_check(d, ring, OPT);
    stated.status = (field == 0) ? ST_OK : ST_BAD_FIELD;
    stated.field  = field;
    if (ring == 1 && !ENCODER_EN) begin
      stated.status = ST_UNSUPPORTED;
      stated.field  = 1;
    end else if (!TABLE_EN && f.ilv == 1 && (field == 0 || field > 7)) begin
      stated.status = ST_UNSUPPORTED;
      stated.field  = 7;
    end else if (ring == 0 && !HARQ_EN && f.harq inside {1, 2} && (field == 0 || field > 12)) begin
      stated.status = ST_UNSUPPORTED;
      stated.field  = 12;
    end else if (ring == 0 && !SOFT_OUT_EN && f.soft_out == 1 && (field == 0 || field > 13)) begin
      stated.status = ST_UNSUPPORTED;
      stated.field  = 13;
    end
    if (want != stated) begin
      errors++;
      $display("ERROR: %s", $sformatf("%s: reference gives %0d/%0d, test states %0d/%0d", name,
                                      want.status, want.field, stated.status, stated.field));
    end
    check_one(name, f, ring);
  endtask

  // ===========================================================================
  // Directed limits
  // ===========================================================================
  task automatic directed();
    fields_t f;
    fields_t b;
    int good_windows[] = '{0, 1, 2, 4};
    int bad_windows[] = '{3, 5, 6, 7, 9, 15};

    // OP
    b = base_decode();
    expect_case("op decode", b, 0, 0);
    f = b;
    f.op = 0;
    expect_case("op 0", f, 0, 1);
    f = b;
    f.op = 2;
    expect_case("op 2 on decode ring", f, 0, 1);
    f = b;
    f.op = 15;
    expect_case("op 15", f, 0, 1);
    f = base_encode();
    expect_case("op encode", f, 1, 0);
    f = base_encode();
    f.op = 1;
    expect_case("op 1 on encode ring", f, 1, 1);
    f = base_encode();
    f.op = 3;
    expect_case("op 3 on encode ring", f, 1, 1);

    // K
    f = b;
    set_k(f, 48);
    expect_case("k 48", f, 0, 0);
    f = b;
    set_k(f, 6144);
    expect_case("k 6144", f, 0, 0);
    f = b;
    set_k(f, 6144);
    f.k = 6152;
    expect_case("k 6152", f, 0, 2);
    f = b;
    set_k(f, 6144);
    f.k = 6145;
    expect_case("k 6145", f, 0, 2);
    f   = b;
    f.k = 32;
    expect_case("k 32", f, 0, 2);
    f   = b;
    f.k = 39;
    expect_case("k 39", f, 0, 2);
    f = b;
    set_k(f, 48);
    f.k = 44;
    expect_case("k 44", f, 0, 2);
    f   = b;
    f.k = 8191;
    expect_case("k 8191", f, 0, 2);
    f   = b;
    f.k = 0;
    expect_case("k 0", f, 0, 2);

    // WINDOWS
    foreach (good_windows[i]) begin
      f = b;
      f.windows = good_windows[i];
      expect_case($sformatf("windows %0d", f.windows), f, 0, 0);
    end
    f = b;
    f.windows = 8;
    expect_case("windows 8 at k 40", f, 0, 3);
    f = b;
    set_k(f, 48);
    f.windows = 8;
    expect_case("windows 8 at k 48", f, 0, 0);
    foreach (bad_windows[i]) begin
      f = b;
      f.windows = bad_windows[i];
      expect_case($sformatf("windows %0d", f.windows), f, 0, 3);
    end
    f = base_encode();
    f.windows = 3;
    expect_case("windows ignored on encode", f, 1, 0);

    // MEMORY
    f = b;
    f.memory = 2;
    f.fb = 'h7;
    f.ff = 'h5;
    expect_case("memory 2", f, 0, 0);
    f = b;
    f.memory = 1;
    f.fb = 'h3;
    f.ff = 'h1;
    expect_case("memory 1", f, 0, 4);
    f = b;
    f.memory = 0;
    expect_case("memory 0", f, 0, 4);

    // POLY_FB
    f = b;
    f.fb = 'h9;
    expect_case("fb 9 m3", f, 0, 0);
    f = b;
    f.fb = 'hF;
    expect_case("fb f m3", f, 0, 0);
    f = b;
    f.fb = 'h8;
    expect_case("fb 8 m3", f, 0, 5);
    f = b;
    f.fb = 'h1;
    expect_case("fb 1 m3", f, 0, 5);
    f = b;
    f.memory = 2;
    f.ff = 'h5;
    f.fb = 'h5;
    expect_case("fb 5 m2", f, 0, 0);
    f.fb = 'h7;
    expect_case("fb 7 m2", f, 0, 0);
    f.fb = 'hD;
    expect_case("fb d m2", f, 0, 5);
    f.fb = 'h4;
    expect_case("fb 4 m2", f, 0, 5);
    f.fb = 'h3;
    expect_case("fb 3 m2", f, 0, 5);

    // POLY_FF
    f = b;
    f.ff = 'h1;
    expect_case("ff 1 m3", f, 0, 0);
    f = b;
    f.ff = 'hF;
    expect_case("ff f m3", f, 0, 0);
    f = b;
    f.ff = 'h0;
    expect_case("ff 0 m3", f, 0, 6);
    f = b;
    f.memory = 2;
    f.fb = 'h7;
    f.ff = 'h7;
    expect_case("ff 7 m2", f, 0, 0);
    f.ff = 'hF;
    expect_case("ff f m2", f, 0, 6);
    f.ff = 'h8;
    expect_case("ff 8 m2", f, 0, 6);
    f.ff = 'h0;
    expect_case("ff 0 m2", f, 0, 6);

    // ILV_MODE, coefficients do not matter in table mode
    f = b;
    f.ilv = 1;
    f.f1 = 0;
    f.f2 = 8191;
    expect_case("table mode", f, 0, 0);
    f = base_encode();
    f.ilv = 1;
    expect_case("table mode encode", f, 1, 0);

    // QPP
    f = b;
    f.f1 = 39;
    f.f2 = 0;
    expect_case("f1 39 f2 0", f, 0, 0);
    f = b;
    f.f2 = 30;
    expect_case("f2 30", f, 0, 0);
    f = b;
    f.f2 = 20;
    expect_case("f2 20", f, 0, 0);
    f = b;
    f.f1 = 40;
    expect_case("f1 40", f, 0, 8);
    f = b;
    f.f2 = 40;
    expect_case("f2 40", f, 0, 8);
    f = b;
    f.f1 = 0;
    expect_case("f1 0", f, 0, 8);
    f = b;
    f.f1 = 2;
    expect_case("f1 2", f, 0, 8);
    f = b;
    f.f1 = 5;
    expect_case("f1 5", f, 0, 8);
    f = b;
    f.f2 = 39;
    expect_case("f2 39", f, 0, 8);
    f = b;
    f.f2 = 5;
    expect_case("f2 5", f, 0, 8);
    f = b;
    f.f2 = 2;
    expect_case("f2 2", f, 0, 8);
    f = b;
    set_k(f, 6144);
    f.f1 = 263;
    f.f2 = 480;
    expect_case("k 6144 263 480", f, 0, 0);
    f.f2 = 6143;
    expect_case("k 6144 f2 6143", f, 0, 8);
    f.f2 = 6144;
    expect_case("k 6144 f2 6144", f, 0, 8);
    f.f2 = 480;
    f.f1 = 6143;
    expect_case("k 6144 f1 6143", f, 0, 0);
    f.f1 = 6144;
    expect_case("k 6144 f1 6144", f, 0, 8);
    f = base_encode();
    f.f1 = 2;
    expect_case("f1 2 encode", f, 1, 8);

    // E
    f   = b;
    f.e = 43;
    expect_case("e 43", f, 0, 0);
    f   = b;
    f.e = 42;
    expect_case("e 42", f, 0, 9);
    f   = b;
    f.e = 200;
    expect_case("e 200", f, 0, 0);
    f   = b;
    f.e = 201;
    expect_case("e 201", f, 0, 9);
    f = b;
    set_k(f, 152);
    f.e = 160;
    expect_case("k 152 e 160", f, 0, 0);
    f.e = 159;
    expect_case("k 152 e 159", f, 0, 9);
    f = b;
    set_k(f, 6144);
    f.e = 30720;
    expect_case("k 6144 e 30720", f, 0, 0);
    f.e = 30721;
    expect_case("k 6144 e 30721", f, 0, 9);
    f.e = 6468;
    expect_case("k 6144 e 6468", f, 0, 0);
    f.e = 6467;
    expect_case("k 6144 e 6467", f, 0, 9);
    f.e = 65535;
    expect_case("k 6144 e 65535", f, 0, 9);
    f   = b;
    f.e = 0;
    expect_case("e 0", f, 0, 9);

    // K0
    f = b;
    f.k0 = 131;
    expect_case("k0 131 m3", f, 0, 0);
    f = b;
    f.k0 = 132;
    expect_case("k0 132 m3", f, 0, 10);
    f = b;
    f.memory = 2;
    f.fb = 'h7;
    f.ff = 'h5;
    f.k0 = 127;
    expect_case("k0 127 m2", f, 0, 0);
    f.k0 = 128;
    expect_case("k0 128 m2", f, 0, 10);
    f = b;
    set_k(f, 6144);
    f.k0 = 18443;
    expect_case("k0 18443", f, 0, 0);
    f.k0 = 18444;
    expect_case("k0 18444", f, 0, 10);
    f.k0 = 32767;
    expect_case("k0 32767", f, 0, 10);

    // MASK
    f = b;
    f.period = 1;
    f.mask = 1;
    expect_case("period 1", f, 0, 0);
    f = b;
    f.period = 1;
    f.mask = 32'hFFFF_FFFE;
    expect_case("period 1 bit 0 clear", f, 0, 11);
    f = b;
    f.period = 0;
    expect_case("period 0", f, 0, 11);
    f = b;
    f.period = 32;
    f.mask = 32'h8000_0000;
    expect_case("period 32 top bit", f, 0, 0);
    f = b;
    f.period = 33;
    expect_case("period 33", f, 0, 11);
    f = b;
    f.period = 63;
    expect_case("period 63", f, 0, 11);
    f = b;
    f.period = 5;
    f.mask = 32'h10;
    expect_case("period 5 bit 4", f, 0, 0);
    f = b;
    f.period = 5;
    f.mask = 32'hFFFF_FFE0;
    expect_case("period 5 bits above", f, 0, 11);
    f = b;
    f.mask = 0;
    expect_case("mask 0", f, 0, 11);

    // HARQ_MODE
    f = b;
    f.harq = 1;
    expect_case("harq store", f, 0, 0);
    f = b;
    f.harq = 2;
    expect_case("harq combine", f, 0, 0);
    f = b;
    f.harq = 3;
    expect_case("harq 3", f, 0, 12);
    f = base_encode();
    f.harq = 3;
    expect_case("harq ignored on encode", f, 1, 0);

    // SOFT_OUT
    f = b;
    f.soft_out = 1;
    expect_case("soft out", f, 0, 0);
    f = base_encode();
    f.soft_out = 1;
    f.soft_addr = 64'hFFFF_0000_0000_0000;
    expect_case("soft ignored on encode", f, 1, 0);

    // IN_SHIFT (3-bit two's complement)
    f = b;
    f.in_shift = 3;
    expect_case("in shift 3", f, 0, 0);
    f = b;
    f.in_shift = 5;
    expect_case("in shift -3", f, 0, 0);
    f = b;
    f.in_shift = 7;
    expect_case("in shift -1", f, 0, 0);
    f = b;
    f.in_shift = 4;
    expect_case("in shift -4", f, 0, 14);
    f = base_encode();
    f.in_shift = 4;
    expect_case("in shift ignored on encode", f, 1, 0);

    // HALF_LIMIT and MIN_HALF
    f = b;
    f.half_limit = 1;
    f.min_half = 1;
    expect_case("half limit 1", f, 0, 0);
    f = b;
    f.half_limit = 0;
    f.min_half = 0;
    expect_case("half limit 0", f, 0, 15);
    f = b;
    f.half_limit = 32;
    expect_case("half limit 32", f, 0, 0);
    f = b;
    f.half_limit = 33;
    expect_case("half limit 33", f, 0, 15);
    f = b;
    f.half_limit = 63;
    expect_case("half limit 63", f, 0, 15);
    f = b;
    f.min_half = 16;
    expect_case("min half 16", f, 0, 0);
    f = b;
    f.min_half = 17;
    expect_case("min half 17", f, 0, 16);
    f = b;
    f.min_half = 0;
    expect_case("min half 0", f, 0, 0);
    f = b;
    f.half_limit = 32;
    f.min_half = 32;
    expect_case("min half 32", f, 0, 0);
    f = b;
    f.half_limit = 32;
    f.min_half = 33;
    expect_case("min half 33", f, 0, 16);
    f = base_encode();
    f.half_limit = 0;
    expect_case("half limit ignored on encode", f, 1, 0);

    // CRC (CRC_LEN < K always holds for legal K)
    f = b;
    f.crc_len = 24;
    f.crc_poly = 'hFFFFFF;
    expect_case("crc 24", f, 0, 0);
    f = b;
    f.crc_len = 25;
    f.crc_poly = 0;
    expect_case("crc 25", f, 0, 17);
    f = b;
    f.crc_len = 31;
    f.crc_poly = 0;
    expect_case("crc 31", f, 0, 17);
    f = b;
    f.crc_len = 8;
    f.crc_poly = 'hFF;
    expect_case("crc 8 poly ff", f, 0, 0);
    f = b;
    f.crc_len = 8;
    f.crc_poly = 'h100;
    expect_case("crc 8 poly 100", f, 0, 17);
    f = b;
    f.crc_len = 0;
    f.crc_poly = 0;
    expect_case("crc off", f, 0, 0);
    f = b;
    f.crc_len = 0;
    f.crc_poly = 1;
    expect_case("crc off poly 1", f, 0, 17);
    f = b;
    f.crc_len = 1;
    f.crc_poly = 1;
    expect_case("crc 1", f, 0, 0);

    // SCALE
    f = b;
    for (int h = 0; h < 32; h++) f.scale[h] = 16;
    expect_case("scale 16", f, 0, 0);
    f = b;
    for (int h = 0; h < 32; h++) f.scale[h] = 0;
    expect_case("scale 0", f, 0, 0);
    f = b;
    f.scale[0] = 17;
    expect_case("scale[0] 17", f, 0, 18);
    f = b;
    f.scale[31] = 17;
    expect_case("scale[31] 17", f, 0, 18);
    f = b;
    f.scale[13] = 255;
    expect_case("scale[13] 255", f, 0, 18);
    f = base_encode();
    f.scale[5] = 200;
    expect_case("scale ignored on encode", f, 1, 0);

    // ADDR
    f = b;
    f.in_addr = 64'h0000_FFFF_FFFF_FFFF;
    f.out_addr = f.in_addr;
    expect_case("addr 2^48-1", f, 0, 0);
    f = b;
    f.in_addr = 64'h0001_0000_0000_0000;
    expect_case("in addr bit 48", f, 0, 19);
    f = b;
    f.in_addr = 64'h8000_0000_0000_0000;
    expect_case("in addr bit 63", f, 0, 19);
    f = b;
    f.out_addr = 64'h0001_0000_0000_0000;
    expect_case("out addr bit 48", f, 0, 19);
    f = b;
    f.harq_addr = 64'h0001_0000_0000_0000;
    expect_case("harq addr unused", f, 0, 0);
    f.harq = 1;
    expect_case("harq addr used", f, 0, 19);
    f = b;
    f.table_addr = 64'h0001_0000_0000_0000;
    expect_case("table addr unused", f, 0, 0);
    f.ilv = 1;
    expect_case("table addr used", f, 0, 19);
    f = b;
    f.soft_addr = 64'h0001_0000_0000_0000;
    expect_case("soft addr unused", f, 0, 0);
    f.soft_out = 1;
    expect_case("soft addr used", f, 0, 19);
    f = base_encode();
    f.harq = 1;
    f.harq_addr = 64'h0001_0000_0000_0000;
    expect_case("harq addr ignored on encode", f, 1, 0);
    f = base_encode();
    f.ilv = 1;
    f.table_addr = 64'h0100_0000_0000_0000;
    expect_case("table addr encode", f, 1, 19);
    f = base_encode();
    f.out_addr = 64'h0100_0000_0000_0000;
    expect_case("out addr encode", f, 1, 19);

    // first failure wins
    f = b;
    f.k = 41;
    f.memory = 0;
    f.e = 0;
    expect_case("k before memory", f, 0, 2);
    f = b;
    f.fb = 0;
    f.ff = 0;
    expect_case("fb before ff", f, 0, 5);
    f = b;
    f.f1 = 2;
    f.e = 0;
    f.crc_len = 30;
    expect_case("qpp before e", f, 0, 8);
    f = b;
    f.half_limit = 0;
    f.in_addr = '1;
    expect_case("half limit before addr", f, 0, 15);
    f = b;
    f.scale[3] = 99;
    f.in_addr = '1;
    expect_case("scale before addr", f, 0, 18);
  endtask

  // ===========================================================================
  // Fetch errors
  // ===========================================================================
  task automatic fetch_errors();
    desc_t d;
    job_t  job;
    pack(base_decode(), d);
    for (int resp = 2; resp <= 3; resp++) begin
      for (int ring = 0; ring < 2; ring++) begin
        run_job(d, ring, 1, resp, job);
        if (job.status != ST_FETCH_ERR || int'(job.err_field) != resp * 16 ||
            job.tag != '0 || int'(job.ring) != ring) begin
          errors++;
          $display("ERROR: %s", $sformatf(
                                    "fetch error resp %0d ring %0d: status %0d detail %h tag %h",
                                    resp, ring, job.status, job.err_field, job.tag));
        end
      end
    end
  endtask

  // ===========================================================================
  // QPP sweep over every legal K
  // ===========================================================================
  int qpp_triples = 0;
  int qpp_pass = 0;

  task automatic qpp_sweep();
    fields_t  f;
    desc_t    d;
    verdict_t want;
    job_t     job;
    bit       permutes;
    for (int k = 40; k <= 6144; k += 8) begin
      for (int t = 0; t < TRIPLES_PER_K; t++) begin
        f = base_decode();
        set_k(f, k);
        f.tag = 32'(k * 16 + t);
        unique case (t)
          0: ;
          1: f.f1 = k - 1;
          2: f.f2 = f.f2 * $urandom_range(1, (k - 1) / f.f2);
          3: begin
            f.f1 = $urandom_range(0, k - 1) | 1;
            f.f2 = f.f2 * $urandom_range(0, (k - 1) / f.f2);
          end
          4: f.f2 = $urandom_range(0, k - 1);
          5: f.f1 = $urandom_range(0, k - 1);
          6: begin
            f.f1 = $urandom_range(0, k - 1);
            f.f2 = $urandom_range(0, k - 1);
          end
          default: begin
            f.f1 = $urandom_range(0, 8191);
            f.f2 = $urandom_range(0, 8191);
          end
        endcase
        pack(f, d);
        want = ref_check(d, 0, OPT);
        permutes = f.f1 < k && f.f2 < k && qpp_permutes(k, f.f1, f.f2);
        if (permutes != (want.status == ST_OK)) begin
          errors++;
          $display("ERROR: %s",
                   $sformatf("qpp reference disagrees with brute force at k %0d f1 %0d f2 %0d", k,
                             f.f1, f.f2));
        end
        run_job(d, 0, 0, 0, job);
        compare($sformatf("qpp k %0d f1 %0d f2 %0d", k, f.f1, f.f2), d, 0, job, want);
        qpp_triples++;
        if (want.status == ST_OK) qpp_pass++;
      end
    end
  endtask

  // ===========================================================================
  // Random descriptors
  // ===========================================================================
  function automatic fields_t random_legal(int ring);
    fields_t f = (ring == 0) ? base_decode() : base_encode();
    set_k(f, 8 * $urandom_range(5, 768));
    f.tag     = $urandom;
    f.windows = 1 << $urandom_range(0, 3);
    if ($urandom_range(0, 3) == 0) f.windows = 0;
    if (f.windows == 8 && f.k % 16 != 0) f.windows = 4;
    f.memory = $urandom_range(2, 3);
    f.fb = 1 | (1 << f.memory) | ($urandom_range(0, 1) << 1) |
        ((f.memory == 3) ? ($urandom_range(0, 1) << 2) : 0);
    f.ff = $urandom_range(1, (1 << (f.memory + 1)) - 1);
    f.ilv = TABLE_EN ? $urandom_range(0, 1) : 0;
    f.harq = HARQ_EN ? $urandom_range(0, 2) : 0;
    f.soft_out = SOFT_OUT_EN ? $urandom_range(0, 1) : 0;
    f.in_shift = $urandom_range(0, 6);
    if (f.in_shift >= 4) f.in_shift++;
    f.dec_shift  = $urandom_range(0, 3);
    f.e          = $urandom_range((20 * f.k + 18) / 19, 5 * f.k > 65535 ? 65535 : 5 * f.k);
    f.k0         = $urandom_range(0, 3 * f.k + 4 * f.memory - 1);
    f.period     = $urandom_range(1, 32);
    f.mask       = $urandom | 1;
    f.half_limit = $urandom_range(1, 32);
    f.min_half   = $urandom_range(0, f.half_limit);
    f.stab       = $urandom_range(0, 1);
    f.crc_len    = $urandom_range(0, 24);
    f.crc_poly   = $urandom & ((1 << f.crc_len) - 1);
    f.in_addr    = {16'h0, $urandom, 16'($urandom)};
    f.harq_addr  = {16'h0, $urandom, 16'($urandom)};
    f.table_addr = {16'h0, $urandom, 16'($urandom)};
    f.out_addr   = {16'h0, $urandom, 16'($urandom)};
    f.soft_addr  = {16'h0, $urandom, 16'($urandom)};
    for (int h = 0; h < 32; h++) f.scale[h] = $urandom_range(0, 16);
    return f;
  endfunction

  // Push one field to a random value, often just past a limit
  function automatic void corrupt(ref fields_t f);
    unique case ($urandom_range(
        0, 20
    ))
      0:  f.op = $urandom_range(0, 15);
      1:  f.k = $urandom_range(0, 1) ? $urandom_range(0, 8191) : f.k + $urandom_range(1, 7);
      2:  f.windows = $urandom_range(0, 15);
      3:  f.memory = $urandom_range(0, 3);
      4:  f.fb = $urandom_range(0, 15);
      5:  f.ff = $urandom_range(0, 15);
      6:  f.ilv = 1;
      7:  f.f1 = $urandom_range(0, f.k);
      8:  f.f2 = $urandom_range(0, f.k);
      9:  f.e = $urandom_range(0, 1) ? $urandom_range(0, 65535) : (20 * f.k) / 19;
      10: f.k0 = $urandom_range(0, 1) ? $urandom_range(0, 32767) : 3 * f.k + 4 * f.memory;
      11: f.period = $urandom_range(0, 63);
      12: f.mask = $urandom & $urandom;
      13: f.harq = $urandom_range(0, 3);
      14: f.soft_out = 1;
      15: f.in_shift = 4;
      16: f.half_limit = $urandom_range(0, 63);
      17: f.min_half = $urandom_range(0, 63);
      18: f.crc_len = $urandom_range(0, 31);
      19: f.scale[$urandom_range(0, 31)] = $urandom_range(0, 255);
      default: begin
        unique case ($urandom_range(
            0, 4
        ))
          0: f.in_addr[48+$urandom_range(0, 15)] = 1'b1;
          1: f.harq_addr[48+$urandom_range(0, 15)] = 1'b1;
          2: f.table_addr[48+$urandom_range(0, 15)] = 1'b1;
          3: f.out_addr[48+$urandom_range(0, 15)] = 1'b1;
          default: f.soft_addr[48+$urandom_range(0, 15)] = 1'b1;
        endcase
      end
    endcase
  endfunction

  task automatic random_jobs();
    fields_t f;
    int ring;
    for (int n = 0; n < RANDOM_JOBS; n++) begin
      ring = $urandom_range(0, 1);
      f = random_legal(ring);
      repeat ($urandom_range(0, 3)) corrupt(f);
      check_one($sformatf("random %0d", n), f, ring);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    in_valid  = 1'b0;
    out_ready = 1'b0;
    rst_n     = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    directed();
    fetch_errors();
    qpp_sweep();
    random_jobs();

    // a reset while a QPP test is running leaves nothing behind
    begin
      desc_t d;
      job_t  job;
      pack(base_decode(), d);
      in_valid <= 1'b1;
      in_desc  <= flatten(d);
      in_ring  <= RING_DEC;
      in_err   <= 1'b0;
      @(posedge clk);
      in_valid <= 1'b0;
      repeat (20) @(posedge clk);
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      @(negedge clk);
      if (out_valid || !in_ready) begin
        errors++;
        $display("ERROR: %s", $sformatf("checker not idle after reset"));
      end
      check_one("after reset", base_decode(), 0);
    end

    $display("jobs %0d, accepted %0d, worst latency %0d cycles (K = 504: %0d, limit %0d)", jobs,
             accepted, worst_latency, worst_k504, MAX_LATENCY);
    if (worst_k504 == 0) begin
      errors++;
      $display("ERROR: no job at K = 504 was timed");
    end
    $display("qpp triples %0d, of which %0d pass", qpp_triples, qpp_pass);
    foreach (rejected[field]) $display("field %0d rejected %0d times", field, rejected[field]);
    if (errors != 0) $fatal(1, "tb_jq_check FAILED with %0d errors", errors);
    $display("tb_jq_check PASSED");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "tb_jq_check watchdog expired");
  end

endmodule
