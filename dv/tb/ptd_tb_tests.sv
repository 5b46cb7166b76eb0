// =============================================================================
// ptd_tb_tests.sv : directed top-level tests with expected values
// =============================================================================

// Sibling instances u_axil, u_mem, u_irq and u_drv are reached by upward name
// lookup, and the reset task by its full path.
module ptd_tb_tests
  import ptd_tb_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk
);

  localparam longint unsigned DEC_RING = 64'h0000_1234_5600_0000;
  localparam longint unsigned ENC_RING = 64'h0000_0000_7100_0000;
  localparam longint unsigned CPL_RING = 64'h0000_0042_0800_0000;
  localparam longint unsigned HEAP = 64'h0000_0000_2000_0000;

  // Cycles allowed for irq to follow a register write, counted from the
  // return of the write task
  localparam int unsigned IRQ_SLACK = 4;

  // Cycles to irq from a completion write response whose first record sets
  // a cause, from a failed one, from the handshake of an IRQ_MASK write and
  // from that of a CPL_CONS write that restarts the age (plus COAL_TIMEOUT)
  localparam int unsigned IRQ_AFTER_RESPONSE = 6;
  localparam int unsigned IRQ_AFTER_FAILED = 5;
  localparam int unsigned IRQ_AFTER_MASK = 3;
  localparam int unsigned IRQ_AFTER_ACK = 4;

  localparam longint unsigned JOB_TIMEOUT = 64'd4_000_000;

  localparam record_t DETAIL_BITS = record_t'(32'h0000_FF00) << (8 * 'h04);

  // ===========================================================================
  // Buffers and their end-of-test checks
  // ===========================================================================
  buffer_pool pool;

  function automatic void check_regions();
    string error = pool.check();
    if (error != "") fail(error);
  endfunction

  // ===========================================================================
  // Job templates
  // ===========================================================================
  bit plain_bad;

  function automatic bit decode_only_unsupported(input desc_t d);
    return (!TABLE_EN && d.ilv_table) || (!HARQ_EN && d.harq_mode != 0) ||
        (!SOFT_OUT_EN && d.soft_out);
  endfunction

  function automatic int unsigned submit_zero(input int ring, input desc_t d);
    int unsigned index = u_drv.next_index(ring);
    void'(u_drv.post(ring, desc_pack(d), zero_record(d, ring, index)));
    return index;
  endfunction

  // Zero-data job with its buffers checked at the end of the test
  function automatic int unsigned post_zero(input int ring, inout desc_t d);
    pool.attach_zero(d, 1'b1);
    return submit_zero(ring, d);
  endfunction

  // K = 41 fails the K check; the encode ring of a build without the encoder
  // fails earlier on OP
  function automatic int unsigned post_bad(input int ring, input logic [31:0] tag);
    desc_t       d = desc_decode_k40(tag, 0, 0);
    int unsigned index = u_drv.next_index(ring);
    d.k  = 13'd41;
    d.op = 4'(ring == 0 ? OP_DECODE : OP_ENCODE);
    if (ring == 1 && !ENCODER_EN) begin
      void'(u_drv.post(ring, desc_pack(d), record_error(tag, ring, index, ST_UNSUPPORTED, 1, 0)));
    end else begin
      void'(u_drv.post(ring, desc_pack(d), record_error(tag, ring, index, ST_BAD_FIELD, 2, 0)));
    end
    return index;
  endfunction

  // A job that completes with OK, or with BAD_FIELD under +plain_jobs=bad
  function automatic int unsigned post_plain(input int ring, input logic [31:0] tag);
    desc_t d;
    if (plain_bad || (ring == 1 && !ENCODER_EN)) return post_bad(ring, tag);
    d = ring == 0 ? desc_decode_k40(tag, 0, 0) : desc_encode_k40(tag);
    return post_zero(ring, d);
  endfunction

  // ===========================================================================
  // Common set-up
  // ===========================================================================
  task automatic start_rings(input int unsigned dec_log2, input int unsigned enc_log2,
                             input int unsigned cpl_log2);
    u_drv.setup_ring(0, DEC_RING, dec_log2);
    u_drv.setup_ring(1, ENC_RING, enc_log2);
    u_drv.setup_completion(CPL_RING, cpl_log2);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << cpl_log2, 8'h00);
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
  endtask

  task automatic finish_jobs();
    u_drv.wait_records(u_drv.consumed + u_drv.pending(0) + u_drv.pending(1), JOB_TIMEOUT);
    u_drv.check_idle(200);
    check_regions();
  endtask

  task automatic expect_reg(input logic [11:0] offset, input logic [31:0] value, input string what);
    u_axil.read_check(offset, value, '1, what);
  endtask

  task automatic expect_field(input logic [11:0] offset, input logic [31:0] value,
                              input logic [31:0] mask, input string what);
    u_axil.read_check(offset, value, mask, what);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // Waits until the given number of completion writes have had a response
  task automatic wait_cpl_writes(input int unsigned count, input longint unsigned timeout);
    longint unsigned start = cycle;
    while (u_mem.b_count[WID_CPL] < count) begin
      if (cycle - start > timeout) fail($sformatf("completion write %0d never came", count));
      @(posedge clk);
    end
  endtask

  // ===========================================================================
  // Registers
  // ===========================================================================
  typedef struct packed {
    logic [11:0] offset;
    logic [31:0] value;
  } reg_value_t;

  reg_value_t reset_table[$];

  function automatic void build_reset_table();
    reset_table = '{
        '{R_ID, ID_VALUE},
        '{R_VERSION, VERSION_VALUE},
        '{R_CAPABILITY, capability_value(ENCODER_EN, HARQ_EN, TABLE_EN, SOFT_OUT_EN)},
        '{R_STATUS, 32'h0},
        '{R_DEC_BASE_LO, 32'h0},
        '{R_DEC_BASE_HI, 32'h0},
        '{R_DEC_SIZE, 32'h1},
        '{R_DEC_CTRL, 32'h0},
        '{R_DEC_PROD, 32'h0},
        '{R_DEC_CONS, 32'h0},
        '{R_ENC_BASE_LO, 32'h0},
        '{R_ENC_BASE_HI, 32'h0},
        '{R_ENC_SIZE, 32'h1},
        '{R_ENC_CTRL, 32'h0},
        '{R_ENC_PROD, 32'h0},
        '{R_ENC_CONS, 32'h0},
        '{R_CPL_BASE_LO, 32'h0},
        '{R_CPL_BASE_HI, 32'h0},
        '{R_CPL_SIZE, 32'h1},
        '{R_CPL_PROD, 32'h0},
        '{R_CPL_CONS, 32'h0},
        '{R_IRQ_STATUS, 32'h0},
        '{R_IRQ_MASK, 32'h0},
        '{R_COAL_COUNT, 32'h1},
        '{R_COAL_TIMEOUT, 32'h0},
        '{R_CPL_ERR, 32'h0},
        '{R_CPL_ERR_INDEX, 32'h0}
    };
  endfunction

  function automatic bit mapped(input logic [11:0] offset);
    foreach (reset_table[i]) if (reset_table[i].offset == offset) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_reset_values(input string what, input logic [11:0] skip = 12'hFFF);
    int unsigned order[$];
    for (int i = 0; i < reset_table.size(); i++) order.push_back(i);
    order.shuffle();
    foreach (order[i]) begin
      if (reset_table[order[i]].offset == skip) continue;
      expect_reg(reset_table[order[i]].offset, reset_table[order[i]].value, what);
    end
  endtask

  task automatic test_reg_reset();
    check_reset_values("reset value");
    check_reset_values("second read");
    if (u_irq.level !== 1'b0) fail("irq set after reset");
  endtask

  task automatic test_reg_unmapped();
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int offset = 0; offset < 4096; offset += 4) begin
      if (mapped(12'(offset))) continue;
      u_axil.read(12'(offset), data, resp);
      if (resp !== RESP_SLVERR || data !== 32'h0) begin
        fail($sformatf("read of unmapped %03h gave %s and %08h", offset, resp_name(resp), data));
      end
      u_axil.write(12'(offset), $urandom, 4'($urandom_range(15, 1)), resp);
      if (resp !== RESP_SLVERR) begin
        fail($sformatf("write of unmapped %03h gave %s", offset, resp_name(resp)));
      end
    end
    check_reset_values("after unmapped writes");
  endtask

  // Register fields that keep written bits, for a ring that is disabled
  typedef struct packed {
    logic [11:0] offset;
    logic [31:0] mask;
  } rw_field_t;

  rw_field_t rw_fields[$];

  function automatic void build_rw_fields();
    rw_fields = '{
        '{R_DEC_BASE_LO, 32'hFFFF_FF80},
        '{R_DEC_BASE_HI, 32'h0000_FFFF},
        '{R_ENC_BASE_LO, 32'hFFFF_FF80},
        '{R_ENC_BASE_HI, 32'h0000_FFFF},
        '{R_CPL_BASE_LO, 32'hFFFF_FFE0},
        '{R_CPL_BASE_HI, 32'h0000_FFFF},
        '{R_IRQ_MASK, 32'h0000_000F},
        '{R_COAL_COUNT, 32'h0000_FFFF},
        '{R_COAL_TIMEOUT, 32'h00FF_FFFF}
    };
  endfunction

  task automatic test_reg_readonly();
    logic [11:0] read_only[$] = '{
        R_ID,
        R_VERSION,
        R_CAPABILITY,
        R_STATUS,
        R_DEC_CONS,
        R_ENC_CONS,
        R_CPL_PROD,
        R_CPL_ERR_INDEX
    };
    logic [31:0] value;

    // Read-only registers
    foreach (read_only[i]) begin
      u_drv.reg_write(read_only[i], 32'hFFFF_FFFF);
      u_drv.reg_write(read_only[i], $urandom);
    end
    u_drv.reg_write(R_IRQ_STATUS, 32'hFFFF_FFFF);
    u_drv.reg_write(R_CPL_ERR, 32'hFFFF_FFFF);
    check_reset_values("read-only after writes");

    // Unlisted bits of RW registers
    build_rw_fields();
    foreach (rw_fields[i]) begin
      u_drv.reg_write(rw_fields[i].offset, 32'hFFFF_FFFF);
      expect_reg(rw_fields[i].offset, rw_fields[i].mask, "all ones written");
      value = $urandom;
      u_drv.reg_write(rw_fields[i].offset, value);
      expect_reg(rw_fields[i].offset, value & rw_fields[i].mask, "random value written");
    end
    u_drv.reg_write(R_DEC_CTRL, 32'hFFFF_FEFE);
    expect_reg(R_DEC_CTRL, 32'h0, "DEC_CTRL unlisted bits");
    u_drv.reg_write(R_ENC_CTRL, 32'hFFFF_FEFE);
    expect_reg(R_ENC_CTRL, 32'h0, "ENC_CTRL unlisted bits");

    // Sizes: 1 to 15 are kept, 0 is ignored
    foreach (reset_table[i]) begin
      if (reset_table[i].offset inside {R_DEC_SIZE, R_ENC_SIZE, R_CPL_SIZE}) begin
        u_drv.reg_write(reset_table[i].offset, 32'h0000_000F);
        expect_reg(reset_table[i].offset, 32'hF, "size 15");
        u_drv.reg_write(reset_table[i].offset, 32'h0000_0000);
        expect_reg(reset_table[i].offset, 32'hF, "size 0 ignored");
        u_drv.reg_write(reset_table[i].offset, 32'h0000_0010);
        expect_reg(reset_table[i].offset, 32'hF, "size 16 ignored");
        u_drv.reg_write(reset_table[i].offset, 32'h0000_0003);
        expect_reg(reset_table[i].offset, 32'h3, "size 3");
      end
    end

    // Producer indexes of a disabled ring
    u_drv.reg_write(R_DEC_SIZE, 32'hF);
    u_drv.reg_write(R_DEC_PROD, 32'h0000_7FFF);
    expect_reg(R_DEC_PROD, 32'h7FFF, "DEC_PROD at size - 1");
    u_drv.reg_write(R_DEC_SIZE, 32'h2);
    expect_reg(R_DEC_PROD, 32'h0, "DEC_PROD after a size write");
    expect_reg(R_DEC_CONS, 32'h0, "DEC_CONS after a size write");
    expect_reg(R_STATUS, 32'h0, "STATUS idle");
    if (u_irq.level !== 1'b0) fail("irq set by register writes");
  endtask

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  task automatic test_reg_strobes();
    logic [31:0] model  [$];
    logic [31:0] data;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    int          pick;
    logic [31:0] merged;

    build_rw_fields();
    rw_fields.push_back('{R_DEC_SIZE, 32'h0000_000F});
    rw_fields.push_back('{R_ENC_SIZE, 32'h0000_000F});
    rw_fields.push_back('{R_CPL_SIZE, 32'h0000_000F});
    foreach (rw_fields[i]) begin
      u_axil.read_ok(rw_fields[i].offset, data);
      model.push_back(data);
    end

    for (int n = 0; n < 300; n++) begin
      pick = $urandom_range(rw_fields.size() - 1, 0);
      data = $urandom;
      strb = 4'($urandom);
      u_axil.write(rw_fields[pick].offset, data, strb, resp);
      if (resp !== RESP_OKAY) fail($sformatf("strobed write gave %s", resp_name(resp)));
      merged = merge(model[pick], data, strb) & rw_fields[pick].mask;
      if (rw_fields[pick].offset inside {R_DEC_SIZE, R_ENC_SIZE, R_CPL_SIZE} && merged == 0) begin
        merged = model[pick];
      end
      model[pick] = merged;
      if ($urandom_range(3, 0) == 0 || n == 299) begin
        foreach (rw_fields[i]) expect_reg(rw_fields[i].offset, model[i], "after strobed writes");
      end
    end

    // A doorbell takes only its strobed bytes
    u_drv.reg_write(R_DEC_SIZE, 32'hF);
    u_drv.reg_write(R_DEC_PROD, 32'h0000_1234);
    u_axil.write(R_DEC_PROD, 32'h0000_5678, 4'b0010, resp);
    expect_reg(R_DEC_PROD, 32'h0000_5634, "DEC_PROD byte 1 strobe");
    u_axil.write(R_DEC_PROD, 32'h0000_0012, 4'b0000, resp);
    expect_reg(R_DEC_PROD, 32'h0000_5634, "DEC_PROD no strobe");
    u_drv.reg_write(R_DEC_SIZE, 32'h1);
  endtask

  task automatic test_bad_db();
    logic [1:0] resp;

    u_drv.setup_ring(0, DEC_RING, 2);
    u_drv.setup_ring(1, ENC_RING, 2);
    u_drv.setup_completion(CPL_RING, 3);
    for (int r = 0; r < 2; r++) begin
      u_drv.reg_write(ring_reg(r, OFS_PROD), 32'h4);
      expect_reg(ring_reg(r, OFS_PROD), 32'h0, "producer index 4 in a ring of 4");
      expect_reg(ring_reg(r, OFS_CTRL), CTRL_BAD_DB, "BAD_DB after index 4");

      // BAD_DB clears by a write of 1 in byte 1 only
      u_axil.write(ring_reg(r, OFS_CTRL), CTRL_BAD_DB, 4'b1101, resp);
      expect_reg(ring_reg(r, OFS_CTRL), CTRL_BAD_DB, "BAD_DB without its strobe");
      u_drv.reg_write(ring_reg(r, OFS_CTRL), 32'h0);
      expect_reg(ring_reg(r, OFS_CTRL), CTRL_BAD_DB, "BAD_DB after writing 0");
      u_drv.reg_write(ring_reg(r, OFS_CTRL), CTRL_BAD_DB);
      expect_reg(ring_reg(r, OFS_CTRL), 32'h0, "BAD_DB cleared");

      u_drv.reg_write(ring_reg(r, OFS_PROD), 32'hFFFF);
      expect_reg(ring_reg(r, OFS_CTRL), CTRL_BAD_DB, "BAD_DB after index FFFF");
      u_drv.reg_write(ring_reg(r, OFS_CTRL), CTRL_BAD_DB | CTRL_ENABLE);
      expect_reg(ring_reg(r, OFS_CTRL), CTRL_ENABLE, "BAD_DB cleared, ENABLE kept");
    end

    // A bad index while jobs are queued changes nothing
    void'(post_bad(0, 32'hB0D0_0000));
    void'(post_bad(0, 32'hB0D0_0001));
    void'(post_bad(1, 32'hB0D0_0100));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    u_drv.reg_write(R_DEC_PROD, 32'h7);
    u_drv.reg_write(R_ENC_PROD, 32'h5);
    // ACTIVE follows the descriptor reads still in flight
    expect_field(R_DEC_CTRL, CTRL_ENABLE | CTRL_BAD_DB, ~CTRL_ACTIVE, "BAD_DB with ENABLE");
    expect_field(R_DEC_PROD, 32'h2, 32'hFFFF, "DEC_PROD kept");
    expect_field(R_ENC_PROD, 32'h1, 32'hFFFF, "ENC_PROD kept");
    u_drv.doorbell(0);
    finish_jobs();
  endtask

  task automatic test_cfg_locked();
    logic [31:0] value;

    // Descriptor ring registers while the ring is enabled
    start_rings(3, 3, 4);
    for (int r = 0; r < 2; r++) begin
      u_drv.reg_write(ring_reg(r, OFS_BASE_LO), 32'h3333_3300);
      u_drv.reg_write(ring_reg(r, OFS_BASE_HI), 32'h0000_0077);
      u_drv.reg_write(ring_reg(r, OFS_SIZE), 32'h5);
    end
    expect_reg(R_DEC_BASE_LO, DEC_RING[31:0], "DEC_BASE_LO while enabled");
    expect_reg(R_DEC_BASE_HI, 32'(DEC_RING[47:32]), "DEC_BASE_HI while enabled");
    expect_reg(R_DEC_SIZE, 32'h3, "DEC_SIZE while enabled");
    expect_reg(R_ENC_BASE_LO, ENC_RING[31:0], "ENC_BASE_LO while enabled");
    expect_reg(R_ENC_SIZE, 32'h3, "ENC_SIZE while enabled");

    // Completion ring registers while either ring is enabled
    u_drv.enable_ring(0, 1'b0);
    u_drv.reg_write(R_CPL_BASE_LO, 32'h4444_4400);
    u_drv.reg_write(R_CPL_SIZE, 32'h6);
    expect_reg(R_CPL_BASE_LO, CPL_RING[31:0], "CPL_BASE_LO with ENC enabled");
    expect_reg(R_CPL_SIZE, 32'h4, "CPL_SIZE with ENC enabled");

    // Accepted once the ring is disabled
    u_drv.reg_write(R_DEC_SIZE, 32'h5);
    expect_reg(R_DEC_SIZE, 32'h5, "DEC_SIZE after disable");
    u_drv.setup_ring(0, DEC_RING, 3);

    // Completion ring registers while a job is held
    u_mem.wr_latency_min = 600;
    u_mem.wr_latency_max = 600;
    u_drv.enable_ring(0, 1'b1);
    void'(post_bad(0, 32'hC0F6_0000));
    u_drv.doorbell(0);
    do u_axil.read_ok(R_DEC_CONS, value); while (value[15:0] != 1);
    u_drv.enable_ring(0, 1'b0);
    u_drv.enable_ring(1, 1'b0);
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY before the locked write");
    u_drv.reg_write(R_CPL_BASE_LO, 32'h4444_4400);
    u_drv.reg_write(R_CPL_SIZE, 32'h6);
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY after the locked write");
    expect_reg(R_CPL_BASE_LO, CPL_RING[31:0], "CPL_BASE_LO while busy");
    expect_reg(R_CPL_SIZE, 32'h4, "CPL_SIZE while busy");
    u_drv.setup_completion(CPL_RING, 4);
    u_drv.wait_records(1, JOB_TIMEOUT);
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;

    // An accepted write restarts the indexes and the phase
    expect_reg(R_CPL_PROD, 32'h1, "CPL_PROD after one record");
    u_drv.setup_completion(CPL_RING + 64'h1000, 2);
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD after CPL_SIZE write");
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS after CPL_SIZE write");
    expect_reg(R_DEC_PROD, 32'h1, "DEC_PROD kept");
    u_drv.setup_ring(0, DEC_RING, 3);
    expect_reg(R_DEC_PROD, 32'h0, "DEC_PROD after BASE write");
    expect_reg(R_DEC_CONS, 32'h0, "DEC_CONS after BASE write");
    u_mem.mem.fill(CPL_RING + 64'h1000, 4 * CPL_BYTES, 8'hFF);
    u_drv.enable_ring(0, 1'b1);
    for (int i = 0; i < 5; i++) void'(post_bad(0, 32'hC0F6_0010 + i));
    u_drv.doorbell(0);
    finish_jobs();
  endtask

  // ===========================================================================
  // Write rules of the register section
  // ===========================================================================
  task automatic expect_indexes(input int ring, input logic [31:0] prod, input logic [31:0] cons,
                                input string what);
    expect_reg(ring_reg(ring, OFS_PROD), prod, {what, ", PROD"});
    expect_reg(ring_reg(ring, OFS_CONS), cons, {what, ", CONS"});
  endtask

  task automatic expect_cpl_indexes(input logic [31:0] prod, input logic [31:0] cons,
                                    input string what);
    expect_reg(R_CPL_PROD, prod, {what, ", CPL_PROD"});
    expect_reg(R_CPL_CONS, cons, {what, ", CPL_CONS"});
  endtask

  task automatic write_none(input logic [11:0] offset);
    logic [1:0] resp;
    u_axil.write(offset, $urandom, 4'b0000, resp);
    if (resp !== RESP_OKAY)
      fail($sformatf("write without strobes to %03h gave %s", offset, resp_name(resp)));
  endtask

  task automatic test_reg_rules();
    logic [31:0] model  [$];
    logic [31:0] data;
    logic [31:0] merged;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    logic [ 1:0] low;
    int          pick;

    // Address bits 1:0
    u_axil.write(12'h08D, 32'h0000_5A00, 4'b0010, resp);
    if (resp !== RESP_OKAY) fail($sformatf("write at 08D gave %s", resp_name(resp)));
    expect_reg(R_COAL_TIMEOUT, 32'h0000_5A00, "COAL_TIMEOUT after byte 1 at 08D");
    u_axil.read(12'h001, data, resp);
    if (resp !== RESP_OKAY || data !== ID_VALUE) begin
      fail($sformatf("read at 001 gave %s, %08h", resp_name(resp), data));
    end
    build_rw_fields();
    foreach (rw_fields[i]) begin
      u_axil.read_ok(rw_fields[i].offset, data);
      model.push_back(data);
    end
    for (int n = 0; n < 120; n++) begin
      pick = $urandom_range(rw_fields.size() - 1, 0);
      data = $urandom;
      strb = 4'($urandom);
      low  = 2'($urandom_range(3, 1));
      u_axil.write(rw_fields[pick].offset | 12'(low), data, strb, resp);
      if (resp !== RESP_OKAY)
        fail($sformatf("write at offset bits %0d gave %s", low, resp_name(resp)));
      merged = merge(model[pick], data, strb) & rw_fields[pick].mask;
      model[pick] = merged;
      low = 2'($urandom);
      u_axil.read(rw_fields[pick].offset | 12'(low), data, resp);
      if (resp !== RESP_OKAY)
        fail($sformatf("read at offset bits %0d gave %s", low, resp_name(resp)));
      if (data !== merged) begin
        fail($sformatf(
             "read of %03h at offset bits %0d gave %08h, expected %08h",
             rw_fields[pick].offset,
             low,
             data,
             merged
             ));
      end
    end
    foreach (rw_fields[i]) u_drv.reg_write(rw_fields[i].offset, 32'h0);
    u_drv.reg_write(R_COAL_COUNT, 32'h1);

    // Producer index field 15:0 and its strobed bytes, on disabled rings of four
    for (int r = 0; r < 2; r++) begin
      u_drv.setup_ring(r, r == 0 ? DEC_RING : ENC_RING, 2);
      u_axil.write(ring_reg(r, OFS_PROD), 32'hFFFF_0001, 4'hF, resp);
      expect_reg(ring_reg(r, OFS_PROD), 32'h1, "producer index 1 with bits 31:16 set");
      expect_reg(ring_reg(r, OFS_CTRL), 32'h0, "no BAD_DB for bits 31:16");
      u_axil.write(ring_reg(r, OFS_PROD), 32'h0000_0402, 4'b0001, resp);
      expect_reg(ring_reg(r, OFS_PROD), 32'h2, "producer index 2 from byte 0 only");
      expect_reg(ring_reg(r, OFS_CTRL), 32'h0, "no BAD_DB for an unstrobed byte");
      u_axil.write(ring_reg(r, OFS_PROD), 32'h0000_0300, 4'b0010, resp);
      expect_reg(ring_reg(r, OFS_PROD), 32'h2, "producer index 302 ignored");
      expect_reg(ring_reg(r, OFS_CTRL), CTRL_BAD_DB, "BAD_DB for a strobed byte 1");
      u_drv.reg_write(ring_reg(r, OFS_CTRL), CTRL_BAD_DB);

      // A write without strobes still restarts the indexes
      write_none(ring_reg(r, OFS_BASE_LO));
      expect_indexes(r, 32'h0, 32'h0, "BASE_LO written without strobes");
      expect_reg(ring_reg(r, OFS_BASE_LO), r == 0 ? DEC_RING[31:0] : ENC_RING[31:0],
                 "BASE_LO kept by a write without strobes");
      u_axil.write(ring_reg(r, OFS_PROD), 32'h3, 4'hF, resp);
      write_none(ring_reg(r, OFS_SIZE));
      expect_indexes(r, 32'h0, 32'h0, "SIZE written without strobes");
      expect_reg(ring_reg(r, OFS_SIZE), 32'h2, "SIZE kept by a write without strobes");
      u_drv.setup_ring(r, r == 0 ? DEC_RING : ENC_RING, 2);
    end

    // Three jobs on each ring leave every index at 3 and the completion ring at 6
    u_drv.setup_completion(CPL_RING, 3);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << 3, 8'h00);
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
    for (int i = 0; i < 3; i++) begin
      void'(post_plain(0, 32'hC0A0_0000 + i));
      void'(post_plain(1, 32'hC0A0_0100 + i));
    end
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    finish_jobs();

    // Only its own ENABLE locks a descriptor ring
    u_drv.enable_ring(0, 1'b0);
    wait_ctrl_idle(0, JOB_TIMEOUT);
    u_drv.reg_write(R_ENC_BASE_LO, 32'h3333_3300);
    u_drv.reg_write(R_ENC_BASE_HI, 32'h0000_0077);
    u_drv.reg_write(R_ENC_SIZE, 32'h5);
    expect_reg(R_ENC_BASE_LO, ENC_RING[31:0], "ENC_BASE_LO while enabled");
    expect_reg(R_ENC_BASE_HI, 32'(ENC_RING[47:32]), "ENC_BASE_HI while enabled");
    expect_reg(R_ENC_SIZE, 32'h2, "ENC_SIZE while enabled");
    expect_indexes(1, 32'h3, 32'h3, "ignored ENC ring writes");
    u_drv.reg_write(R_CPL_BASE_LO, 32'h4444_4400);
    u_drv.reg_write(R_CPL_BASE_HI, 32'h0000_0099);
    u_drv.reg_write(R_CPL_SIZE, 32'h6);
    expect_reg(R_CPL_BASE_LO, CPL_RING[31:0], "CPL_BASE_LO with ENC enabled");
    expect_reg(R_CPL_BASE_HI, 32'(CPL_RING[47:32]), "CPL_BASE_HI with ENC enabled");
    expect_reg(R_CPL_SIZE, 32'h3, "CPL_SIZE with ENC enabled");
    expect_cpl_indexes(32'h6, 32'h6, "ignored completion ring writes");
    write_none(R_DEC_BASE_HI);
    expect_indexes(0, 32'h0, 32'h0, "DEC_BASE_HI written without strobes, ENC enabled");
    expect_reg(R_DEC_BASE_HI, 32'(DEC_RING[47:32]), "DEC_BASE_HI kept by a write without strobes");
    u_drv.setup_ring(0, DEC_RING, 2);

    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b0);
    wait_ctrl_idle(1, JOB_TIMEOUT);
    u_drv.reg_write(R_DEC_BASE_HI, 32'h0000_0077);
    expect_reg(R_DEC_BASE_HI, 32'(DEC_RING[47:32]), "DEC_BASE_HI while enabled");
    write_none(R_ENC_SIZE);
    expect_indexes(1, 32'h0, 32'h0, "ENC_SIZE written without strobes, DEC enabled");
    u_drv.reg_write(R_ENC_BASE_HI, 32'h0000_0071);
    expect_reg(R_ENC_BASE_HI, 32'h71, "ENC_BASE_HI with DEC enabled");
    u_drv.setup_ring(1, ENC_RING, 2);
    write_none(R_CPL_SIZE);
    u_drv.reg_write(R_CPL_BASE_HI, 32'h0000_0099);
    expect_reg(R_CPL_BASE_HI, 32'(CPL_RING[47:32]), "CPL_BASE_HI with DEC enabled");
    expect_cpl_indexes(32'h6, 32'h6, "completion ring writes with DEC enabled");

    // Completion ring writes without strobes once both rings are disabled
    u_drv.enable_ring(0, 1'b0);
    wait_ctrl_idle(0, JOB_TIMEOUT);
    wait_not_busy(JOB_TIMEOUT);
    write_none(R_CPL_BASE_HI);
    expect_cpl_indexes(32'h0, 32'h0, "CPL_BASE_HI written without strobes");
    expect_reg(R_CPL_BASE_HI, 32'(CPL_RING[47:32]), "CPL_BASE_HI kept by a write without strobes");
    u_drv.setup_completion(CPL_RING, 3);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << 3, 8'h00);

    // Both rings still run from slot 0
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
    for (int i = 0; i < 3; i++) begin
      void'(post_plain(0, 32'hC0A0_0010 + i));
      void'(post_plain(1, 32'hC0A0_0110 + i));
    end
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    finish_jobs();
  endtask

  // ===========================================================================
  // Descriptor checks
  // ===========================================================================
  typedef struct packed {
    desc_t      desc;
    logic       ring;
    logic [7:0] status;
    logic [7:0] detail;
    logic       reserved;
  } check_case_t;

  check_case_t check_cases[$];

  function automatic void add_check(input desc_t d, input int ring, input int unsigned status,
                                    input int unsigned detail, input bit reserved = 1'b0);
    check_case_t c;
    c.desc     = d;
    c.ring     = 1'(ring);
    c.status   = 8'(status);
    c.detail   = 8'(detail);
    c.reserved = reserved;
    check_cases.push_back(c);
  endfunction

  function automatic void build_check_cases();
    desc_t base = desc_decode_k40(0, 64'h1000, 64'h2000);
    desc_t d;
    desc_t e;

    // 1 OP
    d = base;
    d.op = 4'd3;
    add_check(d, 0, ST_BAD_FIELD, 1);
    d = base;
    d.op = 4'd2;
    add_check(d, 0, ST_BAD_FIELD, 1);
    d = base;
    d.op = 4'd0;
    add_check(d, 0, ST_BAD_FIELD, 1);
    d = base;
    d.op = 4'd3;
    d.k = 13'd44;
    add_check(d, 0, ST_BAD_FIELD, 1);

    // 2 K
    d   = base;
    d.k = 13'd44;
    add_check(d, 0, ST_BAD_FIELD, 2);
    d   = base;
    d.k = 13'd32;
    add_check(d, 0, ST_BAD_FIELD, 2);
    d   = base;
    d.k = 13'd6152;
    add_check(d, 0, ST_BAD_FIELD, 2);
    d   = base;
    d.k = 13'd0;
    add_check(d, 0, ST_BAD_FIELD, 2);
    d = base;
    d.k = 13'd44;
    d.memory = 2'd1;
    add_check(d, 0, ST_BAD_FIELD, 2);

    // 3 WINDOWS
    d = base;
    d.windows = 4'd3;
    add_check(d, 0, ST_BAD_FIELD, 3);
    d = base;
    d.windows = 4'd8;
    add_check(d, 0, ST_BAD_FIELD, 3);
    d = base;
    d.windows = 4'd9;
    add_check(d, 0, ST_BAD_FIELD, 3);
    d = base;
    d.windows = 4'd3;
    d.poly_ff = 4'd0;
    add_check(d, 0, ST_BAD_FIELD, 3);

    // 4 MEMORY
    d = base;
    d.memory = 2'd1;
    add_check(d, 0, ST_BAD_FIELD, 4);
    d = base;
    d.memory = 2'd0;
    add_check(d, 0, ST_BAD_FIELD, 4);

    // 5 POLY_FB
    d = base;
    d.poly_fb = 4'b0011;
    add_check(d, 0, ST_BAD_FIELD, 5);
    d = base;
    d.poly_fb = 4'b1010;
    add_check(d, 0, ST_BAD_FIELD, 5);
    d = base;
    d.memory = 2'd2;
    d.poly_fb = 4'b1101;
    d.poly_ff = 4'b0101;
    add_check(d, 0, ST_BAD_FIELD, 5);

    // 6 POLY_FF
    d = base;
    d.poly_ff = 4'd0;
    add_check(d, 0, ST_BAD_FIELD, 6);
    d = base;
    d.memory = 2'd2;
    d.poly_fb = 4'b0111;
    d.poly_ff = 4'b1101;
    add_check(d, 0, ST_BAD_FIELD, 6);

    // 7 ILV_MODE
    if (!TABLE_EN) begin
      d = base;
      d.ilv_table = 1'b1;
      d.table_addr = 64'h3000;
      add_check(d, 0, ST_UNSUPPORTED, 7);
      d.f1 = 13'd4;
      add_check(d, 0, ST_UNSUPPORTED, 7);
    end

    // 8 QPP
    d = base;
    d.f1 = 13'd4;
    add_check(d, 0, ST_BAD_FIELD, 8);
    d = base;
    d.f1 = 13'd40;
    add_check(d, 0, ST_BAD_FIELD, 8);
    d = base;
    d.f2 = 13'd7;
    add_check(d, 0, ST_BAD_FIELD, 8);
    d = base;
    d.f2 = 13'd40;
    add_check(d, 0, ST_BAD_FIELD, 8);
    d = base;
    d.f2 = 13'd5;
    add_check(d, 0, ST_BAD_FIELD, 8);

    // 9 E
    d   = base;
    d.e = 16'd42;
    add_check(d, 0, ST_BAD_FIELD, 9);
    d   = base;
    d.e = 16'd201;
    add_check(d, 0, ST_BAD_FIELD, 9);
    d = base;
    d.e = 16'd0;
    d.half_limit = 6'd0;
    add_check(d, 0, ST_BAD_FIELD, 9);

    // 10 K0
    d = base;
    d.k0 = 15'd132;
    add_check(d, 0, ST_BAD_FIELD, 10);
    d = base;
    d.memory = 2'd2;
    d.poly_fb = 4'b0111;
    d.poly_ff = 4'b0101;
    d.k0 = 15'd128;
    add_check(d, 0, ST_BAD_FIELD, 10);

    // 11 MASK
    d = base;
    d.punct_period = 6'd0;
    add_check(d, 0, ST_BAD_FIELD, 11);
    d = base;
    d.punct_period = 6'd33;
    add_check(d, 0, ST_BAD_FIELD, 11);
    d = base;
    d.punct_mask = 32'h0;
    add_check(d, 0, ST_BAD_FIELD, 11);
    d = base;
    d.punct_mask = 32'h0000_0100;
    d.punct_period = 6'd8;
    add_check(d, 0, ST_BAD_FIELD, 11);

    // 12 HARQ_MODE
    d = base;
    d.harq_mode = 2'd3;
    d.harq_addr = 64'h4000;
    add_check(d, 0, ST_BAD_FIELD, 12);
    if (!HARQ_EN) begin
      d = base;
      d.harq_mode = 2'd1;
      d.harq_addr = 64'h4000;
      add_check(d, 0, ST_UNSUPPORTED, 12);
      d = base;
      d.harq_mode = 2'd2;
      d.harq_addr = 64'h4000;
      add_check(d, 0, ST_UNSUPPORTED, 12);
      d.harq_addr[50] = 1'b1;
      add_check(d, 0, ST_UNSUPPORTED, 12);
    end

    // 13 SOFT_OUT
    if (!SOFT_OUT_EN) begin
      d = base;
      d.soft_out = 1'b1;
      d.soft_addr = 64'h5000;
      add_check(d, 0, ST_UNSUPPORTED, 13);
      d.soft_addr[60] = 1'b1;
      add_check(d, 0, ST_UNSUPPORTED, 13);
    end

    // 14 IN_SHIFT
    d = base;
    d.in_shift = 3'b100;
    add_check(d, 0, ST_BAD_FIELD, 14);

    // 15 HALF_LIMIT
    d = base;
    d.half_limit = 6'd0;
    add_check(d, 0, ST_BAD_FIELD, 15);
    d = base;
    d.half_limit = 6'd33;
    add_check(d, 0, ST_BAD_FIELD, 15);
    d = base;
    d.half_limit = 6'd63;
    add_check(d, 0, ST_BAD_FIELD, 15);

    // 16 MIN_HALF
    d = base;
    d.half_limit = 6'd4;
    d.min_half = 6'd5;
    add_check(d, 0, ST_BAD_FIELD, 16);

    // 17 CRC
    d = base;
    d.crc_len = 5'd25;
    add_check(d, 0, ST_BAD_FIELD, 17);
    d = base;
    d.crc_len = 5'd31;
    add_check(d, 0, ST_BAD_FIELD, 17);
    d = base;
    d.crc_len = 5'd8;
    d.crc_poly = 24'h000107;
    add_check(d, 0, ST_BAD_FIELD, 17);

    // 18 SCALE
    d = base;
    d.scale[31] = 8'd17;
    add_check(d, 0, ST_BAD_FIELD, 18);
    d = base;
    d.scale[0] = 8'h80;
    add_check(d, 0, ST_BAD_FIELD, 18);

    // 19 ADDR
    d = base;
    d.in_addr[48] = 1'b1;
    add_check(d, 0, ST_BAD_FIELD, 19);
    d = base;
    d.out_addr[63] = 1'b1;
    add_check(d, 0, ST_BAD_FIELD, 19);
    if (HARQ_EN) begin
      d = base;
      d.harq_mode = 2'd1;
      d.harq_addr = 64'h0001_0000_0000_0000;
      add_check(d, 0, ST_BAD_FIELD, 19);
    end
    if (SOFT_OUT_EN) begin
      d = base;
      d.soft_out = 1'b1;
      d.soft_addr = 64'h8000_0000_0000_0000;
      add_check(d, 0, ST_BAD_FIELD, 19);
    end
    if (TABLE_EN) begin
      d = base;
      d.ilv_table = 1'b1;
      d.table_addr = 64'h0010_0000_0000_0000;
      add_check(d, 0, ST_BAD_FIELD, 19);
    end

    // Reserved descriptor bits are ignored
    d   = base;
    d.k = 13'd44;
    add_check(d, 0, ST_BAD_FIELD, 2, 1'b1);
    d = base;
    d.k = 13'd40;
    d.windows = 4'd8;
    add_check(d, 0, ST_BAD_FIELD, 3, 1'b1);

    // Encode ring
    e = base;
    e.op = 4'(OP_ENCODE);
    e.e = 16'd132;
    if (!ENCODER_EN) begin
      d = e;
      add_check(d, 1, ST_UNSUPPORTED, 1);
      d   = e;
      d.k = 13'd44;
      add_check(d, 1, ST_UNSUPPORTED, 1);
    end else begin
      d = e;
      d.op = 4'd1;
      add_check(d, 1, ST_BAD_FIELD, 1);
      d   = e;
      d.k = 13'd44;
      add_check(d, 1, ST_BAD_FIELD, 2);
      d = e;
      d.half_limit = 6'd0;
      d.windows = 4'd3;
      d.memory = 2'd0;
      add_check(d, 1, ST_BAD_FIELD, 4);
      d = e;
      d.crc_len = 5'd30;
      d.scale[3] = 8'd99;
      d.f2 = 13'd7;
      add_check(d, 1, ST_BAD_FIELD, 8);
      d = e;
      d.in_shift = 3'b100;
      d.e = 16'd250;
      add_check(d, 1, ST_BAD_FIELD, 9);
      d = e;
      d.k0 = 15'd200;
      add_check(d, 1, ST_BAD_FIELD, 10);
      d = e;
      d.punct_period = 6'd40;
      add_check(d, 1, ST_BAD_FIELD, 11);
      d = e;
      d.out_addr[55] = 1'b1;
      add_check(d, 1, ST_BAD_FIELD, 19);
      if (!TABLE_EN) begin
        d = e;
        d.ilv_table = 1'b1;
        add_check(d, 1, ST_UNSUPPORTED, 7);
      end
    end
  endfunction

  task automatic test_param_checks();
    desc_bits_t  bits;
    int unsigned index;
    int unsigned count = 0;

    build_check_cases();
    start_rings(7, 7, 8);
    foreach (check_cases[i]) begin
      check_cases[i].desc.tag = 32'hC4EC_0000 + i;
      bits = desc_pack(check_cases[i].desc);

      if (check_cases[i].reserved) begin
        bits[8*'h04+4+:4]  = 4'hF;
        bits[8*'h04+21+:3] = 3'h7;
        bits[8*'h04+30]    = 1'b1;
        bits[8*'h08+13+:3] = 3'h7;
        bits[8*'h18+6+:2]  = 2'h3;
        bits[8*'h1C+24+:8] = 8'hFF;
        bits[8*'h48+:8*24] = '1;
      end
      index = u_drv.next_index(int'(check_cases[i].ring));
      void'(u_drv.post(
          int'(check_cases[i].ring),
          bits,
          record_error(
              check_cases[i].desc.tag,
              int'(check_cases[i].ring),
              index,
              check_cases[i].status,
              check_cases[i].detail,
              0)
      ));
      count++;
      if (count % 16 == 0 || i == check_cases.size() - 1) begin
        u_drv.doorbell(0);
        u_drv.doorbell(1);
      end
    end
    note($sformatf("%0d descriptors with failing fields", count));
    finish_jobs();
  endtask

  // ===========================================================================
  // Zero-data jobs
  // ===========================================================================
  task automatic test_dec_zero();
    desc_t d;

    start_rings(5, 5, 5);

    // Iteration control
    d = desc_decode_k40(32'hD0_0001, 0, 0);
    void'(post_zero(0, d));
    d = desc_decode_k40(32'hD0_0002, 0, 0);
    d.windows    = 4'd0;
    d.half_limit = 6'd16;
    void'(post_zero(0, d));
    d = desc_decode_k40(32'hD0_0003, 0, 0);
    d.stab_en    = 1'b1;
    d.min_half   = 6'd3;
    d.half_limit = 6'd10;
    void'(post_zero(0, d));
    d = desc_decode_k40(32'hD0_0004, 0, 0);
    d.crc_len    = 5'd8;
    d.crc_poly   = 24'h07;
    d.half_limit = 6'd10;
    d.windows    = 4'd2;
    void'(post_zero(0, d));
    d = desc_decode_k40(32'hD0_0005, 0, 0);
    d.crc_len    = 5'd24;
    d.crc_poly   = 24'h864CFB;
    d.stab_en    = 1'b1;
    d.min_half   = 6'd5;
    d.half_limit = 6'd7;
    void'(post_zero(0, d));
    d = desc_decode_k40(32'hD0_0006, 0, 0);
    d.crc_len    = 5'd16;
    d.crc_poly   = 24'h1021;
    d.min_half   = 6'd2;
    d.half_limit = 6'd2;
    d.in_shift   = 3'd3;
    d.dec_shift  = 2'd3;
    void'(post_zero(0, d));
    u_drv.doorbell(0);

    // Other sizes and codes
    d            = desc_decode_k40(32'hD0_0007, 0, 0);
    d.k          = 13'd1000;
    d.windows    = 4'd0;
    d.memory     = 2'd2;
    d.poly_fb    = 4'b0111;
    d.poly_ff    = 4'b0101;
    d.e          = 16'd3000;
    d.k0         = 15'd1234;
    d.half_limit = 6'd4;
    void'(post_zero(0, d));
    d              = desc_decode_long(32'hD0_0008, 2);
    d.k0           = 15'd17000;
    d.punct_mask   = 32'h0000_0005;
    d.punct_period = 6'd3;
    void'(post_zero(0, d));
    u_drv.doorbell(0);

    // Build options
    d = desc_decode_k40(32'hD0_0009, 0, 0);
    d.soft_out = 1'b1;
    post_option_job(d);
    d = desc_decode_k40(32'hD0_000A, 0, 0);
    d.harq_mode = 2'd1;
    post_option_job(d);
    d = desc_decode_k40(32'hD0_000B, 0, 0);
    d.harq_mode = 2'd2;
    post_option_job(d);
    d = desc_decode_k40(32'hD0_000C, 0, 0);
    d.ilv_table = 1'b1;
    d.half_limit = 6'd3;
    post_option_job(d);
    u_drv.doorbell(0);

    // Encoder
    d = desc_encode_k40(32'hE0_0001);
    if (ENCODER_EN) begin
      void'(post_zero(1, d));
    end else begin
      void'(u_drv.post(1, desc_pack(d),
                       record_error(d.tag, 1, u_drv.next_index(1), ST_UNSUPPORTED, 1, 0)));
    end
    u_drv.doorbell(1);
    finish_jobs();
  endtask

  // Jobs that need a build option complete with UNSUPPORTED when it is left out
  task automatic post_option_job(input desc_t d);
    int unsigned field;
    if (decode_only_unsupported(d)) begin
      field = d.ilv_table ? 7 : (d.harq_mode != 0 ? 12 : 13);
      d.in_addr = pool.alloc(int'(d.e));
      d.out_addr = pool.alloc_checked(int'(d.k) / 8, STALE_FILL, STALE_FILL);
      void'(u_drv.post(
          0, desc_pack(d), record_error(d.tag, 0, u_drv.next_index(0), ST_UNSUPPORTED, field, 0)
      ));
    end else begin
      void'(post_zero(0, d));
    end
  endtask

  // ===========================================================================
  // Job errors
  // ===========================================================================
  task automatic post_error_job(input desc_t d, input int ring, input bit write,
                                input longint unsigned low, input int unsigned bytes,
                                input logic [1:0] resp, input int unsigned xfer,
                                input int unsigned harq_state);
    int unsigned index = u_drv.next_index(ring);
    u_mem.mem.add_error_range(write, low, low + longint'(bytes), resp);
    void'(u_drv.post(
        ring,
        desc_pack(
            d
        ),
        record_error(
            d.tag, ring, index, ST_DMA_ERR, xfer_detail(xfer, resp), harq_state)
    ));
  endtask

  task automatic test_job_errors();
    desc_t d;

    start_rings(5, 5, 5);

    // Input read and hard-decision write
    d = desc_decode_k40(32'hE4_0001, 0, 0);
    pool.attach_zero(d, 1'b0);
    post_error_job(d, 0, 1'b0, d.in_addr + 64, 1, RESP_SLVERR, XFER_INPUT, 0);
    void'(post_plain(0, 32'hE4_0002));
    d = desc_decode_k40(32'hE4_0003, 0, 0);
    pool.attach_zero(d, 1'b0);
    post_error_job(d, 0, 1'b1, d.out_addr, 5, RESP_DECERR, XFER_HARD, 0);
    void'(post_plain(0, 32'hE4_0004));
    u_drv.doorbell(0);

    // A long job ahead of a short job whose HARQ write-back fails
    if (HARQ_EN) begin
      d = desc_decode_long(32'hE4_0010, 4);
      void'(post_zero(0, d));
      d = desc_decode_k40(32'hE4_0011, 0, 0);
      d.harq_mode = 2'd1;
      pool.attach_zero(d, 1'b0);
      post_error_job(d, 0, 1'b1, d.harq_addr + 100, 1, RESP_SLVERR, XFER_HARQ_WR, 2);
      for (int i = 0; i < 3; i++) void'(post_plain(0, 32'hE4_0012 + i));
      u_drv.doorbell(0);

      // Combining leaves the buffer unchanged when a read fails
      d = desc_decode_k40(32'hE4_0020, 0, 0);
      d.harq_mode = 2'd2;
      pool.attach_zero(d, 1'b0);
      d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      post_error_job(d, 0, 1'b0, d.in_addr, 1, RESP_DECERR, XFER_INPUT, 0);
      d = desc_decode_k40(32'hE4_0021, 0, 0);
      d.harq_mode = 2'd2;
      pool.attach_zero(d, 1'b0);
      d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      post_error_job(d, 0, 1'b0, d.harq_addr + 131, 1, RESP_SLVERR, XFER_HARQ_RD, 0);
      u_drv.doorbell(0);
    end

    // Table read and a table that is not a permutation
    if (TABLE_EN) begin
      d = desc_decode_k40(32'hE4_0030, 0, 0);
      d.ilv_table = 1'b1;
      pool.attach_zero(d, 1'b0);
      post_error_job(d, 0, 1'b0, d.table_addr + 79, 1, RESP_SLVERR, XFER_TABLE, 0);
      d = desc_decode_k40(32'hE4_0031, 0, 0);
      d.ilv_table = 1'b1;
      d.harq_mode = HARQ_EN ? 2'd2 : 2'd0;
      pool.attach_zero(d, 1'b0);
      if (HARQ_EN) d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      u_mem.mem.write_byte(d.table_addr + 2 * 17, 8'd5);
      void'(u_drv.post(
          0,
          desc_pack(
              d
          ),
          record_error(
              d.tag, 0, u_drv.next_index(0), ST_BAD_TABLE, 0, 0
          ),
          ~DETAIL_BITS
      ));
      d = desc_decode_k40(32'hE4_0032, 0, 0);
      d.ilv_table = 1'b1;
      pool.attach_zero(d, 1'b0);
      u_mem.mem.write_byte(d.table_addr + 2 * 39, 8'd40);
      void'(u_drv.post(
          0,
          desc_pack(
              d
          ),
          record_error(
              d.tag, 0, u_drv.next_index(0), ST_BAD_TABLE, 0, 0
          ),
          ~DETAIL_BITS
      ));
      void'(post_plain(0, 32'hE4_0033));
      u_drv.doorbell(0);
    end

    // Soft-output write
    if (SOFT_OUT_EN) begin
      d = desc_decode_k40(32'hE4_0040, 0, 0);
      d.soft_out = 1'b1;
      pool.attach_zero(d, 1'b0);
      post_error_job(d, 0, 1'b1, d.soft_addr + 39, 1, RESP_SLVERR, XFER_SOFT, 0);
      void'(post_plain(0, 32'hE4_0041));
      u_drv.doorbell(0);
    end

    // Encoder input and output
    if (ENCODER_EN) begin
      d = desc_encode_k40(32'hE4_0050);
      pool.attach_zero(d, 1'b0);
      post_error_job(d, 1, 1'b0, d.in_addr, 5, RESP_SLVERR, XFER_ENC_IN, 0);
      d = desc_encode_k40(32'hE4_0051);
      pool.attach_zero(d, 1'b0);
      post_error_job(d, 1, 1'b1, d.out_addr + 16, 1, RESP_DECERR, XFER_ENC_OUT, 0);
      void'(post_plain(1, 32'hE4_0052));
      u_drv.doorbell(1);
    end
    finish_jobs();
  endtask

  task automatic test_fetch_err();
    start_rings(3, 3, 4);

    // Slots 1 and 2 of the decode ring and slot 0 of the encode ring fail
    u_mem.mem.add_error_range(1'b0, DEC_RING + DESC_BYTES + 64, DEC_RING + 2 * DESC_BYTES + 6,
                              RESP_SLVERR);
    u_mem.mem.add_error_range(1'b0, ENC_RING + 127, ENC_RING + 128, RESP_DECERR);
    void'(post_plain(0, 32'hFE_0000));
    for (int i = 1; i < 3; i++) begin
      u_mem.mem.write_desc(u_drv.slot_address(0, i), desc_pack(
                           desc_decode_k40(32'hFE_0000 + i, 0, 0)));
      void'(u_drv.post_expected(
          0, record_error(0, 0, i, ST_FETCH_ERR, xfer_detail(XFER_DESC, RESP_SLVERR), 0)
      ));
      u_drv.ring_written[0]++;
    end
    void'(post_plain(0, 32'hFE_0003));
    void'(post_bad(0, 32'hFE_0004));
    u_drv.doorbell(0);

    u_mem.mem.write_desc(ENC_RING, desc_pack(desc_encode_k40(32'hFE_0100)));
    void'(u_drv.post_expected(
        1, record_error(0, 1, 0, ST_FETCH_ERR, xfer_detail(XFER_DESC, RESP_DECERR), 0)
    ));
    u_drv.ring_written[1]++;
    void'(post_bad(1, 32'hFE_0101));
    u_drv.doorbell(1);
    finish_jobs();
  endtask

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  task automatic set_coalescing(input int unsigned count, input int unsigned timeout,
                                input logic [31:0] mask);
    u_drv.reg_write(R_COAL_COUNT, 32'(count));
    u_drv.reg_write(R_COAL_TIMEOUT, 32'(timeout));
    u_drv.reg_write(R_IRQ_MASK, mask);
  endtask

  // Checks that irq rises exactly the given cycles after a reference cycle.
  // The edge after the rise is waited for, so the monitor has logged it.
  task automatic expect_irq_at(input longint unsigned reference, input int unsigned latency,
                               input int unsigned timeout, input string what);
    u_irq.wait_level(1'b1, timeout, what);
    @(posedge clk);
    if (u_irq.last_rise != reference + latency) begin
      fail($sformatf(
           "%s: irq rose %0d cycles after cycle %0d, expected %0d",
           what,
           longint'(u_irq.last_rise) - longint'(reference),
           reference,
           latency
           ));
    end
  endtask

  task automatic test_irq_count();
    longint unsigned written;
    u_drv.auto_ack = 1'b0;
    start_rings(4, 4, 4);
    set_coalescing(3, 0, IRQ_COUNT);

    // Two records stay under the count
    void'(post_plain(0, 32'h1C_0000));
    void'(post_plain(0, 32'h1C_0001));
    u_drv.doorbell(0);
    u_drv.wait_prod(2, JOB_TIMEOUT);
    idle(100);
    expect_field(R_IRQ_STATUS, 32'h0, IRQ_COUNT | IRQ_TIMER, "two records, count 3");
    if (u_irq.level !== 1'b0) fail("irq with two records and a count of 3");

    // The third reaches it
    void'(post_plain(0, 32'h1C_0002));
    u_drv.doorbell(0);
    wait_cpl_writes(3, JOB_TIMEOUT);
    written = u_mem.last_b_cycle[WID_CPL];
    expect_irq_at(written, IRQ_AFTER_RESPONSE, 64, "count reached");
    u_irq.hold(1'b1, "COUNT set while P >= COAL_COUNT");

    // Clearing while the condition holds has no effect
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT);
    expect_field(R_IRQ_STATUS, IRQ_COUNT, IRQ_COUNT, "COUNT cleared while P = 3");
    idle(50);

    // Acknowledging records leaves the bit set until it is cleared
    u_drv.wait_records(3, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    idle(20);
    expect_field(R_IRQ_STATUS, IRQ_COUNT, IRQ_COUNT, "COUNT after CPL_CONS");
    u_irq.release_hold();
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT);
    u_irq.wait_level(1'b0, IRQ_SLACK, "COUNT cleared after acknowledge");
    expect_field(R_IRQ_STATUS, 32'h0, IRQ_COUNT, "COUNT cleared");

    // The mask gates irq but not the status bit
    u_drv.reg_write(R_IRQ_MASK, 32'h0);
    for (int i = 0; i < 3; i++) void'(post_plain(0, 32'h1C_0010 + i));
    u_drv.doorbell(0);
    u_drv.wait_prod(6, JOB_TIMEOUT);
    idle(20);
    expect_field(R_IRQ_STATUS, IRQ_COUNT, IRQ_COUNT, "COUNT while masked");
    u_irq.expect_steady(1'b0, 50, "COUNT masked");
    u_drv.reg_write(R_IRQ_MASK, IRQ_COUNT);
    expect_irq_at(u_axil.accept_cycle, IRQ_AFTER_MASK, 64, "mask set");

    // A count of zero disables the cause
    u_drv.wait_records(6, JOB_TIMEOUT);
    u_drv.reg_write(R_COAL_COUNT, 32'h0);
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT);
    u_irq.wait_level(1'b0, IRQ_SLACK, "COUNT cleared with count 0");
    for (int i = 0; i < 4; i++) void'(post_plain(0, 32'h1C_0020 + i));
    u_drv.doorbell(0);
    u_drv.wait_prod(10, JOB_TIMEOUT);
    idle(50);
    expect_field(R_IRQ_STATUS, 32'h0, IRQ_COUNT, "COUNT with COAL_COUNT 0");
    if (u_irq.level !== 1'b0) fail("irq with COAL_COUNT 0");
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  task automatic test_irq_timer();
    localparam int unsigned TIMEOUT = 300;
    longint unsigned written;
    longint unsigned acked;

    u_drv.auto_ack = 1'b0;
    start_rings(4, 4, 4);
    set_coalescing(0, TIMEOUT, IRQ_TIMER);

    // The oldest record ages past the timeout
    void'(post_plain(0, 32'h71_0000));
    u_drv.doorbell(0);
    wait_cpl_writes(1, JOB_TIMEOUT);
    written = u_mem.last_b_cycle[WID_CPL];
    expect_irq_at(written, TIMEOUT + IRQ_AFTER_RESPONSE, 2 * TIMEOUT, "timer expiry");

    // A second record does not restart the age
    void'(post_plain(0, 32'h71_0001));
    u_drv.doorbell(0);
    u_drv.wait_prod(2, JOB_TIMEOUT);
    u_drv.reg_write(R_IRQ_STATUS, IRQ_TIMER);
    expect_field(R_IRQ_STATUS, IRQ_TIMER, IRQ_TIMER, "TIMER cleared while the age holds");
    if (u_irq.level !== 1'b1) fail("irq dropped while the timer condition holds");

    // A CPL_CONS write restarts the age of what is left
    u_drv.wait_records(1, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    acked = u_axil.accept_cycle;
    u_drv.reg_write(R_IRQ_STATUS, IRQ_TIMER);
    u_irq.wait_level(1'b0, IRQ_SLACK, "TIMER cleared after CPL_CONS");
    expect_irq_at(acked, TIMEOUT + IRQ_AFTER_ACK, 2 * TIMEOUT, "timer expiry after CPL_CONS");

    // Nothing pending, nothing ages
    u_drv.wait_records(2, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    u_drv.reg_write(R_IRQ_STATUS, IRQ_TIMER);
    u_irq.wait_level(1'b0, IRQ_SLACK, "TIMER cleared with nothing pending");
    u_irq.expect_steady(1'b0, 2 * TIMEOUT, "no records pending");
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  task automatic test_irq_error();
    longint unsigned written;

    u_drv.auto_ack = 1'b0;
    start_rings(4, 4, 4);
    set_coalescing(0, 0, IRQ_ERROR);

    // OK records do not interrupt
    void'(post_plain(0, 32'hE7_0000));
    u_drv.doorbell(0);
    u_drv.wait_prod(1, JOB_TIMEOUT);
    u_irq.expect_steady(1'b0, 100, "OK record");

    // An error record interrupts at once and stays pending
    void'(post_bad(0, 32'hE7_0001));
    void'(post_plain(0, 32'hE7_0002));
    u_drv.doorbell(0);
    wait_cpl_writes(2, JOB_TIMEOUT);
    written = u_mem.last_b_cycle[WID_CPL];
    expect_irq_at(written, IRQ_AFTER_RESPONSE, 64, "error record");
    u_drv.wait_prod(3, JOB_TIMEOUT);
    u_drv.wait_records(3, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'h1);
    u_drv.reg_write(R_IRQ_STATUS, IRQ_ERROR);
    expect_field(R_IRQ_STATUS, IRQ_ERROR, IRQ_ERROR, "ERROR with the error record pending");
    if (u_irq.level !== 1'b1) fail("irq dropped with the error record pending");

    // Acknowledging past it lets the bit clear with an OK record still pending
    u_drv.reg_write(R_CPL_CONS, 32'h2);
    u_drv.reg_write(R_IRQ_STATUS, IRQ_ERROR);
    u_irq.wait_level(1'b0, IRQ_SLACK, "ERROR cleared");
    expect_field(R_IRQ_STATUS, 32'h0, IRQ_ERROR, "ERROR cleared");
    u_drv.reg_write(R_CPL_CONS, 32'h3);
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // Software acknowledges four records, is preempted before it clears the
  // status, four more complete and the timer expires; the clear must not
  // lose the interrupt.
  task automatic test_irq_preempt();
    localparam int unsigned TIMEOUT = 400;
    logic [31:0] status;

    u_drv.auto_ack = 1'b0;
    start_rings(4, 4, 4);
    set_coalescing(4, TIMEOUT, IRQ_COUNT | IRQ_TIMER);

    for (int i = 0; i < 4; i++) void'(post_plain(0, 32'h9E_0000 + i));
    u_drv.doorbell(0);
    u_drv.wait_prod(4, JOB_TIMEOUT);
    u_irq.wait_level(1'b1, IRQ_SLACK + 16, "four records");

    // Handle all records, write the consumer index, then be preempted
    u_drv.wait_records(4, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));

    for (int i = 0; i < 4; i++) void'(post_plain(0, 32'h9E_0010 + i));
    u_drv.doorbell(0);
    u_drv.wait_prod(8, JOB_TIMEOUT);

    // TIMER can still be set from the first four records, so wait out the
    // timeout before polling to be sure that its condition holds again.
    idle(TIMEOUT);
    do begin
      idle(32);
      u_axil.read_ok(R_IRQ_STATUS, status);
    end while ((status & (IRQ_COUNT | IRQ_TIMER)) != (IRQ_COUNT | IRQ_TIMER));

    // Resume and clear both bits with four records unread
    u_irq.hold(1'b1, "four unread records after the late clear");
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT | IRQ_TIMER);
    expect_field(R_IRQ_STATUS, IRQ_COUNT | IRQ_TIMER, IRQ_COUNT | IRQ_TIMER,
                 "COUNT and TIMER after the late clear");
    idle(2 * TIMEOUT);
    u_irq.release_hold();

    // Handling the rest ends the interrupt
    u_drv.wait_records(8, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT | IRQ_TIMER);
    u_irq.wait_level(1'b0, IRQ_SLACK, "all records handled");
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // ===========================================================================
  // Completion ring
  // ===========================================================================
  task automatic test_cpl_write_err();
    longint unsigned failed_at;
    int unsigned     writes;
    record_t         record;

    start_rings(4, 4, 3);
    set_coalescing(0, 0, IRQ_CPL_WRITE);

    // Record 0 fails, and completion holds until software clears the error
    u_mem.mem.add_error_range(1'b1, CPL_RING + 8, CPL_RING + 9, RESP_SLVERR);
    for (int i = 0; i < 3; i++) void'(post_plain(0, 32'hCE_0000 + i));
    u_drv.doorbell(0);
    wait_cpl_writes(1, JOB_TIMEOUT);
    failed_at = u_mem.last_b_cycle[WID_CPL];
    if (u_mem.last_b_resp[WID_CPL] !== RESP_SLVERR) fail("first completion write not failed");
    expect_irq_at(failed_at, IRQ_AFTER_FAILED, 64, "completion write error");
    u_irq.hold(1'b1, "CPL_ERR.VALID set");
    expect_reg(R_CPL_ERR, 32'h21, "CPL_ERR after SLVERR");
    expect_reg(R_CPL_ERR_INDEX, 32'h0, "CPL_ERR_INDEX");
    expect_field(R_IRQ_STATUS, IRQ_CPL_WRITE, IRQ_CPL_WRITE, "CPL_WRITE status");
    u_drv.reg_write(R_IRQ_STATUS, IRQ_CPL_WRITE);
    u_drv.reg_write(R_CPL_ERR, 32'h0);
    idle(1000);
    writes = u_mem.b_count[WID_CPL];
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD while CPL_ERR is set");
    expect_field(R_CPL_ERR, CPL_ERR_VALID, CPL_ERR_VALID, "CPL_ERR after writing 0");
    if (writes != 1) fail($sformatf("%0d completion writes while CPL_ERR is set", writes));
    record = u_mem.mem.read_record(CPL_RING);
    if (record[PHASE_BIT] !== 1'b0) fail("failed record reached memory");

    // Clearing the error writes the same record again
    u_mem.mem.clear_error_ranges();
    u_irq.release_hold();
    u_drv.reg_write(R_CPL_ERR, CPL_ERR_VALID);
    u_irq.wait_level(1'b0, IRQ_SLACK + 2, "CPL_ERR cleared");
    u_drv.wait_records(3, JOB_TIMEOUT);
    expect_field(R_CPL_ERR, 32'h0, CPL_ERR_VALID, "CPL_ERR.VALID after the retry");

    // DECERR on a later index
    u_mem.mem.add_error_range(1'b1, CPL_RING + 4 * CPL_BYTES, CPL_RING + 5 * CPL_BYTES,
                              RESP_DECERR);
    for (int i = 0; i < 4; i++) void'(post_plain(0, 32'hCE_0010 + i));
    u_drv.doorbell(0);
    u_irq.wait_level(1'b1, 32'(JOB_TIMEOUT), "second completion write error");
    expect_reg(R_CPL_ERR, 32'h31, "CPL_ERR after DECERR");
    expect_reg(R_CPL_ERR_INDEX, 32'h4, "CPL_ERR_INDEX of the second error");
    u_drv.wait_records(4, JOB_TIMEOUT);
    idle(500);
    expect_reg(R_CPL_PROD, 32'h4, "CPL_PROD held at the failed index");
    u_mem.mem.clear_error_ranges();
    u_drv.reg_write(R_CPL_ERR, CPL_ERR_VALID);
    finish_jobs();
  endtask

  task automatic test_cpl_full();
    int unsigned        log2 = 1;
    int unsigned        size;
    int unsigned        jobs = 9;
    logic        [31:0] value;
    int unsigned        writes;
    record_t            record;

    void'($value$plusargs("cpl_log2=%d", log2));
    size = 1 << log2;
    u_drv.auto_ack = 1'b0;
    start_rings(4, 4, log2);
    for (int i = 0; i < jobs; i++) void'(post_plain(0, 32'hF0_0000 + i));
    u_drv.doorbell(0);

    // The ring fills to size - 1 and stays there
    u_drv.wait_prod(size - 1, JOB_TIMEOUT);
    idle(3000);
    writes = u_mem.b_count[WID_CPL];
    expect_reg(R_CPL_PROD, 32'(size - 1), "CPL_PROD of a full ring");
    if (writes != size - 1) fail($sformatf("%0d record writes into a ring of %0d", writes, size));
    record = u_mem.mem.read_record(u_drv.record_address(size - 1));
    if (record[PHASE_BIT] !== 1'b0) fail("the empty slot was written");
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY with a full ring");
    u_axil.read_ok(R_DEC_CONS, value);
    note($sformatf("full ring: DEC_CONS %0d of %0d", value[15:0], jobs));

    // An index outside the ring is ignored
    u_drv.reg_write(R_CPL_CONS, 32'(size));
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS of the ring size");
    idle(200);
    expect_reg(R_CPL_PROD, 32'(size - 1), "CPL_PROD after a bad CPL_CONS");

    // One acknowledgement at a time lets one record through
    while (u_drv.consumed < jobs) begin
      u_drv.wait_records(u_drv.consumed + 1, JOB_TIMEOUT);
      u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    end
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  task automatic test_ring_wrap();
    start_rings(2, 1, 2);
    for (int round = 0; round < 6; round++) begin
      for (int i = 0; i < 3; i++) void'(post_plain(0, 32'hA0_0000 + 32'(round * 16 + i)));
      void'(post_plain(1, 32'hA1_0000 + 32'(round)));
      u_drv.doorbell(0);
      u_drv.doorbell(1);
      u_drv.wait_records(u_drv.consumed + 4, JOB_TIMEOUT);
    end
    expect_field(R_DEC_PROD, 32'(18 % 4), 32'hFFFF, "DEC_PROD after wrapping");
    expect_field(R_ENC_PROD, 32'(6 % 2), 32'hFFFF, "ENC_PROD after wrapping");
    finish_jobs();
  endtask

  // Counts descriptor beats read per slot from the read log
  function automatic void check_fetches(input int ring, input int unsigned slots,
                                        input int unsigned expected_slots);
    int unsigned     beats                        [int unsigned];
    longint unsigned base = u_drv.ring_base[ring];
    longint unsigned first;
    longint unsigned addr;
    foreach (u_mem.ar_log[i]) begin
      if (u_mem.ar_log[i].id != RID_DESC) continue;
      first = u_mem.ar_log[i].addr & ~longint'(BEAT_BYTES - 1);
      for (int b = 0; b <= int'(u_mem.ar_log[i].len); b++) begin
        addr = first + longint'(b) * BEAT_BYTES;
        if (addr >= base && addr < base + longint'(slots) * DESC_BYTES) begin
          beats[int'((addr-base)/DESC_BYTES)]++;
        end
      end
    end
    for (int unsigned s = 0; s < slots; s++) begin
      int unsigned want = s < expected_slots ? DESC_BYTES / BEAT_BYTES : 0;
      int unsigned got = beats.exists(s) ? beats[s] : 0;
      if (got != want)
        fail($sformatf("ring %0d slot %0d read %0d beats, expected %0d", ring, s, got, want));
    end
  endfunction

  task automatic test_db_during_fetch();
    logic            [31:0] value;
    int unsigned            fetches;
    int unsigned            first;
    int                     last_ring;
    int unsigned            left      [2];
    longint unsigned        both;

    u_mem.rd_latency_min = 300;
    u_mem.rd_latency_max = 300;
    u_mem.log_ar = 1'b1;
    start_rings(4, 4, 6);
    for (int i = 0; i < 6; i++) void'(post_bad(0, 32'hDB_0000 + i));

    // Producer index moves while the first fetch is in flight
    u_drv.reg_write(R_DEC_PROD, 32'h1);
    while (u_mem.rd_bursts[RID_DESC] == 0) @(posedge clk);
    u_drv.reg_write(R_DEC_PROD, 32'h3);
    u_drv.reg_write(R_DEC_PROD, 32'h3);
    idle(5);
    u_drv.reg_write(R_DEC_PROD, 32'h3);
    u_drv.reg_write(R_DEC_PROD, 32'h6);
    u_drv.wait_records(6, JOB_TIMEOUT);
    check_fetches(0, 16, 6);

    // An index written while the ring is disabled waits for ENABLE
    u_drv.enable_ring(0, 1'b0);
    u_drv.enable_ring(1, 1'b0);
    fetches = u_mem.rd_bursts[RID_DESC];
    for (int i = 0; i < 4; i++) void'(post_bad(0, 32'hDB_0010 + i));
    for (int i = 0; i < 4; i++) void'(post_bad(1, 32'hDB_0110 + i));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    idle(1000);
    if (u_mem.rd_bursts[RID_DESC] != fetches) fail("descriptor read while the ring is disabled");
    expect_field(R_DEC_CONS, 32'h6, 32'hFFFF, "DEC_CONS while disabled");

    // With both rings waiting, fetches alternate once both are enabled
    first = u_mem.ar_log.size();
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
    both = u_axil.accept_cycle + 2;
    u_drv.wait_records(14, JOB_TIMEOUT);
    check_fetches(0, 16, 10);
    check_fetches(1, 16, 4);
    left[0]   = 4;
    left[1]   = 4;
    last_ring = -1;
    for (int i = first; i < u_mem.ar_log.size(); i++) begin
      int ring;
      if (u_mem.ar_log[i].id != RID_DESC || (u_mem.ar_log[i].addr % DESC_BYTES) != 0) continue;
      ring = (u_mem.ar_log[i].addr >= ENC_RING &&
              u_mem.ar_log[i].addr < ENC_RING + 16 * DESC_BYTES) ? 1 : 0;
      if (u_mem.ar_log[i].when > both && ring == last_ring && left[0] != 0 && left[1] != 0) begin
        fail($sformatf("two fetches in a row from ring %0d with both rings waiting", ring));
      end
      left[ring]--;
      last_ring = ring;
    end
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
    finish_jobs();
  endtask

  // ===========================================================================
  // Ring control during descriptor reads
  // ===========================================================================
  // Descriptor beats read per slot of a ring since a point in the read log.
  // No read may run past the last entry of the ring.
  function automatic void count_slot_reads(input int ring, input int unsigned log_from,
                                           output int unsigned beats[int unsigned]);
    longint unsigned base = u_drv.ring_base[ring];
    longint unsigned limit = base + longint'(u_drv.ring_size(ring)) * DESC_BYTES;
    longint unsigned first;
    longint unsigned addr;
    beats.delete();
    for (int i = int'(log_from); i < u_mem.ar_log.size(); i++) begin
      if (u_mem.ar_log[i].id != RID_DESC) continue;
      first = u_mem.ar_log[i].addr & ~longint'(BEAT_BYTES - 1);
      if (first < base || first >= limit) continue;
      if (first + (longint'(u_mem.ar_log[i].len) + 1) * BEAT_BYTES > limit) begin
        fail($sformatf(
             "descriptor read at %012h, len %0d, runs past the end of ring %0d",
             u_mem.ar_log[i].addr,
             u_mem.ar_log[i].len,
             ring
             ));
      end
      for (int b = 0; b <= int'(u_mem.ar_log[i].len); b++) begin
        addr = first + longint'(b) * BEAT_BYTES;
        beats[int'((addr-base)/DESC_BYTES)]++;
      end
    end
  endfunction

  function automatic void expect_slot_reads(input int ring, input int unsigned log_from,
                                            input int unsigned reads[$]);
    int unsigned beats[int unsigned];
    int unsigned got;
    count_slot_reads(ring, log_from, beats);
    foreach (reads[s]) begin
      got = beats.exists(s) ? beats[s] : 0;
      if (got != reads[s] * DESC_BYTES / BEAT_BYTES) begin
        fail($sformatf(
             "ring %0d slot %0d: %0d beats read, expected %0d reads of it", ring, s, got, reads[s]
             ));
      end
    end
  endfunction

  task automatic wait_ctrl_idle(input int ring, input longint unsigned timeout);
    logic [31:0] value;
    longint unsigned start = cycle;
    do begin
      u_axil.read_ok(ring_reg(ring, OFS_CTRL), value);
      if (cycle - start > timeout) fail($sformatf("ring %0d ACTIVE still set", ring));
    end while ((value & CTRL_ACTIVE) != 0);
  endtask

  task automatic wait_cons(input int ring, input int unsigned index,
                           input longint unsigned timeout);
    logic [31:0] value;
    longint unsigned start = cycle;
    do begin
      u_axil.read_ok(ring_reg(ring, OFS_CONS), value);
      if (cycle - start > timeout) begin
        fail($sformatf("ring %0d CONS is %0d, not %0d", ring, value[15:0], index));
      end
    end while (value[15:0] != index);
  endtask

  // A long decode job holds the ring while the shorter ones behind it are read
  // ahead. Doorbells land during multi-descriptor reads, ENABLE is cleared with
  // a read in flight, the ring moves while its received jobs still wait, and
  // the moved ring is read across its end while received slots are reused.
  task automatic test_fetch_ring_ctrl();
    localparam longint unsigned MOVED_RING = DEC_RING + 64'h0010_0000;
    localparam int unsigned FIRST_JOBS = 30;
    desc_t                  d;
    logic            [31:0] value;
    int unsigned            stopped;
    int unsigned            first_region[FIRST_JOBS];
    int unsigned            fetches;
    int unsigned            log_from;
    int unsigned            reads       [         $];
    bit                     in_flight;
    longint unsigned        start;

    u_mem.rd_latency_min = 300;
    u_mem.rd_latency_max = 300;
    u_mem.log_ar = 1'b1;
    start_rings(5, 4, 7);

    // Doorbells while reads are in flight
    d = desc_decode_long(32'hFC_0000, 8);
    void'(post_zero(0, d));
    for (int i = 1; i < FIRST_JOBS; i++) begin
      first_region[i] = pool.regions.size();
      void'(post_plain(0, 32'hFC_0000 + i));
    end
    u_drv.reg_write(R_DEC_PROD, 32'h1);
    while (u_mem.rd_bursts[RID_DESC] == 0) @(posedge clk);
    u_drv.reg_write(R_DEC_PROD, 32'h5);
    u_drv.reg_write(R_DEC_PROD, 32'h5);
    idle(3);
    u_drv.reg_write(R_DEC_PROD, 32'd14);
    idle(40);

    // Later reads take long enough to be in flight across the register writes
    u_mem.rd_latency_min = 1500;
    u_mem.rd_latency_max = 1500;
    u_drv.reg_write(R_DEC_PROD, 32'(FIRST_JOBS));

    // ENABLE cleared with descriptors received and a read in flight
    start = cycle;
    forever begin
      u_axil.read_ok(R_DEC_CONS, value);
      in_flight = 1'b0;
      foreach (u_mem.rd_queue[RID_DESC][i]) begin
        if (u_mem.rd_queue[RID_DESC][i].due > cycle + 200) in_flight = 1'b1;
      end
      if (value[15:0] >= 8 && value[15:0] < FIRST_JOBS - 1 && in_flight) break;
      if (value[15:0] >= FIRST_JOBS - 1 || cycle - start > JOB_TIMEOUT) begin
        fail($sformatf("no read in flight with 8 to %0d descriptors received", FIRST_JOBS - 2));
      end
    end
    u_drv.enable_ring(0, 1'b0);

    // BASE and SIZE writes are ignored while the read is in flight
    u_axil.write_ok(R_DEC_BASE_LO, MOVED_RING[31:0]);
    u_axil.write_ok(R_DEC_SIZE, 32'h4);
    if (u_mem.rd_queue[RID_DESC].size() == 0)
      fail("descriptor read ended before the locked writes");
    expect_field(R_DEC_CTRL, CTRL_ACTIVE, CTRL_ACTIVE | CTRL_ENABLE, "ACTIVE after disable");
    expect_reg(R_DEC_BASE_LO, DEC_RING[31:0], "DEC_BASE_LO written while ACTIVE");
    expect_reg(R_DEC_SIZE, 32'h5, "DEC_SIZE written while ACTIVE");

    // Reads in flight complete and nothing more is read
    wait_ctrl_idle(0, JOB_TIMEOUT);
    u_mem.rd_latency_min = 300;
    u_mem.rd_latency_max = 300;
    u_axil.read_ok(R_DEC_CONS, value);
    stopped = value[15:0];
    fetches = u_mem.rd_bursts[RID_DESC];
    idle(800);
    expect_field(R_DEC_CONS, 32'(stopped), 32'hFFFF, "DEC_CONS after ACTIVE cleared");
    if (u_mem.rd_bursts[RID_DESC] != fetches) fail("descriptor read after ACTIVE was cleared");
    note($sformatf("ring disabled with %0d of %0d descriptors received", stopped, FIRST_JOBS));
    for (int s = 0; s < 32; s++) reads.push_back(s < int'(stopped) ? 1 : 0);
    expect_slot_reads(0, 0, reads);
    while (u_drv.board.pending(
        0
    ) > stopped) begin
      void'(u_drv.board.expected[0].pop_back());
      void'(u_drv.board.mask[0].pop_back());
    end

    // Jobs that were never read leave their output buffers alone
    for (int r = int'(first_region[stopped]); r < pool.regions.size(); r++) begin
      if (pool.regions[r].value != GUARD_FILL) pool.regions[r].value = STALE_FILL;
    end

    // Move and resize the ring while its received jobs still wait
    log_from = u_mem.ar_log.size();
    u_drv.setup_ring(0, MOVED_RING, 4);
    expect_reg(R_DEC_BASE_LO, MOVED_RING[31:0], "DEC_BASE_LO after the move");
    expect_reg(R_DEC_SIZE, 32'h4, "DEC_SIZE after the move");
    expect_field(R_DEC_PROD, 32'h0, 32'hFFFF, "DEC_PROD after the move");
    expect_field(R_DEC_CONS, 32'h0, 32'hFFFF, "DEC_CONS after the move");
    u_drv.enable_ring(0, 1'b1);

    // Twelve jobs, then ten across the ring end into received slots
    d = desc_decode_long(32'hFC_1000, 6);
    void'(post_zero(0, d));
    for (int i = 1; i < 12; i++) void'(post_plain(0, 32'hFC_1000 + i));
    u_drv.doorbell(0);
    wait_cons(0, 12, JOB_TIMEOUT);
    for (int i = 0; i < 10; i++) void'(post_plain(0, 32'hFC_1100 + i));
    u_drv.doorbell(0);
    wait_cons(0, 6, JOB_TIMEOUT);
    for (int i = 0; i < 9; i++) void'(post_plain(0, 32'hFC_1200 + i));
    u_drv.doorbell(0);
    finish_jobs();
    reads.delete();
    for (int s = 0; s < 16; s++) reads.push_back(s < 15 ? 2 : 1);
    expect_slot_reads(0, log_from, reads);
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
  endtask

  // ENABLE is cleared in the cycle after the failing beat of a descriptor read,
  // while the younger reads of the ring are still in flight. Whether the
  // discarded descriptors are read again before ACTIVE clears is left open, so
  // the test takes CONS as the boundary: exactly the descriptors below it
  // complete while the ring is disabled, and the rest after it is enabled.
  // No descriptor may be read between the CTRL read that returns ACTIVE clear
  // and the write that sets ENABLE again.
  task automatic test_fetch_err_disable();
    localparam int unsigned JOBS = 20;
    localparam int unsigned FAILING = 3;
    desc_t                  d;
    logic            [31:0] value;
    int unsigned            stopped;
    int unsigned            count;
    int unsigned            fetches;
    longint unsigned        low;
    longint unsigned        start;

    u_mem.rd_latency_min = 300;
    u_mem.rd_latency_max = 300;
    start_rings(5, 4, 6);
    d = desc_decode_long(32'hFD_0000, 4);
    void'(post_zero(0, d));
    for (int i = 1; i < JOBS; i++) begin
      if (i == FAILING) begin
        u_mem.mem.write_desc(u_drv.slot_address(0, i), desc_pack(
                             desc_decode_k40(32'hFD_0000 + i, 0, 0)));
        void'(u_drv.post_expected(
            0, record_error(0, 0, i, ST_FETCH_ERR, xfer_detail(XFER_DESC, RESP_SLVERR), 0)
        ));
        u_drv.ring_written[0]++;
        low = u_drv.slot_address(0, i) + 2 * BEAT_BYTES;
        u_mem.mem.add_error_range(1'b0, low, low + BEAT_BYTES, RESP_SLVERR);
      end else begin
        void'(post_plain(0, 32'hFD_0000 + i));
      end
    end
    u_drv.doorbell(0);

    // Disable on the failing beat
    start = cycle;
    forever begin
      @(posedge clk);
      if (u_mem.rvalid && u_mem.rready && u_mem.rid == RID_DESC && u_mem.rresp != RESP_OKAY) break;
      if (cycle - start > JOB_TIMEOUT) fail("the descriptor beat never failed");
    end
    u_drv.enable_ring(0, 1'b0);
    wait_ctrl_idle(0, JOB_TIMEOUT);
    fetches = u_mem.rd_bursts[RID_DESC];
    u_axil.read_ok(R_DEC_CONS, value);
    stopped = value[15:0];
    note($sformatf("ring disabled after the failing beat with DEC_CONS %0d", stopped));
    if (stopped <= FAILING)
      fail($sformatf("DEC_CONS %0d does not pass the failed descriptor", stopped));

    // Only the descriptors below CONS complete while the ring is disabled
    u_drv.wait_records(stopped, JOB_TIMEOUT);
    idle(3000);
    u_drv.poll(count);
    if (count != 0)
      fail($sformatf("%0d jobs at or above DEC_CONS completed while disabled", count));
    expect_field(R_DEC_CONS, 32'(stopped), 32'hFFFF, "DEC_CONS while disabled");
    if (u_mem.rd_bursts[RID_DESC] != fetches) begin
      fail($sformatf(
           "%0d descriptor reads after ACTIVE read clear on the disabled ring",
           u_mem.rd_bursts[RID_DESC] - fetches
           ));
    end

    // The rest is read once the ring is enabled again
    u_drv.enable_ring(0, 1'b1);
    finish_jobs();
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
  endtask

  // Rings of four and two slots are kept as full as software may keep them,
  // with random read latency. One descriptor in six gets an error on one of
  // its beats, which stays until CONS has passed that descriptor.
  typedef struct packed {
    logic [1:0]  ring;
    logic [31:0] position;
    logic [63:0] low;
  } slot_fault_t;

  task automatic test_fetch_small_rings();
    localparam int unsigned JOBS = 40;
    int unsigned            posted        [2];
    int unsigned            received      [2];
    int unsigned            last_cons     [2];
    int unsigned            size;
    int unsigned            index;
    int unsigned            count;
    int unsigned            beats         [int unsigned];
    logic            [31:0] value;
    logic            [ 1:0] resp;
    longint unsigned        low;
    slot_fault_t            faults        [$];
    longint unsigned        start = cycle;

    u_mem.rd_latency_min = 5;
    u_mem.rd_latency_max = 200;
    u_mem.log_ar = 1'b1;
    start_rings(2, 1, 2);
    posted    = '{0, 0};
    received  = '{0, 0};
    last_cons = '{0, 0};
    while (posted[0] < JOBS || posted[1] < JOBS || faults.size() != 0) begin
      for (int r = 0; r < 2; r++) begin
        size = u_drv.ring_size(r);
        u_axil.read_ok(ring_reg(r, OFS_CONS), value);
        received[r] += (value[15:0] + size - last_cons[r]) % size;
        last_cons[r] = value[15:0];
        for (int i = faults.size() - 1; i >= 0; i--) begin
          if (int'(faults[i].ring) == r && faults[i].position < received[r]) begin
            void'(u_mem.mem.remove_error_ranges(1'b0, faults[i].low, faults[i].low + BEAT_BYTES));
            faults.delete(i);
          end
        end

        // Software keeps at most size - 1 descriptors in a ring
        count = 0;
        while (posted[r] < JOBS && posted[r] - received[r] < size - 1) begin
          index = u_drv.next_index(r);
          if ($urandom_range(5, 0) == 0) begin
            resp = ($urandom_range(1, 0) != 0) ? RESP_SLVERR : RESP_DECERR;
            low  = u_drv.slot_address(r, index) + longint'($urandom_range(3, 0)) * BEAT_BYTES;
            u_mem.mem.write_desc(u_drv.slot_address(r, index), desc_pack(
                                 desc_decode_k40(32'h5A_0000 + posted[r], 0, 0)));
            void'(u_drv.post_expected(
                r, record_error(0, r, index, ST_FETCH_ERR, xfer_detail(XFER_DESC, resp), 0)
            ));
            u_drv.ring_written[r] = (index + 1) % size;
            u_mem.mem.add_error_range(1'b0, low, low + BEAT_BYTES, resp);
            faults.push_back('{2'(r), posted[r], low});
          end else begin
            void'(post_plain(r, 32'h5A_0000 + 32'h100 * r + posted[r]));
          end
          posted[r]++;
          count++;
        end
        if (count != 0) u_drv.doorbell(r);
      end
      u_drv.poll(count);
      idle($urandom_range(100, 0));
      if (cycle - start > JOB_TIMEOUT) fail("small rings did not drain");
    end
    finish_jobs();

    // No read runs past a ring end
    for (int r = 0; r < 2; r++) count_slot_reads(r, 0, beats);
    u_mem.rd_latency_min = 20;
    u_mem.rd_latency_max = 60;
  endtask

  // ===========================================================================
  // Full completion ring with record writes in flight
  // ===========================================================================
  task automatic test_cpl_full_inflight();
    localparam int unsigned LOG2 = 3;
    localparam int unsigned SIZE = 1 << LOG2;
    localparam int unsigned JOBS = 100;
    logic        [31:0] value;
    logic        [31:0] prod;
    int unsigned        dec_cons;
    int unsigned        enc_cons;
    int unsigned        hw_cons = 0;
    int unsigned        ahead;
    record_t            saved       [SIZE];
    record_t            now;

    u_mem.wr_latency_min = 150;
    u_mem.wr_latency_max = 400;
    u_drv.auto_ack = 1'b0;
    start_rings(7, 7, LOG2);
    for (int i = 0; i < JOBS; i++) void'(post_plain(i % 5 < 3 ? 0 : 1, 32'hCF_0000 + i));
    u_drv.doorbell(0);
    u_drv.doorbell(1);

    // The ring fills to size - 1 and fetching stops
    u_drv.wait_prod(SIZE - 1, JOB_TIMEOUT);
    idle(2000);
    expect_reg(R_CPL_PROD, 32'(SIZE - 1), "CPL_PROD of a full ring");
    if (u_mem.mem.read_record(u_drv.record_address(SIZE - 1)) != '0)
      fail("the empty slot was written");
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY with a full ring");
    u_axil.read_ok(R_DEC_CONS, value);
    dec_cons = value[15:0];
    u_axil.read_ok(R_ENC_CONS, value);
    enc_cons = value[15:0];
    idle(1000);
    expect_field(R_DEC_CONS, 32'(dec_cons), 32'hFFFF, "DEC_CONS behind a full ring");
    expect_field(R_ENC_CONS, 32'(enc_cons), 32'hFFFF, "ENC_CONS behind a full ring");
    note($sformatf("full ring: DEC_CONS %0d, ENC_CONS %0d", dec_cons, enc_cons));

    // Free a random number of slots at a time. Records that software has read
    // but not acknowledged must not be written again.
    while (u_drv.consumed < JOBS) begin
      u_axil.read_ok(R_CPL_PROD, prod);
      while (u_drv.cpl_cons != prod[15:0]) begin
        saved[u_drv.cpl_cons] = u_mem.mem.read_record(u_drv.record_address(u_drv.cpl_cons));
        u_drv.consume_one();
      end
      for (int unsigned s = hw_cons; s != u_drv.cpl_cons; s = (s + 1) % SIZE) begin
        now = u_mem.mem.read_record(u_drv.record_address(s));
        if (now != saved[s]) fail($sformatf("record %0d rewritten before its acknowledgement", s));
      end
      ahead = (u_drv.cpl_cons + SIZE - hw_cons) % SIZE;
      if (ahead != 0 && $urandom_range(2, 0) != 0) begin
        hw_cons = (hw_cons + $urandom_range(ahead, 1)) % SIZE;
        u_drv.reg_write(R_CPL_CONS, 32'(hw_cons));
      end
      if ($urandom_range(7, 0) == 0) begin
        u_drv.reg_write(R_CPL_CONS, 32'(SIZE + hw_cons));
        expect_field(R_CPL_CONS, 32'(hw_cons), 32'hFFFF, "CPL_CONS beyond the ring size");
      end
      idle($urandom_range(300, 0));
    end

    // A consumer index ahead of CPL_PROD is ignored
    idle(200);
    expect_field(R_CPL_PROD, 32'(u_drv.cpl_cons), 32'hFFFF, "CPL_PROD after the last record");
    u_drv.reg_write(R_CPL_CONS, 32'((u_drv.cpl_cons + 1) % SIZE));
    expect_field(R_CPL_CONS, 32'(hw_cons), 32'hFFFF, "CPL_CONS ahead of CPL_PROD");
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    u_drv.auto_ack = 1'b1;
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
    finish_jobs();
  endtask

  // ===========================================================================
  // Reset with every queue full
  // ===========================================================================
  // The completion ring of four fills, jobs of both rings back up and the
  // prefetch queues fill. Under +reset_when=busy three records are freed first,
  // so record writes, fetches and data transfers are in flight at the reset.
  // Under +reset_when=cpl_err the write of record 1 fails and the reset comes
  // while CPL_ERR.VALID holds completion.
  task automatic test_reset_full_queues();
    string                  when = "full";
    desc_t                  d;
    logic            [31:0] value;
    int unsigned            cons          [2];
    int unsigned            last          [2];
    longint unsigned        start;

    void'($value$plusargs("reset_when=%s", when));
    u_mem.rd_latency_min = 100;
    u_mem.rd_latency_max = 300;
    u_mem.wr_latency_min = 100;
    u_mem.wr_latency_max = 300;
    u_drv.auto_ack = 1'b0;
    start_rings(7, 7, 2);
    if (when == "cpl_err") begin
      u_mem.mem.add_error_range(1'b1, CPL_RING + CPL_BYTES, CPL_RING + 2 * CPL_BYTES, RESP_DECERR);
    end
    d = desc_decode_long(32'h5F_0000, 4);
    pool.attach_zero(d, 1'b0);
    void'(submit_zero(0, d));
    for (int i = 1; i < 100; i++) void'(post_plain(0, 32'h5F_0000 + i));
    for (int i = 0; i < 100; i++) void'(post_plain(1, 32'h5F_1000 + i));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    if (when == "cpl_err") begin
      start = cycle;
      do begin
        u_axil.read_ok(R_CPL_ERR, value);
        if (cycle - start > JOB_TIMEOUT) fail("the write of record 1 never failed");
      end while (value[0] != 1'b1);
      expect_reg(R_CPL_ERR_INDEX, 32'h1, "CPL_ERR_INDEX before the reset");
      u_mem.mem.clear_error_ranges();
    end else begin
      u_drv.wait_prod(3, JOB_TIMEOUT);
    end

    // Wait until fetching has stopped on both rings
    last  = '{0, 0};
    start = cycle;
    forever begin
      idle(500);
      for (int r = 0; r < 2; r++) begin
        u_axil.read_ok(ring_reg(r, OFS_CONS), value);
        cons[r] = value[15:0];
      end
      if (cons == last) break;
      last = cons;
      if (cycle - start > JOB_TIMEOUT) fail("fetching never stopped behind the full ring");
    end
    note($sformatf("queues full: DEC_CONS %0d, ENC_CONS %0d", cons[0], cons[1]));

    if (when == "busy") begin
      u_drv.wait_records(3, JOB_TIMEOUT);
      u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
      start = cycle;
      while (u_mem.wr_outstanding == 0 || u_mem.rd_outstanding == 0) begin
        @(posedge clk);
        if (cycle - start > 20000) fail("no reads and writes in flight after freeing slots");
      end
      idle($urandom_range(20, 0));
      note($sformatf(
           "reset with %0d reads and %0d writes outstanding",
           u_mem.rd_outstanding,
           u_mem.wr_outstanding
           ));
    end
    u_drv.auto_ack = 1'b1;
    fork
      background_reader();
    join_none
    idle(3);
    reset_and_recover($urandom_range(16, 8));
  endtask

  // ===========================================================================
  // Timed accesses
  // ===========================================================================
  typedef struct packed {
    int ar;
    int aw;
    int w;
    int r;
    int b;
  } access_cycles_t;

  // Cycles of each AXI4-Lite handshake and of the first BVALID, counted from
  // the cycle in which a read and a write are presented together
  task automatic watch_access(output access_cycles_t seen);
    seen = '{-1, -1, -1, -1, -1};
    for (int n = 0; n < 64 && (seen.r < 0 || seen.b < 0); n++) begin
      @(posedge clk);
      if (n == 0 && !(u_axil.arvalid && u_axil.awvalid && u_axil.wvalid)) begin
        fail("the read and the write were not presented in the same cycle");
      end
      if (seen.ar < 0 && u_axil.arvalid && u_axil.arready) seen.ar = n;
      if (seen.aw < 0 && u_axil.awvalid && u_axil.awready) seen.aw = n;
      if (seen.w < 0 && u_axil.wvalid && u_axil.wready) seen.w = n;
      if (seen.r < 0 && u_axil.rvalid && u_axil.rready) seen.r = n;
      if (seen.b < 0 && u_axil.bvalid) seen.b = n;
    end
    if (seen.r < 0 || seen.b < 0) fail("AXI4-Lite access without a response");
  endtask

  function automatic string access_text(input access_cycles_t seen);
    return
        $sformatf("AR %0d AW %0d W %0d R %0d BVALID %0d", seen.ar, seen.aw, seen.w, seen.r, seen.b);
  endfunction

  // A read and a write presented together, with no gap
  task automatic timed_access(input logic [11:0] read_offset, input logic [11:0] offset,
                              input logic [31:0] value, output logic [31:0] data,
                              output logic [1:0] read_resp, output logic [1:0] write_resp,
                              output access_cycles_t seen);
    u_axil.no_gap = 1'b1;
    fork
      u_axil.read(read_offset, data, read_resp);
      u_axil.write(offset, value, 4'hF, write_resp);
      watch_access(seen);
    join
  endtask

  // BVALID follows the later of the AW and W handshakes by a fixed count
  function automatic void check_write_effect(input access_cycles_t seen, input string what);
    if (seen.b != (seen.aw > seen.w ? seen.aw : seen.w) + WRITE_EFFECT) begin
      fail($sformatf("%s: %s", what, access_text(seen)));
    end
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  bit background_reads;

  // Keeps AXI4-Lite reads going, so reset also lands on a register access
  task automatic background_reader();
    logic [31:0] data;
    logic [ 1:0] resp;
    background_reads = 1'b1;
    while (background_reads && !u_axil.aborted) u_axil.read(R_STATUS, data, resp);
  endtask

  // Resets for the given cycles, then reads ID and writes COAL_COUNT in the
  // first cycle after. The same accesses on the idle block after a clean job
  // must take the same cycles.
  task automatic reset_and_recover(input int unsigned cycles);
    logic           [31:0] data;
    logic           [ 1:0] read_resp;
    logic           [ 1:0] write_resp;
    logic           [31:0] count = 32'h0000_0ABC;
    access_cycles_t        first;
    access_cycles_t        later;

    note("reset asserted");
    u_case.reset_block(cycles);
    background_reads = 1'b0;
    timed_access(R_ID, R_COAL_COUNT, count, data, read_resp, write_resp, first);
    u_axil.no_gap  = 1'b0;
    u_axil.aborted = 1'b0;
    note($sformatf("first cycle after reset: %s", access_text(first)));
    if (read_resp !== RESP_OKAY || data !== ID_VALUE) begin
      fail($sformatf("first-cycle read of ID gave %s, %08h", resp_name(read_resp), data));
    end
    if (write_resp !== RESP_OKAY) fail("first-cycle write of COAL_COUNT failed");
    check_write_effect(first, "first-cycle write");
    build_reset_table();
    expect_reg(R_COAL_COUNT, count, "COAL_COUNT written in the first cycle");
    check_reset_values("after reset", R_COAL_COUNT);
    if (!u_mem.idle()) fail("AXI4 traffic left after reset");

    // A clean job must run from the same memory
    u_drv.reset_view();
    pool.regions.delete();
    start_rings(3, 3, 3);
    void'(post_plain(0, 32'h5E_0001));
    u_drv.doorbell(0);
    finish_jobs();

    // The same accesses on the idle block, where the write changes nothing
    idle(20);
    timed_access(R_ID, R_COAL_COUNT, count, data, read_resp, write_resp, later);
    u_axil.no_gap = 1'b0;
    if (first != later) begin
      fail({"first cycle after reset: ", access_text(first), ", later: ", access_text(later)});
    end
  endtask

  task automatic test_reset_mid_half();
    desc_t       d;
    int unsigned delay = 1500;
    int unsigned input_beats;

    void'($value$plusargs("reset_delay=%d", delay));
    start_rings(3, 3, 3);
    d = desc_decode_long(32'h5E_1000, 32);
    pool.attach_zero(d, 1'b0);
    input_beats = (int'(d.in_addr % BEAT_BYTES) + int'(d.e) + BEAT_BYTES - 1) / BEAT_BYTES;
    void'(submit_zero(0, d));
    u_drv.doorbell(0);
    while (u_mem.rd_beats[RID_INPUT] < input_beats) @(posedge clk);
    idle(delay);
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY before reset");
    if (u_mem.wr_bursts[WID_HARD] != 0 || u_mem.b_count[WID_CPL] != 0) begin
      fail("the job reached its output before the reset");
    end
    fork
      background_reader();
    join_none
    idle(3);
    reset_and_recover($urandom_range(16, 8));
  endtask

  task automatic test_reset_mid_burst();
    desc_t        d;
    reset_point_t point;

    point = u_case.reset_point(8, 16);
    start_rings(3, 3, 3);
    d = desc_decode_long(32'h5E_2000, 2);
    if (HARQ_EN) d.harq_mode = 2'd1;
    pool.attach_zero(d, 1'b0);
    void'(submit_zero(0, d));
    u_drv.doorbell(0);
    fork
      background_reader();
    join_none

    u_case.wait_reset_point(point, '1);
    reset_and_recover(point.cycles);
  endtask

  task automatic test_reset_idle();
    test_reg_reset();
    reset_and_recover($urandom_range(16, 8));
  endtask

  // ===========================================================================
  // Reset across a register access
  // ===========================================================================
  typedef enum int unsigned {
    CUT_AW,
    CUT_W,
    CUT_WRITE,
    CUT_B,
    CUT_AR,
    CUT_R
  } cut_t;

  // Holds one channel of a write or a read, waits for the named handshake or
  // response, and resets the block the given cycles after it. A subordinate
  // that takes AW or W only together with the other is reset with the held
  // access still presented.
  task automatic cut_access(input cut_t cut, input int unsigned delay, input int unsigned cycles);
    reg_value_t targets[$] = '{
        '{R_DEC_BASE_LO, 32'h1234_5680},
        '{R_DEC_BASE_HI, 32'h0000_0042},
        '{R_DEC_SIZE, 32'h0000_0005},
        '{R_DEC_CTRL, CTRL_ENABLE},
        '{R_DEC_PROD, 32'h0000_0001},
        '{R_ENC_SIZE, 32'h0000_0007},
        '{R_ENC_CTRL, CTRL_ENABLE},
        '{R_CPL_BASE_LO, 32'h0000_1000},
        '{R_CPL_SIZE, 32'h0000_0004},
        '{R_IRQ_MASK, 32'h0000_000F},
        '{R_COAL_TIMEOUT, 32'h0000_0100}
    };
    reg_value_t target = targets[$urandom_range(targets.size()-1, 0)];
    bit write = !(cut inside {CUT_AR, CUT_R});
    bit aw_seen = 1'b0;
    bit w_seen = 1'b0;
    bit hit = 1'b0;
    logic [31:0] data;
    logic [1:0] resp;

    u_axil.no_gap  = 1'b1;
    u_axil.hold_aw = cut == CUT_W;
    u_axil.hold_w  = cut == CUT_AW;
    u_axil.hold_b  = cut == CUT_B;
    u_axil.hold_r  = cut == CUT_R;
    fork
      begin
        if (write) u_axil.write(target.offset, target.value, 4'hF, resp);
        else u_axil.read(R_VERSION, data, resp);
      end
    join_none

    for (int n = 0; n < 64 && !hit; n++) begin
      @(posedge clk);
      aw_seen |= u_axil.awvalid && u_axil.awready;
      w_seen |= u_axil.wvalid && u_axil.wready;
      case (cut)
        CUT_AW:    hit = aw_seen;
        CUT_W:     hit = w_seen;
        CUT_WRITE: hit = aw_seen && w_seen;
        CUT_B:     hit = u_axil.bvalid;
        CUT_AR:    hit = u_axil.arvalid && u_axil.arready;
        CUT_R:     hit = u_axil.rvalid;
        default:   hit = 1'b0;
      endcase
    end
    if (!hit && !(cut inside {CUT_AW, CUT_W})) fail($sformatf("%s never came", cut.name()));
    note($sformatf(
         "%s %03h %s, reset %0d cycles after it for %0d cycles",
         cut.name(),
         write ? target.offset : R_VERSION,
         hit ? "reached" : "held",
         delay,
         cycles
         ));
    idle(delay);
    reset_and_recover(cycles);
  endtask

  task automatic test_reset_axil();
    int unsigned round = 0;
    for (int cut = CUT_AW; cut <= CUT_R; cut++) begin
      for (int unsigned delay = 0; delay < 4; delay++) begin
        cut_access(cut_t'(cut), delay, round == 0 ? 1 : $urandom_range(16, 1));
        round++;
      end
    end
  endtask

  // ===========================================================================
  // Reset sweep
  // ===========================================================================
  // Two K = 40 jobs with the CRC on, one stopping at its half-iteration limit
  // and one stopping early, with a reset a further cycle after the first input
  // read each time. Every reset must leave the block as section 2.2 gives it.
  task automatic test_reset_sweep();
    desc_t       at_limit;
    desc_t       early;
    int unsigned first = 0;
    int unsigned last = 400;
    int unsigned step = 1;
    int unsigned beats;

    void'($value$plusargs("reset_first=%d", first));
    void'($value$plusargs("reset_last=%d", last));
    void'($value$plusargs("reset_step=%d", step));
    // The rings stay set up across the resets, because recovery sets them up
    start_rings(3, 3, 3);
    for (int unsigned delay = first; delay <= last; delay += step) begin
      at_limit            = desc_decode_k40(32'h5E_3000 + delay, 0, 0);
      at_limit.crc_len    = 5'd8;
      at_limit.crc_poly   = 24'h00_009B;
      at_limit.half_limit = 6'd1;
      at_limit.min_half   = 6'd1;
      early               = at_limit;
      early.tag           = 32'h5E_4000 + delay;
      early.half_limit    = 6'd4;
      early.min_half      = 6'd2;
      pool.attach_zero(at_limit, 1'b0);
      pool.attach_zero(early, 1'b0);
      void'(submit_zero(0, at_limit));
      void'(submit_zero(0, early));
      beats = u_mem.rd_beats[RID_INPUT];
      u_drv.doorbell(0);
      while (u_mem.rd_beats[RID_INPUT] == beats) @(posedge clk);
      idle(delay);
      reset_and_recover($urandom_range(16, 8));
    end
  endtask

  // ===========================================================================
  // Port log
  // ===========================================================================
  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [8:0]  beats;
    logic [63:0] requested;
    logic [63:0] answered;
    logic [1:0]  resp;
  } write_burst_t;

  typedef struct packed {
    logic [3:0]  id;
    logic [63:0] addr;
    logic [8:0]  beats;
    logic [63:0] requested;
  } read_burst_t;

  typedef struct packed {
    logic [11:0] offset;
    logic [31:0] data;
    logic [63:0] accepted;
    logic [63:0] answered;
  } reg_access_t;

  typedef struct packed {
    logic [63:0] when;
    logic        level;
  } irq_edge_t;

  write_burst_t write_log    [      $];
  read_burst_t  read_log     [      $];
  int unsigned  write_open   [AXI_IDS] [$];
  int unsigned  write_answers[AXI_IDS] [$];
  reg_access_t  reg_write_log[      $];
  reg_access_t  reg_read_log [      $];
  irq_edge_t    irq_edges    [      $];

  // One monitor logs the ports of ptd_tb_top for every test, on the cycle
  // count that ptd_tb_top writes at the edge, so its cycles are those of the
  // interrupt reference. A burst is requested in the first cycle of its
  // valid, a register write is accepted in the later of its AW and W
  // handshakes and answered in the first cycle of its BVALID, and a register
  // read is accepted in its AR handshake. Responses are taken before
  // requests, so a response and a request of one cycle share it. Nothing but
  // irq is logged in reset, which holds cycle 0, so an answered cycle of 0
  // means no answer yet.
  initial begin
    bit                     aw_waiting;
    bit                     ar_waiting;
    longint unsigned        aw_since;
    longint unsigned        ar_since;
    bit                     reg_aw_open;
    bit                     reg_w_open;
    bit                     reg_b_open;
    logic            [11:0] reg_offset;
    logic            [31:0] reg_data;
    longint unsigned        reg_aw_at;
    longint unsigned        reg_w_at;
    int unsigned            reg_writes_open[$];
    int unsigned            reg_reads_open [$];
    logic                   irq_before;
    int unsigned            entry;

    aw_waiting  = 1'b0;
    ar_waiting  = 1'b0;
    reg_aw_open = 1'b0;
    reg_w_open  = 1'b0;
    reg_b_open  = 1'b0;
    irq_before  = 1'b0;
    forever begin
      @(posedge clk);
      if (ptd_tb_top.irq !== irq_before) begin
        irq_edges.push_back('{when: cycle, level: ptd_tb_top.irq});
        irq_before = ptd_tb_top.irq;
      end
      if (!ptd_tb_top.rst_n) begin
        restart_job_transfers();
        foreach (write_open[i]) write_open[i].delete();
        reg_writes_open.delete();
        reg_reads_open.delete();
        aw_waiting  = 1'b0;
        ar_waiting  = 1'b0;
        reg_aw_open = 1'b0;
        reg_w_open  = 1'b0;
        reg_b_open  = 1'b0;
        continue;
      end

      // AXI4 manager
      if (ptd_tb_top.m_axi_rsp.bvalid && ptd_tb_top.m_axi_req.bready) begin
        if (write_open[ptd_tb_top.m_axi_rsp.bid].size() == 0) begin
          fail("write response without a logged burst");
        end
        entry = write_open[ptd_tb_top.m_axi_rsp.bid].pop_front();
        write_log[entry].answered = cycle;
        write_log[entry].resp = ptd_tb_top.m_axi_rsp.bresp;
        write_answers[ptd_tb_top.m_axi_rsp.bid].push_back(entry);
      end

      if (ptd_tb_top.m_axi_req.awvalid && !aw_waiting) aw_since = cycle;
      aw_waiting = ptd_tb_top.m_axi_req.awvalid && !ptd_tb_top.m_axi_rsp.awready;
      if (ptd_tb_top.m_axi_req.awvalid && ptd_tb_top.m_axi_rsp.awready) begin
        write_open[ptd_tb_top.m_axi_req.awid].push_back(write_log.size());
        write_log.push_back('{ptd_tb_top.m_axi_req.awid, 64'(ptd_tb_top.m_axi_req.awaddr),
                            9'(ptd_tb_top.m_axi_req.awlen) + 9'd1, aw_since, 64'd0, RESP_OKAY});
      end

      if (ptd_tb_top.m_axi_req.arvalid && !ar_waiting) ar_since = cycle;
      ar_waiting = ptd_tb_top.m_axi_req.arvalid && !ptd_tb_top.m_axi_rsp.arready;
      if (ptd_tb_top.m_axi_req.arvalid && ptd_tb_top.m_axi_rsp.arready) begin
        read_log.push_back('{ptd_tb_top.m_axi_req.arid, 64'(ptd_tb_top.m_axi_req.araddr),
                           9'(ptd_tb_top.m_axi_req.arlen) + 9'd1, ar_since});
      end

      // AXI4-Lite subordinate
      if (ptd_tb_top.s_axil_rsp.rvalid && ptd_tb_top.s_axil_req.rready
          && reg_reads_open.size() != 0) begin
        entry = reg_reads_open.pop_front();
        reg_read_log[entry].data = ptd_tb_top.s_axil_rsp.rdata;
        reg_read_log[entry].answered = cycle;
      end
      if (ptd_tb_top.s_axil_req.arvalid && ptd_tb_top.s_axil_rsp.arready) begin
        reg_reads_open.push_back(reg_read_log.size());
        reg_read_log.push_back('{ptd_tb_top.s_axil_req.araddr, 32'h0, cycle, 64'd0});
      end

      if (ptd_tb_top.s_axil_req.awvalid && ptd_tb_top.s_axil_rsp.awready) begin
        reg_aw_open = 1'b1;
        reg_aw_at   = cycle;
        reg_offset  = ptd_tb_top.s_axil_req.awaddr;
      end
      if (ptd_tb_top.s_axil_req.wvalid && ptd_tb_top.s_axil_rsp.wready) begin
        reg_w_open = 1'b1;
        reg_w_at   = cycle;
        reg_data   = ptd_tb_top.s_axil_req.wdata;
      end
      if (reg_aw_open && reg_w_open) begin
        reg_writes_open.push_back(reg_write_log.size());
        reg_write_log.push_back('{reg_offset, reg_data, reg_aw_at > reg_w_at ? reg_aw_at : reg_w_at,
                                64'd0});
        reg_aw_open = 1'b0;
        reg_w_open  = 1'b0;
      end
      if (ptd_tb_top.s_axil_rsp.bvalid && !reg_b_open && reg_writes_open.size() != 0) begin
        entry = reg_writes_open.pop_front();
        reg_write_log[entry].answered = cycle;
      end
      reg_b_open = ptd_tb_top.s_axil_rsp.bvalid && !ptd_tb_top.s_axil_req.bready;
    end
  end

  // Completion writes answered so far, and one of them counted from 0
  function automatic int unsigned cpl_responses();
    return write_answers[WID_CPL].size();
  endfunction

  function automatic write_burst_t cpl_write(input int unsigned number);
    return write_log[write_answers[WID_CPL][number]];
  endfunction

  // ===========================================================================
  // Transfers of failed jobs
  // ===========================================================================
  // The transfers of a job run in stages, and a job that fails makes no
  // transfer of a stage after the one it failed in. A parameter or fetch
  // error allows none, a bad decode table only the table read, and a DMA
  // error the stage of the failed transfer.
  localparam int unsigned STAGE_NONE = 0;
  localparam int unsigned STAGE_TABLE = 1;
  localparam int unsigned STAGE_LOAD = 2;
  localparam int unsigned STAGE_WRITE_BACK = 3;
  localparam int unsigned STAGE_OUTPUT = 4;
  localparam int unsigned STAGE_UNKNOWN = 7;
  localparam int unsigned JOB_BUFFERS = 6;

  typedef struct packed {
    logic        write;
    logic [3:0]  id;
    logic [63:0] start;
    logic [31:0] bytes;
    logic [2:0]  stage;
  } job_buffer_t;

  typedef struct packed {
    logic [31:0]                   tag;
    logic                          ring;
    logic [15:0]                   index;
    logic [7:0]                    status;
    logic [7:0]                    detail;
    logic [2:0]                    last_stage;
    job_buffer_t [JOB_BUFFERS-1:0] buffers;
  } port_job_t;

  port_job_t port_jobs[$];

  int unsigned port_reads_from;
  int unsigned port_writes_from;

  // Jobs and bursts before the last reset were abandoned by it
  function automatic void restart_job_transfers();
    port_jobs.delete();
    port_reads_from  = read_log.size();
    port_writes_from = write_log.size();
  endfunction

  function automatic job_buffer_t job_buffer(input bit write, input int unsigned id,
                                             input logic [63:0] start, input int unsigned bytes,
                                             input int unsigned stage);
    return '{write: write, id: 4'(id), start: start, bytes: 32'(bytes), stage: 3'(stage)};
  endfunction

  function automatic int unsigned last_stage_of(input int ring, input int unsigned status,
                                                input int unsigned transfer);
    if (status == ST_OK) return STAGE_OUTPUT;
    if (status == ST_BAD_TABLE) return ring == 0 ? STAGE_TABLE : STAGE_LOAD;
    if (status != ST_DMA_ERR) return STAGE_NONE;
    case (transfer)
      XFER_TABLE:                            return ring == 0 ? STAGE_TABLE : STAGE_LOAD;
      XFER_INPUT, XFER_HARQ_RD, XFER_ENC_IN: return STAGE_LOAD;
      XFER_HARQ_WR:                          return STAGE_WRITE_BACK;
      XFER_HARD, XFER_SOFT, XFER_ENC_OUT:    return STAGE_OUTPUT;
      default:                               return STAGE_UNKNOWN;
    endcase
  endfunction

  // Buffers of a job as section 7 lists the addresses it uses
  function automatic void register_job(input int ring, input desc_bits_t desc,
                                       input record_t record);
    port_job_t          job = '0;
    int unsigned        k = int'(desc[8*'h04+8+:13]);
    int unsigned        memory = int'(desc[8*'h04+28+:2]);
    bit                 table_mode = desc[8*'h04+31];
    int unsigned        harq_mode = int'(desc[8*'h08+8+:2]);
    bit                 soft_out = desc[8*'h08+12];
    int unsigned        e = int'(desc[8*'h10+:16]);
    int unsigned        ncb = 3 * k + 4 * memory;
    logic        [63:0] in_addr = desc[8*'h20+:64];
    logic        [63:0] harq_addr = desc[8*'h28+:64];
    logic        [63:0] table_addr = desc[8*'h30+:64];
    logic        [63:0] out_addr = desc[8*'h38+:64];
    logic        [63:0] soft_addr = desc[8*'h40+:64];

    job.tag        = record[8*'h00+:32];
    job.ring       = 1'(ring);
    job.index      = record[8*'h08+:16];
    job.status     = record[8*'h04+:8];
    job.detail     = record[8*'h04+8+:8];
    job.last_stage = 3'(last_stage_of(ring, job.status, int'(job.detail[3:0])));
    if (ring == 0) begin
      if (table_mode) job.buffers[0] = job_buffer(0, RID_TABLE, table_addr, 2 * k, STAGE_TABLE);
      job.buffers[1] = job_buffer(0, RID_INPUT, in_addr, e, STAGE_LOAD);
      if (harq_mode == 2) job.buffers[2] = job_buffer(0, RID_HARQ, harq_addr, ncb, STAGE_LOAD);
      if (harq_mode != 0) begin
        job.buffers[3] = job_buffer(1, WID_HARQ, harq_addr, ncb, STAGE_WRITE_BACK);
      end
      job.buffers[4] = job_buffer(1, WID_HARD, out_addr, k / 8, STAGE_OUTPUT);
      if (soft_out) job.buffers[5] = job_buffer(1, WID_SOFT, soft_addr, k, STAGE_OUTPUT);
    end else begin
      job.buffers[0] = job_buffer(0, RID_ENC, in_addr, k / 8, STAGE_LOAD);
      if (table_mode) job.buffers[1] = job_buffer(0, RID_ENC, table_addr, 2 * k, STAGE_LOAD);
      job.buffers[2] = job_buffer(1, WID_ENC, out_addr, (e + 7) / 8, STAGE_OUTPUT);
    end
    port_jobs.push_back(job);
  endfunction

  function automatic bit buffer_hit(input job_buffer_t buffer, input bit write,
                                    input logic [3:0] id, input logic [63:0] addr,
                                    input logic [8:0] beats);
    longint unsigned first = addr & ~longint'(BEAT_BYTES - 1);
    longint unsigned stop = first + longint'(beats) * BEAT_BYTES;
    if (buffer.bytes == 0 || buffer.write != write || buffer.id != id) return 1'b0;
    return first < buffer.start + longint'(buffer.bytes) && buffer.start < stop;
  endfunction

  // A burst is excused when it also covers a buffer of a stage that some
  // job was allowed to reach, because neighbouring or shared buffers of
  // jobs that went on cannot be told apart by address
  function automatic bit burst_allowed(input bit write, input logic [3:0] id,
                                       input logic [63:0] addr, input logic [8:0] beats);
    job_buffer_t buffer;
    foreach (port_jobs[j]) begin
      for (int b = 0; b < JOB_BUFFERS; b++) begin
        buffer = port_jobs[j].buffers[b];
        if (buffer.stage <= port_jobs[j].last_stage && buffer_hit(buffer, write, id, addr, beats))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void check_burst(input port_job_t job, input bit write, input logic [3:0] id,
                                      input logic [63:0] addr, input logic [8:0] beats,
                                      input logic [63:0] requested);
    job_buffer_t buffer;
    string       direction;

    // Strings of a conditional operator are padded to the longer one
    if (write) direction = "write";
    else direction = "read";
    for (int b = 0; b < JOB_BUFFERS; b++) begin
      buffer = job.buffers[b];
      if (buffer.stage <= job.last_stage || !buffer_hit(buffer, write, id, addr, beats)) continue;
      if (burst_allowed(write, id, addr, beats)) continue;
      fail($sformatf(
           "tag %08h (ring %0d, index %0d) ended with status %0d detail %02h, then a %s burst of ID %0d at %012h in cycle %0d",
           job.tag,
           job.ring,
           job.index,
           job.status,
           job.detail,
           direction,
           id,
           addr,
           requested
           ));
    end
  endfunction

  // Every failed job of the run against the bursts since the last reset
  function automatic void check_job_transfers();
    int unsigned failed_jobs = 0;
    foreach (port_jobs[j]) begin
      if (port_jobs[j].last_stage == STAGE_OUTPUT) continue;

      // A record posted with its DETAIL masked names no transfer
      if (port_jobs[j].last_stage == STAGE_UNKNOWN) begin
        fail($sformatf(
             "tag %08h: DMA_ERR record with transfer %0d, no transfer of a job",
             port_jobs[j].tag,
             port_jobs[j].detail[3:0]
             ));
      end
      failed_jobs++;
      for (int n = int'(port_reads_from); n < read_log.size(); n++) begin
        check_burst(port_jobs[j], 1'b0, read_log[n].id, read_log[n].addr, read_log[n].beats,
                    read_log[n].requested);
      end
      for (int n = int'(port_writes_from); n < write_log.size(); n++) begin
        check_burst(port_jobs[j], 1'b1, write_log[n].id, write_log[n].addr, write_log[n].beats,
                    write_log[n].requested);
      end
    end
    if (failed_jobs == 0)
      fail($sformatf("no failed job among %0d to check transfers of", port_jobs.size()));
    note($sformatf(
         "transfers of %0d failed jobs checked against %0d read and %0d write bursts",
         failed_jobs,
         read_log.size() - port_reads_from,
         write_log.size() - port_writes_from
         ));
  endfunction

  // ===========================================================================
  // Write order on the port
  // ===========================================================================
  // Write buffers of a job
  localparam int unsigned BUF_HARQ = 0;
  localparam int unsigned BUF_OUT = 1;
  localparam int unsigned BUF_SOFT = 2;
  localparam int unsigned BUFFERS = 3;

  typedef struct packed {
    logic [31:0]              tag;
    logic                     encode;
    logic [BUFFERS-1:0][63:0] start;
    logic [BUFFERS-1:0][31:0] bytes;
  } job_writes_t;

  job_writes_t watched[$];

  function automatic int unsigned watch_job(input desc_t d);
    job_writes_t job = '0;
    job.tag    = d.tag;
    job.encode = d.op == 4'(OP_ENCODE);
    job.start[BUF_OUT] = d.out_addr;
    if (job.encode) begin
      job.bytes[BUF_OUT] = 32'((int'(d.e) + 7) / 8);
    end else begin
      job.bytes[BUF_OUT] = 32'(int'(d.k) / 8);
      if (d.harq_mode != 0) begin
        job.start[BUF_HARQ] = d.harq_addr;
        job.bytes[BUF_HARQ] = 32'(ncb_of(d));
      end
      if (d.soft_out) begin
        job.start[BUF_SOFT] = d.soft_addr;
        job.bytes[BUF_SOFT] = 32'(d.k);
      end
    end
    watched.push_back(job);
    return watched.size() - 1;
  endfunction

  function automatic int unsigned buffer_id(input job_writes_t job, input int unsigned buffer);
    if (buffer == BUF_HARQ) return WID_HARQ;
    if (buffer == BUF_SOFT) return WID_SOFT;
    return job.encode ? WID_ENC : WID_HARD;
  endfunction

  function automatic bit burst_hits(input write_burst_t burst, input job_writes_t job,
                                    input int unsigned buffer);
    longint unsigned first = burst.addr & ~longint'(BEAT_BYTES - 1);
    longint unsigned stop = first + longint'(burst.beats) * BEAT_BYTES;
    if (job.bytes[buffer] == 0 || int'(burst.id) != buffer_id(job, buffer)) return 1'b0;
    return first < job.start[buffer] + longint'(job.bytes[buffer]) && job.start[buffer] < stop;
  endfunction

  function automatic string buffer_name(input int unsigned buffer);
    if (buffer == BUF_HARQ) return "HARQ write-back";
    if (buffer == BUF_SOFT) return "soft output";
    return "output";
  endfunction

  // The job of a watched tag, or -1
  function automatic int watched_job(input logic [31:0] tag);
    foreach (watched[j]) if (watched[j].tag == tag) return j;
    return -1;
  endfunction

  // The cycle in which the record write that carries a slot was requested
  function automatic longint unsigned record_request(input int unsigned slot);
    longint unsigned addr = u_drv.record_address(slot);
    foreach (write_log[n]) begin
      if (write_log[n].id == 4'(WID_CPL) && write_log[n].addr <= addr &&
          addr < write_log[n].addr + longint'(write_log[n].beats) * CPL_BYTES) begin
        return write_log[n].requested;
      end
    end
    fail($sformatf("no record write carried slot %0d", slot));
    return 0;
  endfunction

  // Every record write is requested after the write responses of all data
  // writes of its jobs, and every output write of a HARQ job after the last
  // write response of its write-back. A job that completed OK has written
  // each of its buffers. The records of the run must not wrap the ring.
  function automatic void check_write_order(input int unsigned records);
    record_t         record;
    int              job;
    longint unsigned requested;
    longint unsigned written_back;
    int unsigned     bursts          [BUFFERS];
    longint unsigned closest = '1;
    longint unsigned record_gap = '1;
    int unsigned     checked = 0;

    if (records >= u_drv.cpl_size()) fail("write order check on a wrapped completion ring");
    for (int unsigned slot = 0; slot < records; slot++) begin
      record = u_mem.mem.read_record(u_drv.record_address(slot));
      job = watched_job(record[8*'h00+:32]);
      if (job < 0) continue;
      checked++;
      requested    = record_request(slot);
      written_back = 0;
      bursts       = '{0, 0, 0};
      foreach (write_log[n]) begin
        for (int unsigned b = 0; b < BUFFERS; b++) begin
          if (!burst_hits(write_log[n], watched[job], b)) continue;
          bursts[b]++;
          if (write_log[n].answered == 0 || write_log[n].answered >= requested) begin
            fail($sformatf(
                 "record of tag %08h requested in cycle %0d, %s burst at %012h answered in cycle %0d",
                 watched[job].tag,
                 requested,
                 buffer_name(
                     b
                 ),
                 write_log[n].addr,
                 write_log[n].answered
                 ));
          end
          if (requested - write_log[n].answered < record_gap) begin
            record_gap = requested - write_log[n].answered;
          end
          if (b == BUF_HARQ && write_log[n].answered > written_back) begin
            written_back = write_log[n].answered;
          end
        end
      end

      // Output writes of a HARQ job
      if (bursts[BUF_HARQ] != 0) begin
        foreach (write_log[n]) begin
          for (int unsigned b = BUF_OUT; b < BUFFERS; b++) begin
            if (!burst_hits(write_log[n], watched[job], b)) continue;
            if (write_log[n].requested <= written_back) begin
              fail($sformatf(
                   "tag %08h: %s burst at %012h requested in cycle %0d, write-back answered in cycle %0d",
                   watched[job].tag,
                   buffer_name(
                       b
                   ),
                   write_log[n].addr,
                   write_log[n].requested,
                   written_back
                   ));
            end
            if (write_log[n].requested - written_back < closest) begin
              closest = write_log[n].requested - written_back;
            end
          end
        end
      end

      if (record[8*'h04+:8] == 8'(ST_OK)) begin
        for (int unsigned b = 0; b < BUFFERS; b++) begin
          if (watched[job].bytes[b] != 0 && bursts[b] == 0) begin
            fail($sformatf(
                 "tag %08h completed OK without a %s write", watched[job].tag, buffer_name(b)));
          end
        end
      end
    end
    if (checked != watched.size()) begin
      fail($sformatf("%0d of %0d watched jobs found in the completion ring", checked, watched.size()
           ));
    end
    note($sformatf("write order of %0d jobs checked, %0d bursts logged", checked, write_log.size()
         ));
    if (record_gap != '1)
      note($sformatf("closest record write: %0d cycles after a data response", record_gap));
    if (closest != '1)
      note($sformatf("closest output write: %0d cycles after the write-back", closest));
  endfunction

  // No write of the given buffers of a job reached the port
  function automatic void expect_no_writes(input int unsigned job, input bit harq,
                                           input string what);
    foreach (write_log[n]) begin
      for (int unsigned b = 0; b < BUFFERS; b++) begin
        if (b == BUF_HARQ && !harq) continue;
        if (burst_hits(write_log[n], watched[job], b)) begin
          fail($sformatf(
               "tag %08h after a failed %s: %s burst at %012h in cycle %0d",
               watched[job].tag,
               what,
               buffer_name(
                   b
               ),
               write_log[n].addr,
               write_log[n].requested
               ));
        end
      end
    end
  endfunction

  // ===========================================================================
  // Jobs of the write order tests
  // ===========================================================================
  function automatic desc_t desc_decode_k1024(input logic [31:0] tag);
    desc_t d = desc_decode_k40(tag, 0, 0);
    d.k       = 13'd1024;
    d.windows = 4'd0;
    d.f1      = 13'd31;
    d.f2      = 13'd64;
    d.e       = 16'd3084;
    return d;
  endfunction

  // K = 256 in table mode, where F1 and F2 are not checked
  function automatic desc_t desc_table_k256(input logic [31:0] tag, input int ring);
    desc_t d = ring == 0 ? desc_decode_k40(tag, 0, 0) : desc_encode_k40(tag);
    d.k         = 13'd256;
    d.e         = 16'd780;
    d.ilv_table = 1'b1;
    return d;
  endfunction

  // Zero-data job with checked outputs, watched on the port
  function automatic void post_watched(input int ring, input desc_t d);
    pool.attach_zero(d, 1'b1);
    void'(watch_job(d));
    void'(submit_zero(ring, d));
  endfunction

  // ===========================================================================
  // Combining behind failed write-backs
  // ===========================================================================
  // A long storing job fails its write-back halfway, with bursts of it still
  // unanswered, while short combining jobs on the same buffer wait behind it.
  // A long combining job on the buffer then fails the same way. Every job
  // must complete, and no job reads the buffer before the last response of
  // the write-back ahead of it (the manager checker holds this for every
  // pair, the test for the first).
  task automatic post_chained(input logic [31:0] tag, input longint unsigned harq);
    desc_t d = desc_decode_k40(tag, 0, 0);
    d.harq_mode = 2'd2;
    pool.attach_zero(d, 1'b1);
    d.harq_addr = harq;
    void'(submit_zero(0, d));
  endtask

  task automatic test_harq_wb_fail_chain();
    localparam int unsigned FAIL_AT = 9000;
    desc_t           d;
    longint unsigned harq;
    int unsigned     bytes;
    int unsigned     long_jobs    [$];
    longint unsigned read_at;
    longint unsigned last_answer;
    int unsigned     first_bursts;
    int unsigned     failures;
    int unsigned     starts;

    if (!HARQ_EN) fail("harq_wb_fail_chain needs the HARQ option");
    u_mem.wr_latency_min = 1000;
    u_mem.wr_latency_max = 2000;
    start_rings(4, 4, 5);

    // Long store, write-back fails
    d = desc_decode_long(32'hC7_0000, 1);
    d.harq_mode = 2'd1;
    pool.attach_zero(d, 1'b0);
    bytes = ncb_of(d);
    d.harq_addr = pool.alloc_checked(bytes, 8'h00, 8'h00);
    harq = d.harq_addr;
    long_jobs.push_back(watch_job(d));
    post_error_job(d, 0, 1'b1, harq + FAIL_AT, 1, RESP_SLVERR, XFER_HARQ_WR, 2);

    // Short combining jobs, then a long one that fails its write-back too
    post_chained(32'hC7_0001, harq);
    post_chained(32'hC7_0002, harq);
    d = desc_decode_long(32'hC7_0003, 1);
    d.harq_mode = 2'd2;
    pool.attach_zero(d, 1'b0);
    d.harq_addr = harq;
    long_jobs.push_back(watch_job(d));
    void'(u_drv.post(
        0,
        desc_pack(
            d
        ),
        record_error(
            d.tag, 0, u_drv.next_index(0), ST_DMA_ERR, xfer_detail(XFER_HARQ_WR, RESP_SLVERR), 2)
    ));
    post_chained(32'hC7_0004, harq);
    void'(post_plain(0, 32'hC7_0005));
    u_drv.doorbell(0);
    finish_jobs();

    // No output write after a failed write-back
    foreach (long_jobs[i]) expect_no_writes(long_jobs[i], 1'b0, "HARQ write-back");

    // The first read of the buffer follows every response of the first
    // write-back, whose bursts end where the next write-back starts again
    read_at = 0;
    foreach (read_log[n]) begin
      if (read_log[n].id == 4'(RID_HARQ) &&
          read_log[n].addr >= (harq & ~longint'(BEAT_BYTES - 1)) &&
          read_log[n].addr < harq + longint'(bytes)) begin
        read_at = read_log[n].requested;
        break;
      end
    end
    if (read_at == 0) fail("the shared HARQ buffer was never read");
    first_bursts = 0;
    failures     = 0;
    starts       = 0;
    last_answer  = 0;
    foreach (write_log[n]) begin
      if (!burst_hits(write_log[n], watched[long_jobs[0]], BUF_HARQ)) continue;
      if ((write_log[n].addr & ~longint'(BEAT_BYTES - 1))
          == (harq & ~longint'(BEAT_BYTES - 1))) begin
        starts++;
      end
      if (starts == 2) break;
      first_bursts++;
      if (write_log[n].resp != RESP_OKAY) failures++;
      if (write_log[n].answered > last_answer) last_answer = write_log[n].answered;
      if (write_log[n].answered == 0 || write_log[n].answered >= read_at) begin
        fail($sformatf(
             "HARQ read requested in cycle %0d, write-back burst at %012h answered in cycle %0d",
             read_at,
             write_log[n].addr,
             write_log[n].answered
             ));
      end
    end
    if (failures == 0) fail("the first write-back had no failed burst");
    note($sformatf(
         "first write-back: %0d bursts, %0d failed, last answered %0d cycles before the next read",
         first_bursts,
         failures,
         read_at - last_answer
         ));
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // Table read behind the write-back of an earlier job on its HARQ buffer
  // ===========================================================================
  // A storing QPP job finds both channel-store halves free, so its token
  // leaves the load stage while its write-back runs. A table-mode combining
  // job on the same HARQ buffer follows it. Section 4.4 of the specification
  // starts no read of the later job before the last write response of the
  // earlier job's write-back, and the table read is a read of that job.
  task automatic test_harq_wb_table_read();
    desc_t           first;
    desc_t           later;
    longint unsigned harq;
    longint unsigned last_answer;
    longint unsigned table_at;
    int unsigned     starts;

    if (!HARQ_EN || !TABLE_EN) fail("harq_wb_table_read needs the HARQ and table options");
    u_mem.wr_latency_min = 400;
    u_mem.wr_latency_max = 600;
    start_rings(4, 4, 5);

    first           = desc_table_k256(32'hCB_0000, 0);
    first.ilv_table = 1'b0;
    first.f1        = 13'd15;
    first.f2        = 13'd32;
    pool.attach_zero(first, 1'b1);
    first.harq_mode = 2'd1;
    harq            = pool.alloc_checked(ncb_of(first), 8'h00, 8'h00);
    first.harq_addr = harq;
    void'(submit_zero(0, first));

    later           = desc_table_k256(32'hCB_0001, 0);
    later.harq_mode = 2'd2;
    pool.attach_zero(later, 1'b1);
    later.harq_addr = harq;
    void'(submit_zero(0, later));
    u_drv.doorbell(0);
    finish_jobs();

    // Bursts of the first write-back, up to the start of the second
    last_answer = 0;
    starts      = 0;
    foreach (write_log[n]) begin
      if (int'(write_log[n].id) != WID_HARQ) continue;
      if (write_log[n].addr >> $clog2(BEAT_BYTES) == harq >> $clog2(BEAT_BYTES)) starts++;
      if (starts == 2) break;
      if (write_log[n].answered == 0) fail("a burst of the first write-back was never answered");
      if (write_log[n].answered > last_answer) last_answer = write_log[n].answered;
    end
    if (last_answer == 0) fail("the first job wrote no HARQ buffer");

    table_at = 0;
    foreach (read_log[n]) begin
      if (int'(read_log[n].id) == RID_TABLE) begin
        table_at = read_log[n].requested;
        break;
      end
    end
    if (table_at == 0) fail("the later job read no table");
    if (table_at <= last_answer) begin
      fail($sformatf(
           "table read of the later job requested in cycle %0d, before the last write-back response of the earlier job in cycle %0d",
           table_at,
           last_answer
           ));
    end
    note($sformatf(
         "table read %0d cycles after the last write-back response", table_at - last_answer));
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // Output writes behind the write-back of their job
  // ===========================================================================
  // Every job combines a HARQ buffer of 16s with zero LLRs, so it writes back
  // 16s and decides every bit 0. Its hard decisions lie inside its own HARQ
  // buffer at a random offset, and they are the bytes that must remain there.
  function automatic longint unsigned alloc_harq_around(input desc_t d, input int unsigned offset,
                                                        input logic [7:0] value);
    int unsigned     ncb = ncb_of(d);
    int unsigned     out = int'(d.k) / 8;
    longint unsigned addr = pool.alloc(ncb);
    u_mem.mem.fill(addr - GUARD_BYTES, GUARD_BYTES, GUARD_FILL);
    u_mem.mem.fill(addr, ncb, value);
    u_mem.mem.fill(addr + longint'(ncb), GUARD_BYTES, GUARD_FILL);
    pool.regions.push_back('{addr - GUARD_BYTES, 32'(GUARD_BYTES), GUARD_FILL});
    pool.regions.push_back('{addr + longint'(ncb), 32'(GUARD_BYTES), GUARD_FILL});
    if (offset != 0) pool.regions.push_back('{addr, 32'(offset), value});
    pool.regions.push_back('{addr + longint'(offset), 32'(out), 8'h00});
    if (offset + out < ncb) begin
      pool.regions.push_back('{addr + longint'(offset + out), 32'(ncb - offset - out), value});
    end
    return addr;
  endfunction

  task automatic test_harq_out_order();
    localparam int unsigned JOBS = 12;
    localparam logic [7:0] HARQ_VALUE = 8'h10;
    desc_t       d;
    int unsigned offset;

    if (!HARQ_EN) fail("harq_out_order needs the HARQ option");
    u_mem.wr_latency_min = 100;
    u_mem.wr_latency_max = 600;
    start_rings(5, 5, 6);
    for (int n = 0; n < JOBS; n++) begin
      d = n % 3 == 2 ? desc_decode_k1024(32'hC8_0000 + n) : desc_decode_k40(32'hC8_0000 + n, 0, 0);
      d.harq_mode = 2'd2;
      d.soft_out = SOFT_OUT_EN && n % 2 == 1;
      d.in_addr = pool.alloc(int'(d.e));
      u_mem.mem.fill(d.in_addr, int'(d.e), 8'h00);
      offset      = $urandom_range(ncb_of(d) - int'(d.k) / 8, 0);
      d.harq_addr = alloc_harq_around(d, offset, HARQ_VALUE);
      d.out_addr  = d.harq_addr + longint'(offset);
      if (d.soft_out) d.soft_addr = pool.alloc(int'(d.k));
      void'(watch_job(d));
      void'(submit_zero(0, d));
      if (n % 4 == 3) u_drv.doorbell(0);
    end
    finish_jobs();
    check_write_order(u_drv.consumed);
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // Records behind the data writes of their jobs
  // ===========================================================================
  task automatic test_cpl_after_data();
    localparam int unsigned JOBS = 48;
    desc_t       d;
    int unsigned kind;
    int          ring;

    u_mem.wr_latency_min = 1;
    u_mem.wr_latency_max = 500;
    start_rings(6, 6, 6);
    for (int n = 0; n < JOBS; n++) begin
      kind = $urandom_range(5, 0);
      if (ENCODER_EN && kind >= 4) begin
        ring = 1;
        d = desc_encode_k40(32'hC9_0000 + n);
        if (kind == 5) begin
          d.k  = 13'd1024;
          d.f1 = 13'd31;
          d.f2 = 13'd64;
          d.e  = 16'd3084;
        end
      end else begin
        ring = 0;
        d = kind % 2 == 1 ? desc_decode_k1024(32'hC9_0000 + n) :
            desc_decode_k40(32'hC9_0000 + n, 0, 0);
        d.harq_mode = HARQ_EN ? 2'($urandom_range(2, 0)) : 2'd0;
        d.soft_out = SOFT_OUT_EN && $urandom_range(1, 0) == 1;
      end
      post_watched(ring, d);
      if (n % 6 == 5) begin
        u_drv.doorbell(0);
        u_drv.doorbell(1);
      end
    end
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    finish_jobs();
    check_write_order(u_drv.consumed);
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // A failed table read after a bad entry
  // ===========================================================================
  // The bad entry lies in the first beat of the table and the read error in
  // the last, so the check has seen the entry when the error arrives.
  function automatic void set_table_entry(input desc_t d, input int unsigned entry,
                                          input logic [15:0] value);
    u_mem.mem.write_byte(d.table_addr + longint'(2 * entry), value[7:0]);
    u_mem.mem.write_byte(d.table_addr + longint'(2 * entry + 1), value[15:8]);
  endfunction

  task automatic post_table_error(input desc_t d, input int ring, input logic [1:0] resp);
    post_error_job(d, ring, 1'b0, d.table_addr + 2 * longint'(d.k) - 1, 1, resp, XFER_TABLE, 0);
  endtask

  task automatic post_bad_table(input desc_t d, input int ring);
    void'(u_drv.post(
        ring,
        desc_pack(
            d
        ),
        record_error(
            d.tag, ring, u_drv.next_index(ring), ST_BAD_TABLE, 0, 0
        ),
        ~DETAIL_BITS
    ));
  endtask

  task automatic test_table_err_bad_entry();
    desc_t d;

    if (!TABLE_EN || !ENCODER_EN) fail("table_err_bad_entry needs the table and encoder options");
    start_rings(5, 5, 6);
    for (int ring = 0; ring < 2; ring++) begin
      // Entry 0 out of range; a storing decode job leaves its HARQ buffer
      d = ring == 0 ? desc_decode_k40(32'hCA_0000, 0, 0) : desc_encode_k40(32'hCA_0100);
      d.ilv_table = 1'b1;
      d.harq_mode = ring == 0 && HARQ_EN ? 2'd1 : 2'd0;
      pool.attach_zero(d, 1'b0);
      if (d.harq_mode != 0) d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      set_table_entry(d, 0, ring == 0 ? 16'(d.k) : 16'hFFFF);
      post_table_error(d, ring, RESP_SLVERR);
      void'(post_plain(ring, 32'hCA_0001 + 32'h100 * ring));

      // Entry 1 repeats entry 0
      d = desc_table_k256(32'hCA_0002 + 32'h100 * ring, ring);
      pool.attach_zero(d, 1'b0);
      set_table_entry(d, 1, 16'h0000);
      post_table_error(d, ring, RESP_DECERR);
      void'(post_plain(ring, 32'hCA_0003 + 32'h100 * ring));

      // The same faults without the read error
      d = ring == 0 ? desc_decode_k40(32'hCA_0004, 0, 0) : desc_encode_k40(32'hCA_0104);
      d.ilv_table = 1'b1;
      pool.attach_zero(d, 1'b0);
      set_table_entry(d, 0, ring == 0 ? 16'(d.k) : 16'hFFFF);
      post_bad_table(d, ring);
      d = desc_table_k256(32'hCA_0005 + 32'h100 * ring, ring);
      pool.attach_zero(d, 1'b0);
      set_table_entry(d, 1, 16'h0000);
      post_bad_table(d, ring);
      void'(post_plain(ring, 32'hCA_0006 + 32'h100 * ring));
      u_drv.doorbell(ring);
    end
    finish_jobs();
  endtask

  // ===========================================================================
  // No transfer after a failed one
  // ===========================================================================
  // Jobs fail on each read they make and on the HARQ write-back, each one
  // followed by a good job. A job whose read fails writes none of its
  // buffers, and one whose write-back fails writes no output.
  task automatic test_no_xfer_after_err();
    desc_t       d;
    int unsigned read_failed[$];
    int unsigned wb_failed  [$];

    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 200;
    start_rings(5, 5, 6);

    // Input read of a job that would store and write soft output
    d = desc_decode_k40(32'hCB_0000, 0, 0);
    d.harq_mode = HARQ_EN ? 2'd1 : 2'd0;
    d.soft_out = SOFT_OUT_EN;
    pool.attach_zero(d, 1'b0);
    if (HARQ_EN) d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
    read_failed.push_back(watch_job(d));
    post_error_job(d, 0, 1'b0, d.in_addr + 40, 1, RESP_SLVERR, XFER_INPUT, 0);
    post_watched(0, desc_decode_k40(32'hCB_0001, 0, 0));

    // First burst of a long input read
    d = desc_decode_k1024(32'hCB_0002);
    d.soft_out = SOFT_OUT_EN;
    pool.attach_zero(d, 1'b0);
    read_failed.push_back(watch_job(d));
    post_error_job(d, 0, 1'b0, d.in_addr, 1, RESP_DECERR, XFER_INPUT, 0);
    post_watched(0, desc_decode_k1024(32'hCB_0003));

    if (HARQ_EN) begin
      // HARQ read of a combining job
      d = desc_decode_k40(32'hCB_0004, 0, 0);
      d.harq_mode = 2'd2;
      d.soft_out = SOFT_OUT_EN;
      pool.attach_zero(d, 1'b0);
      d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      read_failed.push_back(watch_job(d));
      post_error_job(d, 0, 1'b0, d.harq_addr + 100, 1, RESP_DECERR, XFER_HARQ_RD, 0);
      post_watched(0, desc_decode_k40(32'hCB_0005, 0, 0));

      // Write-back of a storing job with soft output
      d = desc_decode_k40(32'hCB_0006, 0, 0);
      d.harq_mode = 2'd1;
      d.soft_out = SOFT_OUT_EN;
      pool.attach_zero(d, 1'b0);
      wb_failed.push_back(watch_job(d));
      post_error_job(d, 0, 1'b1, d.harq_addr + 50, 1, RESP_SLVERR, XFER_HARQ_WR, 2);
      post_watched(0, desc_decode_k40(32'hCB_0007, 0, 0));
    end

    if (TABLE_EN) begin
      // Table read of a storing job
      d = desc_decode_k40(32'hCB_0008, 0, 0);
      d.ilv_table = 1'b1;
      d.harq_mode = HARQ_EN ? 2'd1 : 2'd0;
      d.soft_out = SOFT_OUT_EN;
      pool.attach_zero(d, 1'b0);
      if (HARQ_EN) d.harq_addr = pool.alloc_checked(ncb_of(d), HARQ_FILL, HARQ_FILL);
      read_failed.push_back(watch_job(d));
      post_error_job(d, 0, 1'b0, d.table_addr + 10, 1, RESP_SLVERR, XFER_TABLE, 0);
      post_watched(0, desc_decode_k40(32'hCB_0009, 0, 0));
    end
    u_drv.doorbell(0);

    if (ENCODER_EN) begin
      // Encoder input read, and table read of a table-mode job
      d = desc_encode_k40(32'hCB_0100);
      pool.attach_zero(d, 1'b0);
      read_failed.push_back(watch_job(d));
      post_error_job(d, 1, 1'b0, d.in_addr + 2, 1, RESP_DECERR, XFER_ENC_IN, 0);
      post_watched(1, desc_encode_k40(32'hCB_0101));
      if (TABLE_EN) begin
        d = desc_encode_k40(32'hCB_0102);
        d.ilv_table = 1'b1;
        pool.attach_zero(d, 1'b0);
        read_failed.push_back(watch_job(d));
        post_error_job(d, 1, 1'b0, d.table_addr + 79, 1, RESP_SLVERR, XFER_TABLE, 0);
        post_watched(1, desc_encode_k40(32'hCB_0103));
      end
      u_drv.doorbell(1);
    end
    finish_jobs();

    foreach (read_failed[i]) expect_no_writes(read_failed[i], 1'b1, "read");
    foreach (wb_failed[i]) expect_no_writes(wb_failed[i], 1'b0, "HARQ write-back");
    check_write_order(u_drv.consumed);
    u_mem.wr_latency_min = 20;
    u_mem.wr_latency_max = 60;
  endtask

  // ===========================================================================
  // STATUS.BUSY around doorbells
  // ===========================================================================
  localparam int unsigned BUSY_DEC_LOG2 = 4;
  localparam int unsigned BUSY_ENC_LOG2 = 3;
  localparam int unsigned BUSY_ROUNDS_MIN = 16;
  localparam int unsigned BUSY_ROUNDS_MAX = 64;

  typedef struct packed {
    int unsigned reads;
    int unsigned set;
    int unsigned clear;
    int unsigned open;
    int unsigned first_set;
    int unsigned last_set;
    int unsigned first_clear;
    int unsigned before_write;
    int unsigned wrong;
    int unsigned latest;
  } busy_tally_t;

  localparam int unsigned BUSY_TAIL = 8;

  string       busy_first_error;
  int unsigned busy_tail_set       [BUSY_TAIL];
  int unsigned busy_tail_clear     [BUSY_TAIL];
  bit          busy_polling = 1'b0;

  // Events of the port log. A descriptor read counts from the first cycle of
  // its ARVALID, a record from the cycle of its write response and a register
  // write from the first cycle of its BVALID, in which it takes effect.
  function automatic bit busy_fetch(input read_burst_t burst);
    return burst.id == 4'(RID_DESC);
  endfunction

  function automatic int busy_fetch_ring(input read_burst_t burst);
    longint unsigned ring_bytes = longint'(DESC_BYTES) << BUSY_DEC_LOG2;
    return burst.addr >= DEC_RING && burst.addr < DEC_RING + ring_bytes ? 0 : 1;
  endfunction

  function automatic int busy_fetch_count(input read_burst_t burst);
    return int'(burst.beats) / 4;
  endfunction

  // CPL_PROD passes the first record of a write 4 cycles after its write
  // response and each further one a cycle later, and BUSY clears with it.
  // Responses count at most every second cycle, and a record passes no
  // earlier than a cycle after the one before it (section 6).
  localparam int unsigned BUSY_PROD_LAG = 4;
  localparam int unsigned BUSY_RSP_SPACING = 2;

  // Records passed by cycle c, and the cycle in which the last of them passed
  function automatic int busy_passed(input longint unsigned c, output longint unsigned last);
    longint unsigned taken;
    longint unsigned counted = 0;
    longint unsigned due;
    int              count = 0;
    last = 0;
    for (int unsigned n = 0; n < cpl_responses(); n++) begin
      taken = cpl_write(n).answered;
      if (n != 0 && taken < counted + BUSY_RSP_SPACING) taken = counted + BUSY_RSP_SPACING;
      counted = taken;
      due = taken + BUSY_PROD_LAG;
      for (int unsigned r = 0; r < cpl_write(n).beats; r++) begin
        if (count != 0 && due <= last) due = last + 1;
        if (due > c) return count;
        last = due;
        count++;
      end
    end
    return count;
  endfunction

  // Descriptors read from the start of their read up to cycle c, less the
  // records CPL_PROD has passed by cycle c
  function automatic int busy_outstanding(input longint unsigned c);
    int              count = 0;
    longint unsigned last;
    foreach (read_log[i]) begin
      if (busy_fetch(read_log[i]) && read_log[i].requested <= c) begin
        count += busy_fetch_count(read_log[i]);
      end
    end
    count -= busy_passed(c, last);
    return count;
  endfunction

  // Descriptors that an enabled ring may start to read in cycle c. A write
  // counts from the cycle in which it takes effect, where a read may return
  // either value.
  function automatic int busy_fetchable(input longint unsigned c);
    int          posted    [2] = '{0, 0};
    int unsigned prod      [2] = '{0, 0};
    bit          enabled   [2] = '{1'b0, 1'b0};
    int unsigned size      [2] = '{1 << BUSY_DEC_LOG2, 1 << BUSY_ENC_LOG2};
    int          count = 0;
    foreach (reg_write_log[i]) begin
      if (reg_write_log[i].answered == 0) continue;
      if (reg_write_log[i].answered > c) break;
      for (int r = 0; r < 2; r++) begin
        if (reg_write_log[i].offset == ring_reg(r, OFS_CTRL)) begin
          enabled[r] = reg_write_log[i].data[0];
        end
        if (reg_write_log[i].offset == ring_reg(r, OFS_PROD)) begin
          posted[r] += int'((int'(reg_write_log[i].data[15:0]) + size[r] - prod[r]) % size[r]);
          prod[r] = int'(reg_write_log[i].data[15:0]);
        end
      end
    end
    foreach (read_log[i]) begin
      if (busy_fetch(read_log[i]) && read_log[i].requested <= c) begin
        posted[busy_fetch_ring(read_log[i])] -= busy_fetch_count(read_log[i]);
      end
    end
    for (int r = 0; r < 2; r++) if (enabled[r]) count += posted[r];
    return count;
  endfunction

  // Cycle before the one in which CPL_PROD passed the last record by cycle c
  function automatic longint unsigned busy_last_record(input longint unsigned c);
    longint unsigned last;
    if (busy_passed(c, last) == 0) return 0;
    return last - 1;
  endfunction

  // Events before cycle c, for the failure message
  function automatic string busy_context(input longint unsigned c);
    longint unsigned record = 0;
    longint unsigned fetch = 0;
    longint unsigned write = 0;
    longint unsigned read_set = 0;
    longint unsigned read_clear = 0;
    for (int unsigned n = 0; n < cpl_responses(); n++) begin
      if (cpl_write(n).answered < c) record = cpl_write(n).answered;
    end
    foreach (read_log[i]) begin
      if (busy_fetch(read_log[i]) && read_log[i].requested <= c) fetch = read_log[i].requested;
    end
    foreach (reg_write_log[i]) begin
      if (reg_write_log[i].answered != 0 && reg_write_log[i].answered <= c) begin
        write = reg_write_log[i].answered;
      end
    end
    foreach (reg_read_log[i]) begin
      if (reg_read_log[i].offset != R_STATUS || reg_read_log[i].answered == 0) continue;
      if (reg_read_log[i].accepted < c && reg_read_log[i].data[0]) begin
        read_set = reg_read_log[i].accepted;
      end
      if (reg_read_log[i].accepted < c && !reg_read_log[i].data[0]) begin
        read_clear = reg_read_log[i].accepted;
      end
    end
    return $sformatf(
        "last record response in cycle %0d, last descriptor read from cycle %0d, last register write in cycle %0d, earlier reads set in cycle %0d and clear in cycle %0d",
        record,
        fetch,
        write,
        read_set,
        read_clear
    );
  endfunction

  // BUSY must be set while a descriptor is between the start of its read and
  // CPL_PROD passing its record, and clear while none is and no enabled
  // ring holds a descriptor not yet read. Reads in the cycles that bound the
  // set span are counted, so the run can tell whether it hit them.
  function automatic busy_tally_t check_busy_reads();
    busy_tally_t            tally = '0;
    longint unsigned        c;
    logic            [31:0] value;
    int                     outstanding;
    longint unsigned        tail;
    busy_first_error = "";
    busy_tail_set    = '{default: 0};
    busy_tail_clear  = '{default: 0};
    foreach (reg_read_log[i]) begin
      if (reg_read_log[i].offset != R_STATUS || reg_read_log[i].answered == 0) continue;
      c     = reg_read_log[i].accepted;
      value = reg_read_log[i].data;
      tally.reads++;
      if (value[31:1] != 0)
        fail($sformatf("STATUS %08h in cycle %0d: unlisted bits set", value, c));
      outstanding = busy_outstanding(c);
      if (outstanding > 0) begin
        tally.set++;
        if (!value[0]) begin
          tally.wrong++;
          if (busy_first_error == "") begin
            busy_first_error = $sformatf(
                "STATUS.BUSY clear in cycle %0d with %0d descriptors between the start of their read and CPL_PROD passing their record (%s)",
                c,
                outstanding,
                busy_context(
                    c
                )
            );
          end
        end
        if (busy_outstanding(c - 1) == 0) tally.first_set++;
        if (busy_outstanding(c + 1) == 0) tally.last_set++;
      end else if (busy_fetchable(c) == 0) begin
        tally.clear++;
        tail = c - busy_last_record(c);
        if (tail <= BUSY_TAIL) begin
          if (value[0]) busy_tail_set[3'(tail-1)]++;
          else busy_tail_clear[3'(tail-1)]++;
        end
        if (value[0]) begin
          tally.wrong++;
          if (c - busy_last_record(c) - 1 > tally.latest)
            tally.latest = 32'(c - busy_last_record(c) - 1);
          if (busy_first_error == "") begin
            busy_first_error = $sformatf(
                "STATUS.BUSY set in cycle %0d with every record passed by CPL_PROD and nothing to read (%s)",
                c,
                busy_context(
                    c
                )
            );
          end
        end
        if (busy_outstanding(c - 1) > 0) tally.first_clear++;
        if (busy_fetchable(c + 1) > 0) tally.before_write++;
      end else begin
        tally.open++;
      end
    end
    return tally;
  endfunction

  function automatic int unsigned busy_records_answered();
    int unsigned count = 0;
    for (int unsigned n = 0; n < cpl_responses(); n++) begin
      if (cpl_write(n).resp !== RESP_OKAY) fail("record write failed in the BUSY test");
      count += int'(cpl_write(n).beats);
    end
    return count;
  endfunction

  task automatic busy_poller();
    logic [31:0] data;
    logic [ 1:0] resp;
    while (busy_polling) begin
      u_axil.read(R_STATUS, data, resp);
      if (resp !== RESP_OKAY) fail($sformatf("STATUS read returned %s", resp_name(resp)));
    end
  endtask

  task automatic busy_poll_start();
    busy_polling = 1'b1;
    fork
      busy_poller();
    join_none
  endtask

  task automatic busy_poll_stop();
    busy_polling = 1'b0;
    while (u_axil.reads_done != u_axil.reads_asked) @(posedge clk);
  endtask

  // Polls STATUS until every record of the round has its write response and
  // a little beyond, then checks the records
  task automatic busy_round_end(input int unsigned records, input int unsigned extra);
    longint unsigned start = cycle;
    while (busy_records_answered() < records) begin
      if (cycle - start > JOB_TIMEOUT) fail($sformatf("%0d records never answered", records));
      @(posedge clk);
    end
    idle(extra);
    busy_poll_stop();
    u_drv.wait_records(records, JOB_TIMEOUT);
  endtask

  task automatic test_status_busy();
    busy_tally_t     tally;
    longint unsigned enabled_at;
    int unsigned     records = 0;
    int unsigned     round;

    u_axil.no_gap = 1'b1;
    u_drv.setup_ring(0, DEC_RING, BUSY_DEC_LOG2);
    u_drv.setup_ring(1, ENC_RING, BUSY_ENC_LOG2);
    u_drv.setup_completion(CPL_RING, 6);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << 6, 8'h00);

    // Doorbell on a disabled ring, then ENABLE of an empty ring and of the
    // ring that holds the descriptors
    busy_poll_start();
    idle(40);
    void'(post_plain(0, 32'hB5_0000));
    void'(post_bad(0, 32'hB5_0001));
    u_drv.doorbell(0);
    idle(300);
    u_drv.enable_ring(1, 1'b1);
    idle(100);
    u_drv.enable_ring(0, 1'b1);
    enabled_at = reg_write_log[reg_write_log.size()-1].answered;
    records += 2;
    busy_round_end(records, 60);
    foreach (read_log[i]) begin
      if (busy_fetch(read_log[i]) && read_log[i].requested < enabled_at) begin
        fail($sformatf(
             "descriptor read in cycle %0d, ENABLE set in cycle %0d",
             read_log[i].requested,
             enabled_at
             ));
      end
    end

    // Rounds shift the doorbell against the polls until a read has landed on
    // each bound of the set span
    round = 0;
    do begin
      busy_poll_start();
      idle(20 + round % 7);
      case (round % 4)
        0: begin
          void'(post_bad(0, 32'hB5_1000 + 32'(round)));
          u_drv.doorbell(0);
          records += 1;
        end
        1: begin
          void'(post_plain(0, 32'hB5_2000 + 32'(round)));
          u_drv.doorbell(0);
          records += 1;
        end
        2: begin
          void'(post_plain(1, 32'hB5_3000 + 32'(round)));
          u_drv.doorbell(1);
          records += 1;
        end
        default: begin
          void'(post_plain(0, 32'hB5_4000 + 32'(round)));
          void'(post_bad(0, 32'hB5_5000 + 32'(round)));
          void'(post_plain(1, 32'hB5_6000 + 32'(round)));
          u_drv.doorbell(1);
          u_drv.doorbell(0);
          records += 3;
        end
      endcase
      busy_round_end(records, 12 + round % 5);
      tally = check_busy_reads();
      round++;
    end while (round < BUSY_ROUNDS_MAX &&
               (round < BUSY_ROUNDS_MIN || tally.first_set == 0 || tally.last_set == 0 ||
                tally.first_clear == 0 || tally.before_write == 0));

    note($sformatf(
         "%0d STATUS reads in %0d rounds: %0d set, %0d clear, %0d free",
         tally.reads,
         round,
         tally.set,
         tally.clear,
         tally.open
         ));
    note($sformatf(
         "reads on the bounds: first cycle of a descriptor read %0d, cycle before CPL_PROD passes the last record %0d, cycle in which it does %0d, cycle before a doorbell or ENABLE takes effect %0d",
         tally.first_set,
         tally.last_set,
         tally.first_clear,
         tally.before_write
         ));
    for (int d = 0; d < BUSY_TAIL; d++) begin
      if (busy_tail_set[d] + busy_tail_clear[d] != 0) begin
        note($sformatf(
             "reads %0d cycles after CPL_PROD passes the last record: %0d set, %0d clear",
             d,
             busy_tail_set[d],
             busy_tail_clear[d]
             ));
      end
    end
    if (tally.wrong != 0) begin
      fail($sformatf(
           "%0d STATUS reads wrong, BUSY seen set up to %0d cycles after CPL_PROD passed the last record. First: %s",
           tally.wrong,
           tally.latest,
           busy_first_error
           ));
    end
    if (tally.first_set == 0 || tally.last_set == 0 || tally.first_clear == 0 ||
        tally.before_write == 0) begin
      fail($sformatf("no STATUS read landed on some bound of BUSY in %0d rounds", round));
    end
    u_axil.no_gap = 1'b0;
    finish_jobs();
  endtask

  // ===========================================================================
  // CPL_ERR fields after VALID is cleared
  // ===========================================================================
  // The failed record write answered first since a point in the port log
  function automatic int first_failed_record_write(input int unsigned log_from);
    int found = -1;
    for (int unsigned n = log_from; n < write_log.size(); n++) begin
      if (write_log[n].id != 4'(WID_CPL) || write_log[n].answered == 0) continue;
      if (write_log[n].resp == RESP_OKAY) continue;
      if (found < 0 || write_log[n].answered < write_log[found].answered) found = int'(n);
    end
    return found;
  endfunction

  task automatic wait_cpl_err();
    logic            [31:0] value;
    longint unsigned        start = cycle;
    forever begin
      u_axil.read_ok(R_CPL_ERR, value);
      if (value[0]) break;
      if (cycle - start > JOB_TIMEOUT) fail("CPL_ERR.VALID never set");
      idle(20);
    end
  endtask

  task automatic expect_cpl_err(input logic [31:0] value, input logic [15:0] index,
                                input string what);
    expect_reg(R_CPL_ERR, value, {"CPL_ERR ", what});
    expect_reg(R_CPL_ERR_INDEX, 32'(index), {"CPL_ERR_INDEX ", what});
  endtask

  // One record write fails. RESP and INDEX are checked against the failed
  // burst on the port, before and after VALID is cleared and after the
  // records have been written again.
  task automatic cpl_err_round(input int unsigned jobs, input int unsigned slot,
                               input logic [1:0] resp, input logic [31:0] tag,
                               output logic [15:0] index);
    int unsigned        log_from = write_log.size();
    int                 failed_write;
    logic        [31:0] kept = 32'(resp) << 4;

    u_mem.mem.add_error_range(1'b1, u_drv.record_address(slot) + 8, u_drv.record_address(slot) + 9,
                              resp);
    for (int unsigned i = 0; i < jobs; i++) void'(post_plain(0, tag + 32'(i)));
    u_drv.doorbell(0);
    wait_cpl_err();

    // Responses of the writes in flight return before the retry
    idle(1000);
    failed_write = first_failed_record_write(log_from);
    if (failed_write < 0) fail("CPL_ERR.VALID set with no failed record write on the port");
    index = 16'((write_log[failed_write].addr - CPL_RING) / CPL_BYTES);
    note($sformatf("record write from index %0d failed with %s", index, resp_name(resp)));
    expect_cpl_err(kept | CPL_ERR_VALID, index, "after the failed write");
    u_drv.reg_write(R_CPL_ERR, 32'h0);
    expect_cpl_err(kept | CPL_ERR_VALID, index, "after a write of 0");
    u_drv.reg_write(R_CPL_ERR_INDEX, 32'h0000_FFFF);
    expect_cpl_err(kept | CPL_ERR_VALID, index, "after a write of CPL_ERR_INDEX");

    u_mem.mem.clear_error_ranges();
    u_drv.reg_write(R_CPL_ERR, CPL_ERR_VALID);
    expect_cpl_err(kept, index, "after VALID is cleared");
    expect_field(R_IRQ_STATUS, 32'h0, IRQ_CPL_WRITE, "CPL_WRITE after VALID is cleared");
    u_drv.wait_records(u_drv.consumed + jobs, JOB_TIMEOUT);
    idle(200);
    expect_cpl_err(kept, index, "after the records were written again");
  endtask

  task automatic test_cpl_err_keep();
    logic [15:0] first;
    logic [15:0] second;

    expect_cpl_err(32'h0, 16'h0, "after reset");
    start_rings(4, 4, 4);
    cpl_err_round(6, 2, RESP_SLVERR, 32'hCE_1000, first);
    cpl_err_round(6, 9, RESP_DECERR, 32'hCE_2000, second);
    if (second == first) fail("both failed writes start at one index");

    // Records that pass, then a new completion ring
    for (int i = 0; i < 4; i++) void'(post_plain(0, 32'hCE_3000 + 32'(i)));
    u_drv.doorbell(0);
    u_drv.wait_records(u_drv.consumed + 4, JOB_TIMEOUT);
    expect_cpl_err(32'(RESP_DECERR) << 4, second, "after records that passed");
    u_drv.enable_ring(0, 1'b0);
    u_drv.enable_ring(1, 1'b0);
    wait_ctrl_idle(0, JOB_TIMEOUT);
    wait_ctrl_idle(1, JOB_TIMEOUT);
    expect_field(R_STATUS, 32'h0, STATUS_BUSY, "BUSY before the completion ring moves");
    u_drv.setup_completion(CPL_RING, 3);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << 3, 8'h00);
    expect_reg(R_CPL_SIZE, 32'h3, "CPL_SIZE of the new ring");
    expect_cpl_err(32'(RESP_DECERR) << 4, second, "after a CPL_SIZE write");
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
    for (int i = 0; i < 3; i++) void'(post_plain(0, 32'hCE_4000 + 32'(i)));
    void'(post_plain(1, 32'hCE_5000));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    finish_jobs();
    expect_cpl_err(32'(RESP_DECERR) << 4, second, "at the end");
  endtask

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // Each test runs in a process of its own, which keeps the code Verilator
  // generates for one process small.
  string selected;
  event  start;
  bit    finished;

  initial begin
    pool             = new(u_mem.mem, HEAP);
    plain_bad        = $test$plusargs("plain_jobs=bad");
    background_reads = 1'b0;
    finished         = 1'b0;
  end

  function automatic bit known(input string name);
    string names[$] = '{
        "reg_reset",
        "reg_unmapped",
        "reg_readonly",
        "reg_strobes",
        "bad_db",
        "cfg_locked",
        "param_checks",
        "dec_zero",
        "job_errors",
        "fetch_err",
        "irq_count",
        "irq_timer",
        "irq_error",
        "irq_preempt",
        "cpl_write_err",
        "cpl_full",
        "ring_wrap",
        "db_during_fetch",
        "reset_idle",
        "reset_mid_half",
        "reset_mid_burst",
        "reset_sweep",
        "fetch_ring_ctrl",
        "cpl_full_inflight",
        "reset_full_queues",
        "reset_traffic",
        "fetch_small_rings",
        "fetch_err_disable",
        "harq_wb_fail_chain",
        "harq_out_order",
        "harq_wb_table_read",
        "cpl_after_data",
        "table_err_bad_entry",
        "no_xfer_after_err",
        "status_busy",
        "cpl_err_keep",
        "cpl_phase_restart",
        "cpl_base_busy",
        "cpl_cons_ignored",
        "cpl_cons_take",
        "irq_coal_edges",
        "irq_mask_pending",
        "irq_w1c_race",
        "reg_rules",
        "reset_axil",
        "irq_no_strobe",
        "active_timing"
    };
    foreach (names[i]) if (names[i] == name) return 1'b1;
    return edge_known(name);
  endfunction

  task automatic run(input string name);
    if (!known(name)) fail($sformatf("no directed test named %s", name));
    build_reset_table();
    selected = name;
    ->start;
    while (!finished) @(posedge clk);
  endtask

  initial begin
    @(start);
    if (selected == "reg_reset") begin
      test_reg_reset();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reg_unmapped") begin
      test_reg_unmapped();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reg_readonly") begin
      test_reg_readonly();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reg_strobes") begin
      test_reg_strobes();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "bad_db") begin
      test_bad_db();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cfg_locked") begin
      test_cfg_locked();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "param_checks") begin
      test_param_checks();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "dec_zero") begin
      test_dec_zero();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "job_errors") begin
      test_job_errors();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "fetch_err") begin
      test_fetch_err();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_count") begin
      test_irq_count();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_timer") begin
      test_irq_timer();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_error") begin
      test_irq_error();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_preempt") begin
      test_irq_preempt();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_write_err") begin
      test_cpl_write_err();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_full") begin
      test_cpl_full();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "ring_wrap") begin
      test_ring_wrap();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "db_during_fetch") begin
      test_db_during_fetch();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reset_idle") begin
      test_reset_idle();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reset_mid_half") begin
      test_reset_mid_half();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reset_mid_burst") begin
      test_reset_mid_burst();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reset_sweep") begin
      test_reset_sweep();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "fetch_ring_ctrl") begin
      test_fetch_ring_ctrl();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_full_inflight") begin
      test_cpl_full_inflight();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reset_full_queues") begin
      test_reset_full_queues();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "fetch_small_rings") begin
      test_fetch_small_rings();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "fetch_err_disable") begin
      test_fetch_err_disable();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "harq_wb_fail_chain") begin
      test_harq_wb_fail_chain();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "harq_out_order") begin
      test_harq_out_order();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "harq_wb_table_read") begin
      test_harq_wb_table_read();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_after_data") begin
      test_cpl_after_data();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "table_err_bad_entry") begin
      test_table_err_bad_entry();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "no_xfer_after_err") begin
      test_no_xfer_after_err();
      finished = 1'b1;
    end
  end

  // ===========================================================================
  // Completion ring and interrupt probes
  // ===========================================================================
  localparam int unsigned PROD_LATENCY = 4;
  localparam int unsigned PROBE_TIMEOUT = 1_000_000;

  // Register write that returns the cycle in which it takes effect. The
  // early mode of the AXI4-Lite master logs probe writes of unmapped offsets
  // around it, so the write is found by its offset.
  task automatic timed_write(input logic [11:0] offset, input logic [31:0] value,
                             output longint unsigned effect, input logic [3:0] strb = 4'hF);
    int unsigned logged = reg_write_log.size();
    int unsigned hits = 0;
    int unsigned found = 0;
    logic [1:0] resp;
    if (strb == 4'hF) begin
      u_drv.reg_write(offset, value);
    end else begin
      u_axil.write(offset, value, strb, resp);
      if (resp !== RESP_OKAY)
        fail($sformatf("strobed write of %03h gave %s", offset, resp_name(resp)));
    end
    for (int unsigned i = logged; i < reg_write_log.size(); i++) begin
      if (reg_write_log[i].offset == offset) begin
        found = i;
        hits++;
      end
    end
    if (hits != 1) begin
      fail($sformatf("register write %03h found %0d times in the port log", offset, hits));
    end
    effect = reg_write_log[found].accepted + WRITE_EFFECT;
  endtask

  task automatic wait_probe(input longint unsigned when);
    while (cycle < when) @(posedge clk);
  endtask

  // Cycle of the completion write response with the given number, counted from 0
  task automatic wait_response(input int unsigned number, output longint unsigned when);
    longint unsigned begun = cycle;
    while (cpl_responses() <= number) begin
      if (cycle - begun > PROBE_TIMEOUT) fail($sformatf("completion write %0d never came", number));
      @(posedge clk);
    end
    when = cpl_write(number).answered;
  endtask

  function automatic logic irq_level_at(input longint unsigned when);
    logic level = 1'b0;
    foreach (irq_edges[i]) begin
      if (irq_edges[i].when > when) break;
      level = irq_edges[i].level;
    end
    return level;
  endfunction

  function automatic int unsigned irq_edges_in(input longint unsigned from,
                                               input longint unsigned to);
    int unsigned count = 0;
    foreach (irq_edges[i]) if (irq_edges[i].when >= from && irq_edges[i].when <= to) count++;
    return count;
  endfunction

  // Checks that irq first shows a level in exactly the given cycle
  task automatic expect_edge(input logic level, input longint unsigned when, input string what);
    longint unsigned seen = 0;
    wait_probe(when + 2);
    if (irq_level_at(when - 1) === !level && irq_level_at(when) === level) return;
    foreach (irq_edges[i]) begin
      if (irq_edges[i].when + 64 >= when && irq_edges[i].level === level && seen == 0) begin
        seen = irq_edges[i].when;
      end
    end
    if (seen == 0) fail($sformatf("%s: irq never went %0d near cycle %0d", what, level, when));
    fail($sformatf("%s: irq went %0d at cycle %0d, expected %0d", what, level, seen, when));
  endtask

  task automatic wait_not_busy(input longint unsigned timeout);
    logic [31:0] value;
    longint unsigned begun = cycle;
    do begin
      u_axil.read_ok(R_STATUS, value);
      if (cycle - begun > timeout) fail("STATUS.BUSY still set");
    end while ((value & STATUS_BUSY) != 0);
  endtask

  // ===========================================================================
  // Phase after wraps and ring restarts
  // ===========================================================================
  // One decode job, and its record checked in the given slot and phase
  task automatic phase_step(input logic [31:0] tag, input int unsigned slot, input bit phase);
    record_t record;
    void'(post_plain(0, tag));
    u_drv.doorbell(0);
    u_drv.wait_records(u_drv.consumed + 1, JOB_TIMEOUT);
    record = u_mem.mem.read_record(u_drv.record_address(slot));
    if (record[31:0] !== tag) begin
      fail($sformatf("record of tag %08h not in slot %0d (tag %08h there)", tag, slot, record[31:0]
           ));
    end
    if (record[PHASE_BIT] !== phase) begin
      fail($sformatf(
           "record of tag %08h in slot %0d has phase %0d, expected %0d",
           tag,
           slot,
           record[PHASE_BIT],
           phase
           ));
    end
    expect_field(R_CPL_PROD, 32'((slot + 1) % u_drv.cpl_size()), 32'hFFFF,
                 "CPL_PROD after a record");
  endtask

  task automatic stop_rings();
    u_drv.enable_ring(0, 1'b0);
    u_drv.enable_ring(1, 1'b0);
    wait_ctrl_idle(0, JOB_TIMEOUT);
    wait_not_busy(JOB_TIMEOUT);
  endtask

  task automatic resume_rings();
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
  endtask

  // A completion ring of two wraps on every second record, so its phase is 0
  // on odd passes. Each accepted BASE or SIZE write is made with the phase at
  // 0 and must restart it at 1 in slot 0.
  task automatic test_cpl_phase_restart();
    localparam longint unsigned MOVED_CPL = CPL_RING + 64'h0000_0001_0000_0000;
    logic            [31:0] tag = 32'hFA_0000;
    int unsigned            log_from;
    record_t                untouched;
    longint unsigned        first_read;

    u_mem.log_ar = 1'b1;
    start_rings(2, 2, 1);

    // Seven records, phases 1 1 0 0 1 1 0
    for (int i = 0; i < 7; i++) phase_step(tag++, i % 2, ((i / 2) % 2) == 0);

    // Same CPL_SIZE and DEC_SIZE again, with the decode ring at index 3
    stop_rings();
    expect_field(R_DEC_PROD, 32'h3, 32'hFFFF, "DEC_PROD before the restart");
    u_drv.reg_write(R_CPL_SIZE, 32'h1);
    u_drv.reg_write(R_DEC_SIZE, 32'h2);
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD after CPL_SIZE");
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS after CPL_SIZE");
    expect_reg(R_DEC_PROD, 32'h0, "DEC_PROD after DEC_SIZE");
    expect_reg(R_DEC_CONS, 32'h0, "DEC_CONS after DEC_SIZE");
    u_mem.mem.fill(CPL_RING, 2 * CPL_BYTES, 8'h00);
    log_from = u_mem.ar_log.size();
    resume_rings();
    phase_step(tag++, 0, 1'b1);
    first_read = 0;
    for (int i = int'(log_from); i < u_mem.ar_log.size(); i++) begin
      if (u_mem.ar_log[i].id == RID_DESC && first_read == 0) first_read = u_mem.ar_log[i].addr;
    end
    if (first_read != DEC_RING) begin
      fail(
          $sformatf(
          "first descriptor read after DEC_SIZE at %012h, not slot 0 at %012h", first_read, DEC_RING
          ));
    end
    phase_step(tag++, 1, 1'b1);
    phase_step(tag++, 0, 1'b0);

    // A CPL_SIZE of 0 is ignored and restarts nothing
    stop_rings();
    u_drv.reg_write(R_CPL_SIZE, 32'h0);
    expect_reg(R_CPL_SIZE, 32'h1, "CPL_SIZE after a write of 0");
    expect_reg(R_CPL_PROD, 32'h1, "CPL_PROD after a CPL_SIZE of 0");
    expect_reg(R_CPL_CONS, 32'h1, "CPL_CONS after a CPL_SIZE of 0");
    resume_rings();
    phase_step(tag++, 1, 1'b0);
    phase_step(tag++, 0, 1'b1);
    phase_step(tag++, 1, 1'b1);

    // Same CPL_BASE_LO again, with slot 0 and phase 0 next
    stop_rings();
    u_drv.reg_write(R_CPL_BASE_LO, CPL_RING[31:0]);
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD after CPL_BASE_LO");
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS after CPL_BASE_LO");
    resume_rings();
    phase_step(tag++, 0, 1'b1);
    phase_step(tag++, 1, 1'b1);
    phase_step(tag++, 0, 1'b0);

    // A new CPL_BASE_HI moves the ring, with slot 1 and phase 0 next
    stop_rings();
    untouched = u_mem.mem.read_record(CPL_RING + CPL_BYTES);
    u_mem.mem.fill(MOVED_CPL, 2 * CPL_BYTES, 8'h00);
    u_drv.reg_write(R_CPL_BASE_HI, MOVED_CPL[63:32]);
    expect_reg(R_CPL_BASE_HI, 32'(MOVED_CPL[47:32]), "CPL_BASE_HI after the move");
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD after CPL_BASE_HI");
    resume_rings();
    for (int i = 0; i < 5; i++) phase_step(tag++, i % 2, ((i / 2) % 2) == 0);
    if (u_mem.mem.read_record(CPL_RING + CPL_BYTES) != untouched) begin
      fail("old completion ring written after the move");
    end
    finish_jobs();
  endtask

  // ===========================================================================
  // Completion ring writes while STATUS.BUSY is set
  // ===========================================================================
  // Slow data and record writes keep the jobs of both rings between their
  // descriptor reads and CPL_PROD after both rings are disabled. CPL_BASE and
  // CPL_SIZE written then keep their values, and the records land in the old
  // ring. The same writes made with BUSY clear move and resize the ring.
  task automatic test_cpl_base_busy();
    localparam longint unsigned MOVED_CPL = CPL_RING + 64'h0000_0003_0000_2000;
    localparam int unsigned MOVED_LOG2 = 3;
    localparam int unsigned HELD_LATENCY = 1500;
    localparam int unsigned FIRST_JOBS = 3;
    localparam int unsigned SECOND_JOBS = 5;
    int unsigned latency_min = u_mem.wr_latency_min;
    int unsigned latency_max = u_mem.wr_latency_max;
    record_t     record;

    start_rings(4, 4, 4);
    u_mem.mem.fill(MOVED_CPL, CPL_BYTES << MOVED_LOG2, 8'h00);

    // Jobs held behind slow writes, both rings disabled
    u_mem.wr_latency_min = HELD_LATENCY;
    u_mem.wr_latency_max = HELD_LATENCY;
    for (int i = 0; i < FIRST_JOBS; i++) void'(post_plain(0, 32'hCB_0000 + 32'(i)));
    void'(post_plain(1, 32'hCB_0100));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    wait_cons(0, FIRST_JOBS, JOB_TIMEOUT);
    wait_cons(1, 1, JOB_TIMEOUT);
    u_drv.enable_ring(0, 1'b0);
    u_drv.enable_ring(1, 1'b0);
    wait_ctrl_idle(0, JOB_TIMEOUT);
    wait_ctrl_idle(1, JOB_TIMEOUT);
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY before the completion ring writes");
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD before the completion ring writes");

    // Writes while busy
    u_drv.setup_completion(MOVED_CPL, MOVED_LOG2);
    expect_field(R_STATUS, STATUS_BUSY, STATUS_BUSY, "BUSY after the completion ring writes");
    expect_reg(R_CPL_BASE_LO, CPL_RING[31:0], "CPL_BASE_LO written while busy");
    expect_reg(R_CPL_BASE_HI, 32'(CPL_RING[47:32]), "CPL_BASE_HI written while busy");
    expect_reg(R_CPL_SIZE, 32'h4, "CPL_SIZE written while busy");
    u_mem.wr_latency_min = latency_min;
    u_mem.wr_latency_max = latency_max;
    u_drv.wait_records(FIRST_JOBS + 1, JOB_TIMEOUT);
    expect_reg(R_CPL_PROD, 32'(FIRST_JOBS + 1), "CPL_PROD after the held records");
    for (int i = 0; i < (1 << MOVED_LOG2); i++) begin
      record = u_mem.mem.read_record(MOVED_CPL + longint'(i) * CPL_BYTES);
      if (record != '0) fail($sformatf("slot %0d of the new ring written while busy", i));
    end

    // The same writes with BUSY clear
    wait_not_busy(JOB_TIMEOUT);
    u_drv.setup_completion(MOVED_CPL, MOVED_LOG2);
    expect_reg(R_CPL_BASE_LO, MOVED_CPL[31:0], "CPL_BASE_LO written while idle");
    expect_reg(R_CPL_BASE_HI, 32'(MOVED_CPL[47:32]), "CPL_BASE_HI written while idle");
    expect_reg(R_CPL_SIZE, 32'(MOVED_LOG2), "CPL_SIZE written while idle");
    expect_reg(R_CPL_PROD, 32'h0, "CPL_PROD after the move");
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS after the move");
    u_drv.enable_ring(0, 1'b1);
    u_drv.enable_ring(1, 1'b1);
    for (int i = 0; i < SECOND_JOBS; i++) void'(post_plain(0, 32'hCB_1000 + 32'(i)));
    void'(post_plain(1, 32'hCB_1100));
    u_drv.doorbell(0);
    u_drv.doorbell(1);
    finish_jobs();
    for (int i = FIRST_JOBS + 1; i < 16; i++) begin
      record = u_mem.mem.read_record(CPL_RING + longint'(i) * CPL_BYTES);
      if (record != '0) fail($sformatf("slot %0d of the old ring written after the move", i));
    end
  endtask

  // ===========================================================================
  // CPL_CONS writes and the age counter
  // ===========================================================================
  // Writes that CPL_CONS ignores leave the age running, so TIMER still rises
  // COAL_TIMEOUT + 6 cycles after the response that made P nonzero. Accepted
  // writes, including one of the current value, restart it.
  task automatic test_cpl_cons_ignored();
    localparam int unsigned TIMEOUT = 200;
    localparam int unsigned LOG2 = 3;
    localparam int unsigned SIZE = 1 << LOG2;
    longint unsigned response;
    longint unsigned effect;
    longint unsigned acked;
    int unsigned     responses;

    u_drv.auto_ack = 1'b0;
    u_axil.no_gap  = 1'b1;
    start_rings(4, 4, LOG2);
    set_coalescing(0, TIMEOUT, IRQ_TIMER);

    // Index of the ring size and indexes beyond CPL_PROD, with P = 1
    responses = cpl_responses();
    void'(post_plain(0, 32'hCC_0000));
    u_drv.doorbell(0);
    wait_response(responses, response);
    timed_write(R_CPL_CONS, 32'(SIZE), effect);
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS of the ring size");
    timed_write(R_CPL_CONS, 32'h2, effect);
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS two ahead with P = 1");
    timed_write(R_CPL_CONS, 32'(SIZE - 1), effect);
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS seven ahead with P = 1");
    if (effect >= response + PROD_LATENCY + TIMEOUT) fail("ignored CPL_CONS writes too late");
    expect_edge(1'b1, response + TIMEOUT + 6, "TIMER after ignored CPL_CONS writes");

    // Acknowledge, then a backward index and one beyond CPL_PROD, with P = 2
    u_drv.wait_records(1, JOB_TIMEOUT);
    timed_write(R_CPL_CONS, 32'h1, effect);
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared with nothing pending");
    responses = cpl_responses();
    void'(post_plain(0, 32'hCC_0001));
    void'(post_plain(0, 32'hCC_0002));
    u_drv.doorbell(0);
    wait_response(responses, response);
    timed_write(R_CPL_CONS, 32'h0, effect);
    expect_reg(R_CPL_CONS, 32'h1, "CPL_CONS written backward");
    timed_write(R_CPL_CONS, 32'h4, effect);
    expect_reg(R_CPL_CONS, 32'h1, "CPL_CONS three ahead");
    timed_write(R_CPL_CONS, 32'(SIZE + 1), effect);
    expect_reg(R_CPL_CONS, 32'h1, "CPL_CONS above the ring size");
    if (effect >= response + PROD_LATENCY + TIMEOUT) fail("ignored CPL_CONS writes too late");
    expect_edge(1'b1, response + TIMEOUT + 6, "TIMER after a backward CPL_CONS write");

    // The current index again restarts the age, as does a step of one
    u_drv.wait_records(3, JOB_TIMEOUT);
    expect_reg(R_CPL_PROD, 32'h3, "CPL_PROD with two pending");
    timed_write(R_CPL_CONS, 32'h1, acked);
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared after the same CPL_CONS");
    expect_edge(1'b1, acked + TIMEOUT + 2, "TIMER after the same CPL_CONS");
    timed_write(R_CPL_CONS, 32'h2, acked);
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared after one acknowledgement");
    expect_edge(1'b1, acked + TIMEOUT + 2, "TIMER after one acknowledgement");
    expect_reg(R_CPL_CONS, 32'h2, "CPL_CONS after one acknowledgement");
    timed_write(R_CPL_CONS, 32'h3, acked);
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared with every record acknowledged");
    u_irq.expect_steady(1'b0, 2 * TIMEOUT, "no records pending");
    u_axil.no_gap  = 1'b0;
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // A write without strobes to CPL_CONS restarts the age, and one to
  // IRQ_STATUS clears nothing
  task automatic test_irq_no_strobe();
    localparam int unsigned TIMEOUT = 200;
    longint unsigned response;
    longint unsigned effect;
    longint unsigned acked;
    int unsigned     responses;

    u_drv.auto_ack = 1'b0;
    u_axil.no_gap  = 1'b1;
    start_rings(4, 4, 3);
    set_coalescing(0, TIMEOUT, IRQ_TIMER);

    responses = cpl_responses();
    void'(post_plain(0, 32'hC5_0000));
    u_drv.doorbell(0);
    wait_response(responses, response);
    wait_probe(response + TIMEOUT / 2);
    timed_write(R_CPL_CONS, 32'h5, acked, 4'b0000);
    expect_reg(R_CPL_CONS, 32'h0, "CPL_CONS after a write without strobes");
    if (acked >= response + PROD_LATENCY + TIMEOUT) fail("CPL_CONS write without strobes too late");
    expect_edge(1'b1, acked + TIMEOUT + 2, "TIMER after a CPL_CONS write without strobes");

    u_drv.wait_records(1, JOB_TIMEOUT);
    timed_write(R_CPL_CONS, 32'h1, effect);
    timed_write(R_IRQ_STATUS, 32'h0000_000F, effect, 4'b0000);
    expect_field(R_IRQ_STATUS, IRQ_TIMER, IRQ_TIMER, "TIMER after a W1C without strobes");
    u_irq.expect_steady(1'b1, 2 * TIMEOUT, "TIMER kept by a W1C without strobes");
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared");

    // CPL_ERR.VALID kept, and no record written again
    u_drv.reg_write(R_IRQ_MASK, 32'h0);
    u_mem.mem.add_error_range(1'b1, u_drv.record_address(1) + 8, u_drv.record_address(1) + 9,
                              RESP_SLVERR);
    void'(post_plain(0, 32'hC5_0001));
    u_drv.doorbell(0);
    wait_cpl_err();
    idle(1000);
    responses = cpl_responses();
    timed_write(R_CPL_ERR, CPL_ERR_VALID, effect, 4'b0000);
    idle(1000);
    expect_field(R_CPL_ERR, CPL_ERR_VALID, CPL_ERR_VALID,
                 "CPL_ERR.VALID after a W1C without strobes");
    expect_field(R_IRQ_STATUS, IRQ_CPL_WRITE, IRQ_CPL_WRITE,
                 "CPL_WRITE after a W1C without strobes");
    if (cpl_responses() != responses) fail("records written again after a W1C without strobes");
    u_mem.mem.clear_error_ranges();
    u_drv.reg_write(R_CPL_ERR, CPL_ERR_VALID);
    u_axil.no_gap  = 1'b0;
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // ===========================================================================
  // ACTIVE and CONS around one descriptor read
  // ===========================================================================
  localparam int unsigned ACTIVE_CLEAR = 7;
  localparam int unsigned ACTIVE_ROUNDS = 160;

  bit active_polling;
  bit active_polled;

  task automatic active_poller(input logic [11:0] offset);
    logic [31:0] data;
    active_polling = 1'b1;
    active_polled  = 1'b0;
    while (active_polling) u_axil.read_ok(offset, data);
    active_polled = 1'b1;
  endtask

  // Cycle of the last R beat of the next descriptor read
  task automatic wait_desc_beat(output longint unsigned when);
    longint unsigned begun = cycle;
    forever begin
      @(posedge clk);
      if (ptd_tb_top.m_axi_rsp.rvalid && ptd_tb_top.m_axi_req.rready &&
          ptd_tb_top.m_axi_rsp.rid == RID_DESC && ptd_tb_top.m_axi_rsp.rlast) begin
        break;
      end
      if (cycle - begun > PROBE_TIMEOUT) fail("no descriptor read after the doorbell");
    end
    when = cycle;
  endtask

  // One descriptor per round, with CTRL or CONS read back to back. ACTIVE is
  // set from 1 cycle after the doorbell takes effect until 7 cycles after the
  // last R beat, and CONS has advanced from then on. Rounds shift the
  // doorbell against the reads until each bound has been hit.
  task automatic test_active_timing();
    longint unsigned        effect;
    longint unsigned        last;
    int unsigned            from;
    int unsigned            index;
    bit                     cons_round;
    bit                     active;
    bit                     hit_set = 1'b0;
    bit                     hit_held = 1'b0;
    bit                     hit_clear = 1'b0;
    bit                     hit_cons = 1'b0;
    logic            [11:0] offset;
    longint unsigned        at;
    string                  where;

    u_axil.no_gap = 1'b1;
    start_rings(4, 4, 6);
    for (int round = 0; round < ACTIVE_ROUNDS; round++) begin
      cons_round = round % 2 == 1;
      offset = cons_round ? R_DEC_CONS : R_DEC_CTRL;
      index = u_drv.next_index(0);
      void'(post_bad(0, 32'hAC_0000 + 32'(round)));
      from = reg_read_log.size();
      fork
        active_poller(offset);
      join_none
      idle($urandom_range(7, 0));
      fork
        wait_desc_beat(last);
        timed_write(R_DEC_PROD, 32'(u_drv.next_index(0)), effect);
      join
      idle(ACTIVE_CLEAR + 12);
      active_polling = 1'b0;
      while (!active_polled) @(posedge clk);

      where =
          $sformatf("doorbell in effect at cycle %0d, last descriptor beat at %0d", effect, last);
      for (int unsigned n = from; n < reg_read_log.size(); n++) begin
        if (reg_read_log[n].offset != offset) continue;
        at = reg_read_log[n].accepted;
        if (cons_round) begin
          if (at < effect && reg_read_log[n].data[15:0] != 16'(index)) begin
            fail($sformatf("CONS %0d read at cycle %0d, %s", reg_read_log[n].data[15:0], at, where
                 ));
          end
          if (at >= last + ACTIVE_CLEAR &&
              reg_read_log[n].data[15:0] != 16'((index + 1) % u_drv.ring_size(
                  0
              ))) begin
            fail($sformatf("CONS %0d read at cycle %0d, %s", reg_read_log[n].data[15:0], at, where
                 ));
          end
          if (at == last + ACTIVE_CLEAR) hit_cons = 1'b1;
        end else begin
          active = (reg_read_log[n].data & CTRL_ACTIVE) != 0;
          if (at < effect && active) fail($sformatf("ACTIVE set at cycle %0d, %s", at, where));
          if (at > effect && at < last + ACTIVE_CLEAR && !active) begin
            fail($sformatf("ACTIVE clear at cycle %0d, %s", at, where));
          end
          if (at >= last + ACTIVE_CLEAR && active) begin
            fail($sformatf("ACTIVE set at cycle %0d, %s", at, where));
          end
          if (at == effect + 1) hit_set = 1'b1;
          if (at == last + ACTIVE_CLEAR - 1) hit_held = 1'b1;
          if (at == last + ACTIVE_CLEAR) hit_clear = 1'b1;
        end
      end

      u_drv.wait_records(u_drv.consumed + u_drv.pending(0), JOB_TIMEOUT);
      wait_not_busy(JOB_TIMEOUT);
      if (hit_set && hit_held && hit_clear && hit_cons) break;
    end
    if (!(hit_set && hit_held && hit_clear && hit_cons)) begin
      fail($sformatf(
           "bounds hit: set %0d, held %0d, clear %0d, CONS %0d",
           hit_set,
           hit_held,
           hit_clear,
           hit_cons
           ));
    end
    u_axil.no_gap = 1'b0;
    finish_jobs();
  endtask

  // ===========================================================================
  // CPL_CONS written in the cycle a record is taken
  // ===========================================================================
  localparam int unsigned TAKE_LOG2 = 2;
  localparam int unsigned TAKE_SIZE = 1 << TAKE_LOG2;
  localparam int TAKE_MARGIN = 3;
  localparam int TAKE_WINDOW = 64;
  localparam int unsigned TAKE_IDX_W = $clog2(TAKE_WINDOW);
  localparam int unsigned TAKE_TRIES = 6;
  localparam longint unsigned TAKE_TIMEOUT = 64'd20_000;

  typedef struct packed {
    longint unsigned request;
    longint unsigned hard;
    longint unsigned record;
    longint unsigned effect;
    longint unsigned fourth;
  } take_round_t;

  // First write of this round that covers a completion slot
  function automatic longint unsigned slot_write_at(input int unsigned from,
                                                    input int unsigned slot);
    longint unsigned address = u_drv.record_address(slot);
    for (int unsigned n = from; n < write_log.size(); n++) begin
      if (write_log[n].id == WID_CPL && write_log[n].addr <= address &&
          address < write_log[n].addr + 64'(write_log[n].beats) * CPL_BYTES) begin
        return write_log[n].requested;
      end
    end
    fail($sformatf("no record write of slot %0d", slot));
    return 0;
  endfunction

  // First hard-decision write of this round, -1 while there is none
  function automatic int hard_write_at(input int unsigned from);
    for (int unsigned n = from; n < write_log.size(); n++) begin
      if (write_log[n].id == WID_HARD) return int'(n);
    end
    return -1;
  endfunction

  // Two records pending, so the third job of the round takes the last free
  // slot and the fourth waits for the CPL_CONS write. With delay 0 the write
  // follows the third record write, otherwise it is issued that many cycles
  // after the third job's hard-decision write request.
  task automatic take_round(input int unsigned round, input longint unsigned delay,
                            output take_round_t seen, output longint unsigned lead);
    int unsigned            base = u_drv.consumed;
    int unsigned            from;
    int unsigned            responses;
    int                     hard;
    longint unsigned        begun;
    longint unsigned        issued;
    longint unsigned        response;
    logic            [31:0] value;

    for (int i = 0; i < 2; i++) void'(post_plain(0, 32'hCA_0000 + 4 * round + i));
    u_drv.doorbell(0);
    u_drv.wait_records(base + 2, JOB_TIMEOUT);
    idle(50);

    from = write_log.size();
    responses = cpl_responses();
    for (int i = 2; i < 4; i++) void'(post_plain(0, 32'hCA_0000 + 4 * round + i));
    u_drv.doorbell(0);
    if (delay == 0) begin
      wait_response(responses, response);
      idle(20);
    end else begin
      begun = cycle;
      hard  = hard_write_at(from);
      while (hard < 0) begin
        if (cycle - begun > PROBE_TIMEOUT) fail("no hard-decision write request");
        @(posedge clk);
        hard = hard_write_at(from);
      end
      wait_probe(write_log[hard].requested + delay);
    end
    issued = cycle;
    timed_write(R_CPL_CONS, 32'((base + 1) % TAKE_SIZE), seen.effect);
    lead = seen.effect - issued;
    expect_reg(R_CPL_CONS, 32'((base + 1) % TAKE_SIZE), "CPL_CONS one past the first record");

    // The fourth record is never given the slot before the one empty slot
    // moves, and the freed slot is never lost
    u_drv.wait_records(base + 4, TAKE_TIMEOUT);
    hard = hard_write_at(from);
    if (hard < 0 || write_log[hard].answered == 0) fail("no hard-decision write response");
    seen.request = write_log[hard].requested;
    seen.hard    = write_log[hard].answered;
    seen.record  = slot_write_at(from, (base + 2) % TAKE_SIZE);
    seen.fourth = slot_write_at(from, (base + 3) % TAKE_SIZE);
    if (seen.fourth <= seen.effect) begin
      fail($sformatf(
           "round %0d: record write %0d, CPL_CONS effect %0d", round, seen.fourth, seen.effect));
    end

    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    u_axil.read_ok(R_CPL_PROD, value);
    if (value[15:0] != 16'(u_drv.cpl_cons))
      fail($sformatf("CPL_PROD %0d after round %0d", value, round));
  endtask

  // The take is not seen at the ports, so the write is swept from before the
  // hard-decision write response of the third job to after its record write,
  // which bound the take. That response moves by a cycle or two against the
  // doorbell from round to round, and by a cycle against its own request,
  // so each round is aimed from its own hard-decision write request and
  // counted from its own response. A round that misses its aim counts for
  // the cycle it hit, and a cycle still missed is tried again.
  task automatic test_cpl_cons_take();
    take_round_t     calibration;
    take_round_t     seen;
    longint unsigned lead;
    longint          answer;
    longint          distance;
    longint          span;
    longint          landed;
    int              last;
    string           missed = "";
    bit              covered     [TAKE_WINDOW];
    int unsigned     distances   [longint];
    int unsigned     round = 0;

    covered = '{default: 1'b0};
    u_drv.auto_ack = 1'b0;
    u_axil.no_gap = 1'b1;
    start_rings(4, 4, TAKE_LOG2);

    take_round(round++, 0, calibration, lead);
    answer = longint'(calibration.hard - calibration.request);
    span   = longint'(calibration.record - calibration.hard);
    last   = int'(span) + TAKE_MARGIN;
    if (answer <= longint'(lead) + TAKE_MARGIN || last + TAKE_MARGIN >= TAKE_WINDOW) begin
      fail($sformatf("take window of %0d cycles from %0d cycles after the request", span, answer));
    end
    note($sformatf("hard-decision response %0d cycles after its request", answer));
    note($sformatf("third record write %0d cycles after that response", span));
    note($sformatf(
         "fourth record write %0d cycles after CPL_CONS", calibration.fourth - calibration.effect));
    note($sformatf("CPL_CONS effect %0d cycles after the write is issued", lead));
    distances[answer] = 1;

    for (int offset = -TAKE_MARGIN; offset <= last; offset++) begin
      for (int unsigned tries = 0; tries < TAKE_TRIES; tries++) begin
        if (covered[TAKE_IDX_W'(offset+TAKE_MARGIN)]) break;
        take_round(round++, 64'(answer + longint'(offset) - longint'(lead)), seen, lead);
        landed = longint'(seen.effect) - longint'(seen.hard);
        if (longint'(seen.record - seen.hard) != span) begin
          note($sformatf(
               "round %0d: third record %0d cycles after the response",
               round - 1,
               seen.record - seen.hard
               ));
        end else if (landed >= -TAKE_MARGIN && landed <= last) begin
          covered[TAKE_IDX_W'(landed+TAKE_MARGIN)] = 1'b1;
        end
        if (landed != offset) begin
          note($sformatf(
               "round %0d: CPL_CONS aimed at %0d, landed at %0d", round - 1, offset, landed));
        end

        // Aim with the most frequent response distance so far
        distance = longint'(seen.hard - seen.request);
        if (!distances.exists(distance)) distances[distance] = 0;
        distances[distance]++;
        if (distances[distance] >= distances[answer]) answer = distance;
      end
    end

    for (int offset = -TAKE_MARGIN; offset <= last; offset++) begin
      if (!covered[TAKE_IDX_W'(offset+TAKE_MARGIN)]) missed = $sformatf("%s %0d", missed, offset);
    end
    if (missed != "") begin
      fail($sformatf("CPL_CONS effect not swept at%s cycles from the response", missed));
    end
    note($sformatf("%0d rounds, CPL_CONS swept from %0d to %0d", round, -TAKE_MARGIN, last));
    u_axil.no_gap  = 1'b0;
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // ===========================================================================
  // Coalescing thresholds at their edge values
  // ===========================================================================
  task automatic test_irq_coal_edges();
    localparam int unsigned LOG2 = 3;
    localparam int unsigned SIZE = 1 << LOG2;
    longint unsigned response;
    longint unsigned effect;
    int unsigned     responses;

    u_drv.auto_ack = 1'b0;
    u_axil.no_gap  = 1'b1;
    start_rings(4, 4, LOG2);

    // COAL_COUNT at its reset value of 1: COUNT 6 cycles after the response
    u_drv.reg_write(R_IRQ_MASK, IRQ_COUNT);
    expect_reg(R_COAL_COUNT, 32'h1, "COAL_COUNT reset value");
    responses = cpl_responses();
    void'(post_plain(0, 32'hCE_0000));
    u_drv.doorbell(0);
    wait_response(responses, response);
    expect_edge(1'b1, response + 6, "COUNT with COAL_COUNT 1");
    idle(300);
    expect_reg(R_IRQ_STATUS, IRQ_COUNT, "COUNT alone with COAL_TIMEOUT 0");
    u_drv.wait_records(1, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'h1);
    timed_write(R_IRQ_STATUS, IRQ_COUNT, effect);
    expect_edge(1'b0, effect + 1, "COUNT cleared");

    // COAL_TIMEOUT of 1: TIMER 7 cycles after the response
    set_coalescing(0, 1, IRQ_TIMER);
    responses = cpl_responses();
    void'(post_plain(0, 32'hCE_0001));
    u_drv.doorbell(0);
    wait_response(responses, response);
    expect_edge(1'b1, response + 7, "TIMER with COAL_TIMEOUT 1");
    expect_reg(R_IRQ_STATUS, IRQ_TIMER, "TIMER alone with COAL_COUNT 0");
    u_drv.wait_records(2, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'h2);
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared");

    // Both thresholds 0: no cause with three records pending
    set_coalescing(0, 0, 32'hF);
    for (int i = 0; i < 3; i++) void'(post_plain(0, 32'hCE_0010 + i));
    u_drv.doorbell(0);
    u_drv.wait_prod(5, JOB_TIMEOUT);
    u_irq.expect_steady(1'b0, 500, "COAL_COUNT and COAL_TIMEOUT 0");
    expect_reg(R_IRQ_STATUS, 32'h0, "no cause with both thresholds 0");

    // A count written at or below P sets COUNT at once, one above it never
    timed_write(R_COAL_COUNT, 32'h3, effect);
    expect_edge(1'b1, effect + 2, "COAL_COUNT lowered to P");
    timed_write(R_COAL_COUNT, 32'h4, effect);
    timed_write(R_IRQ_STATUS, IRQ_COUNT, effect);
    expect_edge(1'b0, effect + 1, "COUNT cleared with COAL_COUNT above P");

    // A full ring holds size - 1 records, so a count of the size never holds
    u_drv.reg_write(R_COAL_COUNT, 32'(SIZE));
    for (int i = 0; i < 5; i++) void'(post_plain(0, 32'hCE_0020 + i));
    u_drv.doorbell(0);
    u_drv.wait_prod(1, JOB_TIMEOUT);
    u_irq.expect_steady(1'b0, 1000, "COAL_COUNT of the ring size");
    expect_reg(R_CPL_PROD, 32'h1, "CPL_PROD of a full ring");
    expect_reg(R_IRQ_STATUS, 32'h0, "COUNT with COAL_COUNT of the ring size");
    timed_write(R_COAL_COUNT, 32'(SIZE - 1), effect);
    expect_edge(1'b1, effect + 2, "COAL_COUNT of a full ring");
    u_drv.reg_write(R_COAL_COUNT, 32'h0);
    timed_write(R_IRQ_STATUS, IRQ_COUNT, effect);
    expect_edge(1'b0, effect + 1, "COUNT cleared with COAL_COUNT 0");

    // A timeout written below the age sets TIMER at once, the largest never
    timed_write(R_COAL_TIMEOUT, 32'h5, effect);
    expect_edge(1'b1, effect + 2, "COAL_TIMEOUT lowered below the age");
    expect_reg(R_IRQ_STATUS, IRQ_TIMER, "TIMER after COAL_TIMEOUT 5");
    u_drv.reg_write(R_COAL_TIMEOUT, 32'hFF_FFFF);
    timed_write(R_IRQ_STATUS, IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "TIMER cleared with the largest COAL_TIMEOUT");
    u_irq.expect_steady(1'b0, 1000, "largest COAL_TIMEOUT");
    u_axil.no_gap  = 1'b0;
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // ===========================================================================
  // IRQ_MASK while causes are pending
  // ===========================================================================
  task automatic test_irq_mask_pending();
    localparam logic [31:0] CAUSES = IRQ_COUNT | IRQ_TIMER | IRQ_ERROR;
    logic [31:0] bits[3] = '{IRQ_COUNT, IRQ_TIMER, IRQ_ERROR};
    longint unsigned effect;

    u_drv.auto_ack = 1'b0;
    u_axil.no_gap  = 1'b1;
    start_rings(4, 4, 3);
    set_coalescing(1, 50, 32'h0);

    // An error record and an OK record set every cause with irq masked
    void'(post_bad(0, 32'hAA_0000));
    void'(post_plain(0, 32'hAA_0001));
    u_drv.doorbell(0);
    u_drv.wait_prod(2, JOB_TIMEOUT);
    u_irq.expect_steady(1'b0, 100, "every cause masked");
    expect_reg(R_IRQ_STATUS, CAUSES, "causes while masked");

    // Each cause alone reaches irq one cycle after its mask bit
    foreach (bits[i]) begin
      timed_write(R_IRQ_MASK, bits[i], effect);
      expect_edge(1'b1, effect + 1, $sformatf("mask %01h set", bits[i]));
      timed_write(R_IRQ_MASK, 32'h0, effect);
      expect_edge(1'b0, effect + 1, $sformatf("mask %01h cleared", bits[i]));
    end
    u_drv.reg_write(R_IRQ_MASK, IRQ_CPL_WRITE);
    u_irq.expect_steady(1'b0, 50, "CPL_WRITE mask without a write error");
    timed_write(R_IRQ_MASK, 32'hF, effect);
    expect_edge(1'b1, effect + 1, "every mask bit set");
    expect_reg(R_IRQ_STATUS, CAUSES, "causes unchanged by the mask");

    // Clearing while the conditions hold changes nothing
    u_irq.hold(1'b1, "causes cleared while they hold");
    u_drv.reg_write(R_IRQ_STATUS, CAUSES);
    idle(20);
    expect_reg(R_IRQ_STATUS, CAUSES, "causes cleared while they hold");

    // After the acknowledgement ERROR alone keeps irq up, until it is masked
    u_drv.wait_records(2, JOB_TIMEOUT);
    u_drv.reg_write(R_CPL_CONS, 32'h2);
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT | IRQ_TIMER);
    idle(20);
    expect_reg(R_IRQ_STATUS, IRQ_ERROR, "ERROR left after the acknowledgement");
    u_irq.release_hold();
    timed_write(R_IRQ_MASK, IRQ_COUNT | IRQ_TIMER, effect);
    expect_edge(1'b0, effect + 1, "ERROR masked");
    timed_write(R_IRQ_MASK, 32'hF, effect);
    expect_edge(1'b1, effect + 1, "ERROR unmasked");
    timed_write(R_IRQ_STATUS, IRQ_ERROR, effect);
    expect_edge(1'b0, effect + 1, "ERROR cleared");
    expect_reg(R_IRQ_STATUS, 32'h0, "every cause cleared");
    u_axil.no_gap  = 1'b0;
    u_drv.auto_ack = 1'b1;
    finish_jobs();
  endtask

  // ===========================================================================
  // W1C of TIMER against its own condition
  // ===========================================================================
  // Each step acknowledges one record, which restarts the age, and then clears
  // TIMER near the cycle its condition holds again. A clear that takes effect
  // while the condition is still false drops irq until TIMER is set again, for
  // 1 - k cycles, where k is the clear's handshake less that of CPL_CONS and
  // COAL_TIMEOUT. From k = 1 on the clear comes too late and irq stays high.
  task automatic test_irq_w1c_race();
    localparam int unsigned TIMEOUT = 40;
    localparam int unsigned JOBS = 12;
    localparam int FIRST_OFFSET = -5;
    localparam int LAST_OFFSET = 4;
    longint unsigned       acked;
    longint unsigned       cleared;
    longint unsigned       called;
    longint unsigned       lead;
    longint unsigned       rise;
    longint                k;
    logic            [1:0] resp;
    bit                    hit     [longint];

    u_drv.auto_ack = 1'b0;
    u_axil.no_gap  = 1'b1;
    start_rings(4, 4, 4);
    set_coalescing(0, TIMEOUT, IRQ_TIMER);
    for (int i = 0; i < JOBS; i++) void'(post_plain(0, 32'hAC_0000 + i));
    u_drv.doorbell(0);
    u_drv.wait_records(JOBS, JOB_TIMEOUT);
    u_irq.wait_level(1'b1, 4 * TIMEOUT, "TIMER with every record pending");

    for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
      // Acknowledge one record and time the write path
      called = cycle;
      timed_write(R_CPL_CONS, 32'(offset - FIRST_OFFSET + 1), acked);
      lead = acked - WRITE_EFFECT - called;

      // Clear TIMER with its handshake near CPL_CONS + COAL_TIMEOUT + offset
      wait_probe(acked - WRITE_EFFECT + longint'(TIMEOUT) + longint'(offset) - lead);
      u_axil.write(R_IRQ_STATUS, IRQ_TIMER, 4'hF, resp);
      if (resp !== RESP_OKAY) fail("IRQ_STATUS write not OKAY");
      cleared = reg_write_log[reg_write_log.size()-1].accepted + WRITE_EFFECT;
      k = longint'(cleared) - longint'(acked) - longint'(TIMEOUT);
      hit[k] = 1'b1;
      rise = acked + TIMEOUT + 2;
      wait_probe(rise + 20);
      if (k <= 0) begin
        expect_edge(1'b0, cleared + 1, $sformatf("TIMER cleared at k = %0d", k));
        expect_edge(1'b1, rise, $sformatf("TIMER set again after a clear at k = %0d", k));
        if (irq_edges_in(acked, rise + 20) != 2) begin
          fail($sformatf(
               "%0d irq edges around a clear at k = %0d", irq_edges_in(acked, rise + 20), k));
        end
      end else if (irq_edges_in(acked, rise + 20) != 0) begin
        fail($sformatf("irq dropped by a clear at k = %0d, after the condition held", k));
      end
      expect_reg(R_IRQ_STATUS, IRQ_TIMER, $sformatf("TIMER after a clear at k = %0d", k));
    end
    if (!hit.exists(0) || !hit.exists(1)) fail("the clears missed k = 0 or k = 1");
    note($sformatf("clears landed at %0d values of k", hit.num()));
    u_axil.no_gap  = 1'b0;
    u_drv.auto_ack = 1'b1;
    u_drv.reg_write(R_CPL_CONS, 32'(u_drv.cpl_cons));
    u_drv.reg_write(R_IRQ_STATUS, IRQ_TIMER);
    u_irq.wait_level(1'b0, IRQ_SLACK, "TIMER cleared with every record acknowledged");
    finish_jobs();
  endtask

  // ===========================================================================
  // Dispatch of the probes
  // ===========================================================================
  initial begin
    @(start);
    if (selected == "cpl_phase_restart") begin
      test_cpl_phase_restart();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_base_busy") begin
      test_cpl_base_busy();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_cons_ignored") begin
      test_cpl_cons_ignored();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_cons_take") begin
      test_cpl_cons_take();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_coal_edges") begin
      test_irq_coal_edges();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_mask_pending") begin
      test_irq_mask_pending();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_w1c_race") begin
      test_irq_w1c_race();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reg_rules") begin
      test_reg_rules();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "reset_axil") begin
      test_reset_axil();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "irq_no_strobe") begin
      test_irq_no_strobe();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "active_timing") begin
      test_active_timing();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "status_busy") begin
      test_status_busy();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "cpl_err_keep") begin
      test_cpl_err_keep();
      finished = 1'b1;
    end
  end

  // ===========================================================================
  // Field limits and ring sizes at their edges
  // ===========================================================================
  localparam int unsigned RING_LOG2_MAX = 15;
  localparam int unsigned EDGE_EXTRA = 24;
  localparam int unsigned EDGE_BATCH = 2048;
  localparam longint unsigned TOP_BUFFER = 64'h0000_FFFF_FFFF_0000;

  function automatic bit edge_known(input string name);
    return name == "desc_bounds" || name == "ring_size_edges";
  endfunction

  // A job of zero data when the check passes, else its failing status. Every
  // encode descriptor of a build without the encoder fails on OP.
  function automatic void post_bound(input int ring, input desc_t d, input int unsigned status,
                                     input int unsigned field);
    desc_t       job = d;
    int unsigned index = u_drv.next_index(ring);
    if (ring == 1 && !ENCODER_EN) begin
      void'(u_drv.post(ring, desc_pack(job),
                       record_error(job.tag, ring, index, ST_UNSUPPORTED, 1, 0)));
    end else if (status == ST_OK) begin
      void'(post_zero(ring, job));
    end else begin
      void'(u_drv.post(ring, desc_pack(job), record_error(job.tag, ring, index, status, field, 0)));
    end
  endfunction

  // Zero data has no sign flips, so the stability stop ends the job at
  // MIN_HALF = HALF_LIMIT = 32 with stop reason 2 rather than the limit
  function automatic void post_last_half(input desc_t d);
    desc_t       job = d;
    int unsigned index = u_drv.next_index(0);
    pool.attach_zero(job, 1'b1);
    void'(u_drv.post(0, desc_pack(job), record_ok(job.tag, 0, index, 0, 32, 1'b0, 1'b0, 2)));
  endfunction

  function automatic desc_t memory_two(input desc_t d);
    desc_t job = d;
    job.memory  = 2'd2;
    job.poly_fb = 4'b0111;
    job.poly_ff = 4'b0101;
    return job;
  endfunction

  // Each check at K = 6,144 on its limit and one step past it, on both rings.
  // A row starts from the descriptor of the row before it, from the base or
  // from the base with memory 2, and sets one field. An EDIT row leaves the
  // post to a later row, so a case can set several fields. POST expects the
  // status and field code of the row, LAST_HALF the stability stop at
  // MIN_HALF = HALF_LIMIT = 32, and TOP_INPUT a zero-data job with its input
  // at the top of the address space. DATA rows run on a ring that moves data.
  task automatic test_desc_bounds();
    typedef enum logic [4:0] {
      NO_FIELD,
      K,
      E,
      K0,
      OUT_ADDR,
      MEMORY,
      POLY_FB,
      POLY_FF,
      F1,
      F2,
      PUNCT_PERIOD,
      PUNCT_MASK,
      TABLE_ADDR,
      ILV_TABLE,
      IN_ADDR,
      HALF_LIMIT,
      MIN_HALF,
      STAB_EN,
      IN_SHIFT,
      DEC_SHIFT,
      CRC_LEN,
      CRC_POLY,
      SCALE,
      WINDOWS
    } field_e;
    typedef enum logic [1:0] {
      LAST,
      BASE,
      MEMORY_TWO
    } start_e;
    typedef enum logic [1:0] {
      BOTH,
      TABLE,
      DATA,
      DECODE
    } rings_e;
    typedef enum logic [1:0] {
      EDIT,
      POST,
      LAST_HALF,
      TOP_INPUT
    } action_e;
    typedef struct packed {
      start_e      start;
      rings_e      rings;
      field_e      field;
      logic [63:0] value;
      action_e     action;
      int unsigned status;
      int unsigned code;
    } bound_case_t;

    // verilog_format: off
    localparam bound_case_t CASES[58] = '{
        // K and E
        '{BASE,       BOTH,   NO_FIELD,     64'd0,                   POST,      ST_OK,        0},
        '{LAST,       BOTH,   K,            64'd6152,                POST,      ST_BAD_FIELD, 2},
        '{BASE,       BOTH,   E,            64'd6468,                POST,      ST_OK,        0},
        '{LAST,       BOTH,   E,            64'd6467,                POST,      ST_BAD_FIELD, 9},
        '{LAST,       BOTH,   E,            64'd30720,               POST,      ST_OK,        0},
        '{LAST,       BOTH,   E,            64'd30721,               POST,      ST_BAD_FIELD, 9},
        '{LAST,       BOTH,   K0,           64'd18444,               POST,      ST_BAD_FIELD, 9},
        // K0 below Ncb for both memories
        '{BASE,       BOTH,   K0,           64'd18443,               POST,      ST_OK,        0},
        '{LAST,       BOTH,   K0,           64'd18444,               POST,      ST_BAD_FIELD, 10},
        '{LAST,       BOTH,   OUT_ADDR,     64'h0001_0000_0000_0000, POST,      ST_BAD_FIELD, 10},
        '{MEMORY_TWO, BOTH,   K0,           64'd18439,               POST,      ST_OK,        0},
        '{LAST,       BOTH,   K0,           64'd18440,               POST,      ST_BAD_FIELD, 10},
        // Memory and polynomials
        '{BASE,       BOTH,   MEMORY,       64'd1,                   EDIT,      ST_OK,        0},
        '{LAST,       BOTH,   POLY_FB,      64'b0000,                POST,      ST_BAD_FIELD, 4},
        '{BASE,       BOTH,   POLY_FB,      64'b0101,                POST,      ST_BAD_FIELD, 5},
        '{LAST,       BOTH,   POLY_FB,      64'b1100,                POST,      ST_BAD_FIELD, 5},
        '{MEMORY_TWO, BOTH,   POLY_FB,      64'b1111,                POST,      ST_BAD_FIELD, 5},
        '{MEMORY_TWO, BOTH,   POLY_FB,      64'b0101,                EDIT,      ST_OK,        0},
        '{LAST,       BOTH,   POLY_FF,      64'b0100,                POST,      ST_OK,        0},
        '{LAST,       BOTH,   POLY_FF,      64'b1000,                POST,      ST_BAD_FIELD, 6},
        '{BASE,       BOTH,   POLY_FF,      64'b1000,                POST,      ST_OK,        0},
        '{LAST,       BOTH,   POLY_FF,      64'b0000,                POST,      ST_BAD_FIELD, 6},
        // QPP coefficients at K - 1 and K
        '{BASE,       BOTH,   F1,           64'd6143,                EDIT,      ST_OK,        0},
        '{LAST,       BOTH,   F2,           64'd6138,                POST,      ST_OK,        0},
        '{LAST,       BOTH,   F1,           64'd6144,                POST,      ST_BAD_FIELD, 8},
        '{BASE,       BOTH,   F2,           64'd6144,                POST,      ST_BAD_FIELD, 8},
        '{LAST,       BOTH,   F2,           64'd6142,                POST,      ST_BAD_FIELD, 8},
        '{BASE,       BOTH,   F1,           64'd6142,                POST,      ST_BAD_FIELD, 8},
        // Puncture period and mask
        '{BASE,       BOTH,   PUNCT_PERIOD, 64'd32,                  EDIT,      ST_OK,        0},
        '{LAST,       BOTH,   PUNCT_MASK,   64'h8000_0000,           POST,      ST_OK,        0},
        '{LAST,       BOTH,   PUNCT_PERIOD, 64'd31,                  POST,      ST_BAD_FIELD, 11},
        '{LAST,       BOTH,   PUNCT_PERIOD, 64'd1,                   EDIT,      ST_OK,        0},
        '{LAST,       BOTH,   PUNCT_MASK,   64'hFFFF_FFFE,           POST,      ST_BAD_FIELD, 11},
        '{LAST,       BOTH,   PUNCT_MASK,   64'h0000_0001,           POST,      ST_OK,        0},
        // Addresses: bits 47:0 all usable, a table address only in table mode
        '{BASE,       BOTH,   TABLE_ADDR,   64'h0100_0000_0000_0000, POST,      ST_OK,        0},
        '{LAST,       TABLE,  ILV_TABLE,    64'd1,                   POST,      ST_BAD_FIELD, 19},
        '{BASE,       TABLE,  ILV_TABLE,    64'd1,                   POST,      ST_OK,        0},
        '{BASE,       BOTH,   IN_ADDR,      64'h8000_0000_0000_0000, POST,      ST_BAD_FIELD, 19},
        '{BASE,       DATA,   NO_FIELD,     64'd0,                   TOP_INPUT, ST_OK,        0},
        // Decode fields at their limits
        '{BASE,       DECODE, HALF_LIMIT,   64'd32,                  EDIT,      ST_OK,        0},
        '{LAST,       DECODE, MIN_HALF,     64'd32,                  EDIT,      ST_OK,        0},
        '{LAST,       DECODE, STAB_EN,      64'd1,                   LAST_HALF, ST_OK,        0},
        '{LAST,       DECODE, MIN_HALF,     64'd33,                  POST,      ST_BAD_FIELD, 16},
        '{BASE,       DECODE, IN_SHIFT,     64'b101,                 EDIT,      ST_OK,        0},
        '{LAST,       DECODE, DEC_SHIFT,    64'd3,                   EDIT,      ST_OK,        0},
        '{LAST,       DECODE, CRC_LEN,      64'd24,                  EDIT,      ST_OK,        0},
        '{LAST,       DECODE, CRC_POLY,     64'hFF_FFFF,             POST,      ST_OK,        0},
        '{LAST,       DECODE, IN_SHIFT,     64'b011,                 EDIT,      ST_OK,        0},
        '{LAST,       DECODE, CRC_LEN,      64'd1,                   EDIT,      ST_OK,        0},
        '{LAST,       DECODE, CRC_POLY,     64'h00_0001,             EDIT,      ST_OK,        0},
        '{LAST,       DECODE, SCALE,        64'd16,                  POST,      ST_OK,        0},
        '{LAST,       DECODE, CRC_POLY,     64'h00_0003,             POST,      ST_BAD_FIELD, 17},
        '{BASE,       DECODE, K,            64'd6136,                EDIT,      ST_OK,        0},
        '{LAST,       DECODE, F1,           64'd3,                   EDIT,      ST_OK,        0},
        '{LAST,       DECODE, F2,           64'd1534,                EDIT,      ST_OK,        0},
        '{LAST,       DECODE, WINDOWS,      64'd8,                   POST,      ST_BAD_FIELD, 3},
        '{LAST,       DECODE, WINDOWS,      64'd4,                   POST,      ST_OK,        0},
        '{LAST,       DECODE, WINDOWS,      64'd0,                   POST,      ST_OK,        0}
    };
    // verilog_format: on

    desc_t              base;
    desc_t              d;
    logic        [31:0] tag = 32'hB0_0000;
    bound_case_t        row;

    start_rings(7, 7, 8);
    for (int ring = 0; ring < 2; ring++) begin
      base = desc_decode_long(0, 1);
      if (ring == 1) begin
        base.op         = 4'(OP_ENCODE);
        base.half_limit = 6'd0;
      end
      d = base;
      for (int i = 0; i < $size(CASES); i++) begin
        row = CASES[i];
        if (row.rings == TABLE && !TABLE_EN) continue;
        if (row.rings == DATA && ring == 1 && !ENCODER_EN) continue;
        if (row.rings == DECODE && ring == 1) continue;
        if (row.start == BASE) d = base;
        if (row.start == MEMORY_TWO) d = memory_two(base);

        case (row.field)
          K:            d.k = 13'(row.value);
          E:            d.e = 16'(row.value);
          K0:           d.k0 = 15'(row.value);
          OUT_ADDR:     d.out_addr = row.value;
          MEMORY:       d.memory = 2'(row.value);
          POLY_FB:      d.poly_fb = 4'(row.value);
          POLY_FF:      d.poly_ff = 4'(row.value);
          F1:           d.f1 = 13'(row.value);
          F2:           d.f2 = 13'(row.value);
          PUNCT_PERIOD: d.punct_period = 6'(row.value);
          PUNCT_MASK:   d.punct_mask = 32'(row.value);
          TABLE_ADDR:   d.table_addr = row.value;
          ILV_TABLE:    d.ilv_table = row.value[0];
          IN_ADDR:      d.in_addr = row.value;
          HALF_LIMIT:   d.half_limit = 6'(row.value);
          MIN_HALF:     d.min_half = 6'(row.value);
          STAB_EN:      d.stab_en = row.value[0];
          IN_SHIFT:     d.in_shift = 3'(row.value);
          DEC_SHIFT:    d.dec_shift = 2'(row.value);
          CRC_LEN:      d.crc_len = 5'(row.value);
          CRC_POLY:     d.crc_poly = 24'(row.value);
          SCALE:        for (int h = 0; h < 32; h++) d.scale[h] = 8'(row.value);
          WINDOWS:      d.windows = 4'(row.value);
          default:      ;
        endcase

        // Post with the next tag
        if (row.action == EDIT) continue;
        d.tag = tag++;
        case (row.action)
          POST:      post_bound(ring, d, row.status, row.code);
          LAST_HALF: post_last_half(d);
          default: begin
            pool.attach_zero(d, 1'b1);
            d.in_addr = TOP_BUFFER;
            u_mem.mem.fill(TOP_BUFFER, ring == 0 ? int'(d.e) : int'(d.k) / 8, 8'h00);
            void'(submit_zero(ring, d));
          end
        endcase
      end
      u_drv.doorbell(ring);
      u_drv.wait_records(u_drv.consumed + u_drv.pending(0) + u_drv.pending(1), JOB_TIMEOUT);
    end
    note($sformatf("%0d descriptors at their field limits", int'(tag - 32'hB0_0000)));
    finish_jobs();
  endtask

  // Software keeps at most size - 1 descriptors in a ring, so a ring of two
  // holds one job and a completion ring of two one record.
  task automatic ring_edge_rounds(input int unsigned rounds, input logic [31:0] tag_base);
    for (int unsigned round = 0; round < rounds; round++) begin
      void'(post_plain(0, tag_base + 32'(2 * round)));
      void'(post_plain(1, tag_base + 32'(2 * round + 1)));
      u_drv.doorbell(0);
      u_drv.doorbell(1);
      u_drv.wait_records(u_drv.consumed + 2, JOB_TIMEOUT);
      expect_field(R_DEC_CONS, 32'(u_drv.next_index(0)), 32'hFFFF, "DEC_CONS in a ring of two");
      expect_field(R_ENC_CONS, 32'(u_drv.next_index(1)), 32'hFFFF, "ENC_CONS in a ring of two");
    end
  endtask

  // A producer index of the ring size is refused, the last entry is accepted
  task automatic check_prod_limit(input int ring);
    int unsigned size = u_drv.ring_size(ring);
    logic [31:0] prod;
    u_axil.read_ok(ring_reg(ring, OFS_PROD), prod);
    u_drv.reg_write(ring_reg(ring, OFS_PROD), 32'(size));
    expect_field(ring_reg(ring, OFS_PROD), prod, 32'hFFFF, "PROD after an index of the ring size");
    expect_field(ring_reg(ring, OFS_CTRL), CTRL_BAD_DB | CTRL_ENABLE, CTRL_BAD_DB | CTRL_ENABLE,
                 "BAD_DB after an index of the ring size");
    u_drv.reg_write(ring_reg(ring, OFS_CTRL), CTRL_BAD_DB | CTRL_ENABLE);
    expect_field(ring_reg(ring, OFS_CTRL), CTRL_ENABLE, CTRL_BAD_DB | CTRL_ENABLE,
                 "BAD_DB cleared");
  endtask

  task automatic test_ring_size_edges();
    int unsigned        total;
    int unsigned        posted;
    int unsigned        count;
    int unsigned        records;
    int unsigned        log_from;
    int unsigned        reads             [$];
    logic        [31:0] tag = 32'hED_0000;

    // Rings of two entries, one job in each at a time
    u_mem.log_ar = 1'b1;
    start_rings(1, 1, 1);
    ring_edge_rounds(9, 32'hE2_0000);
    check_prod_limit(0);
    check_prod_limit(1);
    ring_edge_rounds(4, 32'hE2_1000);

    // A size of 0 in bits 3:0 is ignored and keeps the indexes
    stop_rings();
    for (int r = 0; r < 2; r++) begin
      u_drv.reg_write(ring_reg(r, OFS_SIZE), 32'h0);
      u_drv.reg_write(ring_reg(r, OFS_SIZE), 32'h10);
      expect_reg(ring_reg(r, OFS_SIZE), 32'h1, "SIZE after writes of 0 and 16");
      expect_field(ring_reg(r, OFS_PROD), 32'h1, 32'hFFFF, "PROD after an ignored SIZE");
      expect_field(ring_reg(r, OFS_CONS), 32'h1, 32'hFFFF, "CONS after an ignored SIZE");
    end

    // The same for CPL_SIZE, whose phase must run on from 0 after 26 records
    u_drv.reg_write(R_CPL_SIZE, 32'h0);
    u_drv.reg_write(R_CPL_SIZE, 32'h10);
    expect_reg(R_CPL_SIZE, 32'h1, "CPL_SIZE after writes of 0 and 16");
    expect_field(R_CPL_CONS, 32'(u_drv.cpl_cons), 32'hFFFF, "CPL_CONS after an ignored SIZE");
    resume_rings();
    ring_edge_rounds(2, 32'hE2_2000);
    stop_rings();

    // Rings of 32,768 entries, run once round and on to EDGE_EXTRA
    total = (1 << RING_LOG2_MAX) + EDGE_EXTRA;

    // Base bits below the entry size are written as ones and read back as zero
    u_drv.setup_ring(0, DEC_RING | 64'h7F, RING_LOG2_MAX);
    u_drv.setup_ring(1, ENC_RING | 64'h7F, RING_LOG2_MAX);
    u_drv.setup_completion(CPL_RING | 64'h1F, RING_LOG2_MAX);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << RING_LOG2_MAX, 8'h00);
    expect_reg(R_DEC_BASE_LO, DEC_RING[31:0], "DEC_BASE_LO written with bits 6:0 set");
    expect_reg(R_ENC_BASE_LO, ENC_RING[31:0], "ENC_BASE_LO written with bits 6:0 set");
    expect_reg(R_CPL_BASE_LO, CPL_RING[31:0], "CPL_BASE_LO written with bits 4:0 set");
    expect_reg(R_DEC_SIZE, 32'(RING_LOG2_MAX), "DEC_SIZE at its maximum");
    expect_reg(R_CPL_SIZE, 32'(RING_LOG2_MAX), "CPL_SIZE at its maximum");
    log_from = u_mem.ar_log.size();
    resume_rings();
    check_prod_limit(0);
    check_prod_limit(1);
    posted = 0;
    while (posted < total) begin
      count = total - posted < EDGE_BATCH ? total - posted : EDGE_BATCH;
      for (int unsigned i = 0; i < count; i++) begin
        void'(post_bad(0, tag + 32'(posted + i)));
        void'(post_bad(1, tag + 32'h0100_0000 + 32'(posted + i)));
      end
      u_drv.doorbell(0);
      u_drv.doorbell(1);
      posted += count;
      u_drv.wait_records(u_drv.consumed + u_drv.pending(0) + u_drv.pending(1), JOB_TIMEOUT);
    end
    records = u_drv.consumed;
    for (int r = 0; r < 2; r++) begin
      expect_field(ring_reg(r, OFS_PROD), 32'(EDGE_EXTRA), 32'hFFFF, "PROD after the wrap");
      expect_field(ring_reg(r, OFS_CONS), 32'(EDGE_EXTRA), 32'hFFFF, "CONS after the wrap");
    end
    expect_field(R_CPL_PROD, 32'(u_drv.cpl_cons), 32'hFFFF, "CPL_PROD after the wraps");

    // Every slot read once in each pass, no read across the ring end
    reads.delete();
    for (int unsigned s = 0; s < (1 << RING_LOG2_MAX); s++) begin
      reads.push_back(s < EDGE_EXTRA ? 2 : 1);
    end
    expect_slot_reads(0, log_from, reads);
    expect_slot_reads(1, log_from, reads);
    note($sformatf("%0d records through rings of two and of 32768 entries", records));
    finish_jobs();
  endtask

  // ===========================================================================
  // Dispatch of the edge tests
  // ===========================================================================
  initial begin
    @(start);
    if (selected == "desc_bounds") begin
      test_desc_bounds();
      finished = 1'b1;
    end
  end

  initial begin
    @(start);
    if (selected == "ring_size_edges") begin
      test_ring_size_edges();
      finished = 1'b1;
    end
  end

  // ===========================================================================
  // Reset in mid-traffic of a case
  // ===========================================================================
  // The case runs up to its first WAIT, with software taking records, until
  // the chosen point of its traffic. The block is reset there, a STATUS read
  // and a doorbell are presented in the first cycle after the reset, and the
  // case then runs again in full against the model.
  bit traffic_stop;

  // Software takes and checks records until the reset. No access starts once
  // traffic_stop is set, and one the reset cuts short is dropped.
  task automatic traffic_poller();
    logic        [31:0] prod;
    logic        [ 1:0] resp;
    int unsigned        taken;
    while (!traffic_stop) begin
      u_axil.read(R_CPL_PROD, prod, resp);
      if (traffic_stop || resp !== RESP_OKAY) break;
      if (prod[15:0] >= u_drv.cpl_size()) fail($sformatf("CPL_PROD %0d outside the ring", prod));
      taken = 0;
      while (u_drv.cpl_cons != prod[15:0]) begin
        u_drv.consume_one();
        taken++;
      end
      if (taken != 0) begin
        u_axil.write(R_CPL_CONS, 32'(u_drv.cpl_cons), 4'hF, resp);
        if (traffic_stop) break;
      end
      repeat (u_drv.poll_gap) @(posedge clk);
    end
  endtask

  task automatic test_reset_traffic();
    string                 dir;
    string                 first_write = "coal_count";
    logic           [11:0] offset;
    logic           [31:0] value;
    reset_point_t          point;
    int unsigned           total;
    int unsigned           delay = 0;
    access_cycles_t        first;
    access_cycles_t        later;
    logic           [31:0] data;
    logic           [ 1:0] read_resp;
    logic           [ 1:0] write_resp;

    if (!$value$plusargs("case=%s", dir)) fail("reset_traffic needs a case");
    point = u_case.reset_point(1, 40);
    void'($value$plusargs("first_write=%s", first_write));
    void'($value$plusargs("access_delay=%d", delay));
    if (first_write == "doorbell") begin
      offset = ring_reg(0, OFS_PROD);
      value  = 32'd1;
    end else if (first_write == "coal_count") begin
      offset = R_COAL_COUNT;
      value  = 32'h0000_0ABC;
    end else begin
      fail({"no first write ", first_write});
    end

    // Traffic up to the reset point
    traffic_stop  = 1'b0;
    u_axil.no_gap = 1'b1;
    u_case.start_case(dir, total);
    fork
      traffic_poller();
    join_none
    u_case.wait_reset_point(point, total);
    traffic_stop = 1'b1;
    u_case.reset_block(point.cycles);

    // One decode job at ring slot 0, where the reset values of DEC_BASE and
    // DEC_SIZE put it. Its doorbell or a COAL_COUNT write comes in the first
    // cycle after the reset.
    pool.regions.delete();
    void'(post_plain(0, 32'h5E_7000));
    idle(delay);
    timed_access(R_STATUS, offset, value, data, read_resp, write_resp, first);
    u_axil.aborted = 1'b0;
    note($sformatf("%0d cycles after reset: %s", delay, access_text(first)));
    if (read_resp !== RESP_OKAY || data !== 32'h0) begin
      fail($sformatf("first-cycle read of STATUS gave %s, %08h", resp_name(read_resp), data));
    end
    if (write_resp !== RESP_OKAY) fail({"first-cycle write of ", first_write, " failed"});
    check_write_effect(first, "first-cycle write");
    u_drv.observe_write(offset, value, 1'b0);
    if (u_irq.level !== 1'b0) fail("irq set after reset");
    expect_reg(offset, value, "register written in the first cycle");
    check_reset_values("after reset", offset);
    if (first_write != "doorbell") u_drv.doorbell(0);

    // Both rings start at base 0. Under +same_base the encode ring stays
    // there, empty and disabled, while the decode ring is read.
    if (!$test$plusargs("same_base")) u_drv.setup_ring(1, ENC_RING, 1);

    // The doorbell job runs once its ring is enabled
    u_drv.setup_completion(CPL_RING, 3);
    u_mem.mem.fill(CPL_RING, CPL_BYTES << 3, 8'h00);
    u_drv.enable_ring(0, 1'b1);
    finish_jobs();
    u_drv.enable_ring(0, 1'b0);
    u_drv.reg_write(R_IRQ_STATUS, IRQ_COUNT | IRQ_TIMER | IRQ_ERROR);

    // The same accesses on the idle block, where the write changes nothing
    idle(20);
    timed_access(R_STATUS, offset, value, data, read_resp, write_resp, later);
    if (first != later) begin
      fail({"first cycle after reset: ", access_text(first), ", later: ", access_text(later)});
    end
    u_axil.no_gap = 1'b0;

    // The whole case from the reset state, against the model
    pool.regions.delete();
    u_drv.reset_view();
    u_case.run(dir);
  endtask

  initial begin
    @(start);
    if (selected == "reset_traffic") begin
      test_reset_traffic();
      finished = 1'b1;
    end
  end

endmodule
