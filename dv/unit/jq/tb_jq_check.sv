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
  // Each case edits the legal base job of its ring (base_decode or
  // base_encode) and states the expected failing field, 0 when accepted
  typedef struct {
    int    ring;
    int    field;
    string edits;
    string name;
  } directed_t;

  localparam int DEC = 0;
  localparam int ENC = 1;

  // verilog_format: off
  directed_t directed_cases[] = '{
      // OP
      '{DEC,  0, "",                                      "op decode"},
      '{DEC,  1, "op=0",                                  "op 0"},
      '{DEC,  1, "op=2",                                  "op 2 on decode ring"},
      '{DEC,  1, "op=15",                                 "op 15"},
      '{ENC,  0, "",                                      "op encode"},
      '{ENC,  1, "op=1",                                  "op 1 on encode ring"},
      '{ENC,  1, "op=3",                                  "op 3 on encode ring"},

      // K
      '{DEC,  0, "legal_k=48",                            "k 48"},
      '{DEC,  0, "legal_k=6144",                          "k 6144"},
      '{DEC,  2, "legal_k=6144 k=6152",                   "k 6152"},
      '{DEC,  2, "legal_k=6144 k=6145",                   "k 6145"},
      '{DEC,  2, "k=32",                                  "k 32"},
      '{DEC,  2, "k=39",                                  "k 39"},
      '{DEC,  2, "legal_k=48 k=44",                       "k 44"},
      '{DEC,  2, "k=8191",                                "k 8191"},
      '{DEC,  2, "k=0",                                   "k 0"},

      // WINDOWS
      '{DEC,  0, "windows=0",                             "windows 0"},
      '{DEC,  0, "windows=1",                             "windows 1"},
      '{DEC,  0, "windows=2",                             "windows 2"},
      '{DEC,  0, "windows=4",                             "windows 4"},
      '{DEC,  3, "windows=8",                             "windows 8 at k 40"},
      '{DEC,  0, "legal_k=48 windows=8",                  "windows 8 at k 48"},
      '{DEC,  3, "windows=3",                             "windows 3"},
      '{DEC,  3, "windows=5",                             "windows 5"},
      '{DEC,  3, "windows=6",                             "windows 6"},
      '{DEC,  3, "windows=7",                             "windows 7"},
      '{DEC,  3, "windows=9",                             "windows 9"},
      '{DEC,  3, "windows=15",                            "windows 15"},
      '{ENC,  0, "windows=3",                             "windows ignored on encode"},

      // MEMORY
      '{DEC,  0, "memory=2 fb=0x7 ff=0x5",                "memory 2"},
      '{DEC,  4, "memory=1 fb=0x3 ff=0x1",                "memory 1"},
      '{DEC,  4, "memory=0",                              "memory 0"},

      // POLY_FB
      '{DEC,  0, "fb=0x9",                                "fb 9 m3"},
      '{DEC,  0, "fb=0xF",                                "fb f m3"},
      '{DEC,  5, "fb=0x8",                                "fb 8 m3"},
      '{DEC,  5, "fb=0x1",                                "fb 1 m3"},
      '{DEC,  0, "memory=2 ff=0x5 fb=0x5",                "fb 5 m2"},
      '{DEC,  0, "memory=2 ff=0x5 fb=0x7",                "fb 7 m2"},
      '{DEC,  5, "memory=2 ff=0x5 fb=0xD",                "fb d m2"},
      '{DEC,  5, "memory=2 ff=0x5 fb=0x4",                "fb 4 m2"},
      '{DEC,  5, "memory=2 ff=0x5 fb=0x3",                "fb 3 m2"},

      // POLY_FF
      '{DEC,  0, "ff=0x1",                                "ff 1 m3"},
      '{DEC,  0, "ff=0xF",                                "ff f m3"},
      '{DEC,  6, "ff=0x0",                                "ff 0 m3"},
      '{DEC,  0, "memory=2 fb=0x7 ff=0x7",                "ff 7 m2"},
      '{DEC,  6, "memory=2 fb=0x7 ff=0xF",                "ff f m2"},
      '{DEC,  6, "memory=2 fb=0x7 ff=0x8",                "ff 8 m2"},
      '{DEC,  6, "memory=2 fb=0x7 ff=0x0",                "ff 0 m2"},

      // ILV_MODE, coefficients do not matter in table mode
      '{DEC,  0, "ilv=1 f1=0 f2=8191",                    "table mode"},
      '{ENC,  0, "ilv=1",                                 "table mode encode"},

      // QPP
      '{DEC,  0, "f1=39 f2=0",                            "f1 39 f2 0"},
      '{DEC,  0, "f2=30",                                 "f2 30"},
      '{DEC,  0, "f2=20",                                 "f2 20"},
      '{DEC,  8, "f1=40",                                 "f1 40"},
      '{DEC,  8, "f2=40",                                 "f2 40"},
      '{DEC,  8, "f1=0",                                  "f1 0"},
      '{DEC,  8, "f1=2",                                  "f1 2"},
      '{DEC,  8, "f1=5",                                  "f1 5"},
      '{DEC,  8, "f2=39",                                 "f2 39"},
      '{DEC,  8, "f2=5",                                  "f2 5"},
      '{DEC,  8, "f2=2",                                  "f2 2"},
      '{DEC,  0, "legal_k=6144 f1=263 f2=480",            "k 6144 263 480"},
      '{DEC,  8, "legal_k=6144 f1=263 f2=6143",           "k 6144 f2 6143"},
      '{DEC,  8, "legal_k=6144 f1=263 f2=6144",           "k 6144 f2 6144"},
      '{DEC,  0, "legal_k=6144 f2=480 f1=6143",           "k 6144 f1 6143"},
      '{DEC,  8, "legal_k=6144 f2=480 f1=6144",           "k 6144 f1 6144"},
      '{ENC,  8, "f1=2",                                  "f1 2 encode"},

      // E
      '{DEC,  0, "e=43",                                  "e 43"},
      '{DEC,  9, "e=42",                                  "e 42"},
      '{DEC,  0, "e=200",                                 "e 200"},
      '{DEC,  9, "e=201",                                 "e 201"},
      '{DEC,  0, "legal_k=152 e=160",                     "k 152 e 160"},
      '{DEC,  9, "legal_k=152 e=159",                     "k 152 e 159"},
      '{DEC,  0, "legal_k=6144 e=30720",                  "k 6144 e 30720"},
      '{DEC,  9, "legal_k=6144 e=30721",                  "k 6144 e 30721"},
      '{DEC,  0, "legal_k=6144 e=6468",                   "k 6144 e 6468"},
      '{DEC,  9, "legal_k=6144 e=6467",                   "k 6144 e 6467"},
      '{DEC,  9, "legal_k=6144 e=65535",                  "k 6144 e 65535"},
      '{DEC,  9, "e=0",                                   "e 0"},

      // K0
      '{DEC,  0, "k0=131",                                "k0 131 m3"},
      '{DEC, 10, "k0=132",                                "k0 132 m3"},
      '{DEC,  0, "memory=2 fb=0x7 ff=0x5 k0=127",         "k0 127 m2"},
      '{DEC, 10, "memory=2 fb=0x7 ff=0x5 k0=128",         "k0 128 m2"},
      '{DEC,  0, "legal_k=6144 k0=18443",                 "k0 18443"},
      '{DEC, 10, "legal_k=6144 k0=18444",                 "k0 18444"},
      '{DEC, 10, "legal_k=6144 k0=32767",                 "k0 32767"},

      // MASK
      '{DEC,  0, "period=1 mask=1",                       "period 1"},
      '{DEC, 11, "period=1 mask=0xFFFF_FFFE",             "period 1 bit 0 clear"},
      '{DEC, 11, "period=0",                              "period 0"},
      '{DEC,  0, "period=32 mask=0x8000_0000",            "period 32 top bit"},
      '{DEC, 11, "period=33",                             "period 33"},
      '{DEC, 11, "period=63",                             "period 63"},
      '{DEC,  0, "period=5 mask=0x10",                    "period 5 bit 4"},
      '{DEC, 11, "period=5 mask=0xFFFF_FFE0",             "period 5 bits above"},
      '{DEC, 11, "mask=0",                                "mask 0"},

      // HARQ_MODE
      '{DEC,  0, "harq=1",                                "harq store"},
      '{DEC,  0, "harq=2",                                "harq combine"},
      '{DEC, 12, "harq=3",                                "harq 3"},
      '{ENC,  0, "harq=3",                                "harq ignored on encode"},

      // SOFT_OUT
      '{DEC,  0, "soft_out=1",                            "soft out"},
      '{ENC,  0, "soft_out=1 soft_addr=0xFFFF_0000_0000_0000", "soft ignored on encode"},

      // IN_SHIFT (3-bit two's complement)
      '{DEC,  0, "in_shift=3",                            "in shift 3"},
      '{DEC,  0, "in_shift=5",                            "in shift -3"},
      '{DEC,  0, "in_shift=7",                            "in shift -1"},
      '{DEC, 14, "in_shift=4",                            "in shift -4"},
      '{ENC,  0, "in_shift=4",                            "in shift ignored on encode"},

      // HALF_LIMIT and MIN_HALF
      '{DEC,  0, "half_limit=1 min_half=1",               "half limit 1"},
      '{DEC, 15, "half_limit=0 min_half=0",               "half limit 0"},
      '{DEC,  0, "half_limit=32",                         "half limit 32"},
      '{DEC, 15, "half_limit=33",                         "half limit 33"},
      '{DEC, 15, "half_limit=63",                         "half limit 63"},
      '{DEC,  0, "min_half=16",                           "min half 16"},
      '{DEC, 16, "min_half=17",                           "min half 17"},
      '{DEC,  0, "min_half=0",                            "min half 0"},
      '{DEC,  0, "half_limit=32 min_half=32",             "min half 32"},
      '{DEC, 16, "half_limit=32 min_half=33",             "min half 33"},
      '{ENC,  0, "half_limit=0",                          "half limit ignored on encode"},

      // CRC (CRC_LEN < K always holds for legal K)
      '{DEC,  0, "crc_len=24 crc_poly=0xFF_FFFF",         "crc 24"},
      '{DEC, 17, "crc_len=25 crc_poly=0",                 "crc 25"},
      '{DEC, 17, "crc_len=31 crc_poly=0",                 "crc 31"},
      '{DEC,  0, "crc_len=8 crc_poly=0xFF",               "crc 8 poly ff"},
      '{DEC, 17, "crc_len=8 crc_poly=0x100",              "crc 8 poly 100"},
      '{DEC,  0, "crc_len=0 crc_poly=0",                  "crc off"},
      '{DEC, 17, "crc_len=0 crc_poly=1",                  "crc off poly 1"},
      '{DEC,  0, "crc_len=1 crc_poly=1",                  "crc 1"},

      // SCALE
      '{DEC,  0, "scale=16",                              "scale 16"},
      '{DEC,  0, "scale=0",                               "scale 0"},
      '{DEC, 18, "scale[0]=17",                           "scale[0] 17"},
      '{DEC, 18, "scale[31]=17",                          "scale[31] 17"},
      '{DEC, 18, "scale[13]=255",                         "scale[13] 255"},
      '{ENC,  0, "scale[5]=200",                          "scale ignored on encode"},

      // ADDR
      '{DEC,  0, "in_addr=0xFFFF_FFFF_FFFF out_addr=0xFFFF_FFFF_FFFF", "addr 2^48-1"},
      '{DEC, 19, "in_addr=0x1_0000_0000_0000",            "in addr bit 48"},
      '{DEC, 19, "in_addr=0x8000_0000_0000_0000",         "in addr bit 63"},
      '{DEC, 19, "out_addr=0x1_0000_0000_0000",           "out addr bit 48"},
      '{DEC,  0, "harq_addr=0x1_0000_0000_0000",          "harq addr unused"},
      '{DEC, 19, "harq_addr=0x1_0000_0000_0000 harq=1",   "harq addr used"},
      '{DEC,  0, "table_addr=0x1_0000_0000_0000",         "table addr unused"},
      '{DEC, 19, "table_addr=0x1_0000_0000_0000 ilv=1",   "table addr used"},
      '{DEC,  0, "soft_addr=0x1_0000_0000_0000",          "soft addr unused"},
      '{DEC, 19, "soft_addr=0x1_0000_0000_0000 soft_out=1", "soft addr used"},
      '{ENC,  0, "harq=1 harq_addr=0x1_0000_0000_0000",   "harq addr ignored on encode"},
      '{ENC, 19, "ilv=1 table_addr=0x100_0000_0000_0000", "table addr encode"},
      '{ENC, 19, "out_addr=0x100_0000_0000_0000",         "out addr encode"},

      // first failure wins
      '{DEC,  2, "k=41 memory=0 e=0",                     "k before memory"},
      '{DEC,  5, "fb=0 ff=0",                             "fb before ff"},
      '{DEC,  8, "f1=2 e=0 crc_len=30",                   "qpp before e"},
      '{DEC, 15, "half_limit=0 in_addr=0xFFFF_FFFF_FFFF_FFFF", "half limit before addr"},
      '{DEC, 18, "scale[3]=99 in_addr=0xFFFF_FFFF_FFFF_FFFF", "scale before addr"}
  };
  // verilog_format: on

  task automatic directed();
    foreach (directed_cases[i]) begin
      automatic fields_t f = (directed_cases[i].ring == DEC) ? base_decode() : base_encode();
      edit(f, directed_cases[i].edits);
      expect_case(directed_cases[i].name, f, directed_cases[i].ring, directed_cases[i].field);
    end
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
