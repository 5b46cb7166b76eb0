// =============================================================================
// ptd_csr_tb.sv : register file against the register map
// =============================================================================

module ptd_csr_tb
  import ptd_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned OPS = 6000;
  localparam int unsigned HANDSHAKE_LIMIT = 20;
  localparam logic [11:0] RING_STRIDE = 12'h020;
  localparam logic [11:0] OFS_BASE_LO = 12'h000;
  localparam logic [11:0] OFS_BASE_HI = 12'h004;
  localparam logic [11:0] OFS_SIZE = 12'h008;
  localparam logic [11:0] OFS_CTRL = 12'h00C;
  localparam logic [11:0] OFS_PROD = 12'h010;
  localparam logic [11:0] OFS_CONS = 12'h014;
  localparam logic [31:0] CAPABILITY = {
    8'd0, 8'd48, 4'd0, 4'd8, 4'd0, SOFT_OUT_EN, TABLE_EN, HARQ_EN, ENCODER_EN
  };

  logic clk;
  logic rst_n;
  longint unsigned cycle;
  int errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle++;

  function automatic void fail(input string what);
    errors++;
    $display("FAIL csr: [cycle %0d] %s", cycle, what);
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================
  logic        awvalid;
  logic        awready;
  logic [11:0] awaddr;
  logic [ 2:0] awprot;
  logic        wvalid;
  logic        wready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        bvalid;
  logic        bready;
  logic [ 1:0] bresp;
  logic        arvalid;
  logic        arready;
  logic [11:0] araddr;
  logic [ 2:0] arprot;
  logic        rvalid;
  logic        rready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;

  ptd_csr_if regs ();

  ptd_csr #(
      .ENCODER_EN (ENCODER_EN),
      .HARQ_EN    (HARQ_EN),
      .TABLE_EN   (TABLE_EN),
      .SOFT_OUT_EN(SOFT_OUT_EN)
  ) u_csr (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_awaddr (awaddr),
      .s_axil_awprot (awprot),
      .s_axil_wvalid (wvalid),
      .s_axil_wready (wready),
      .s_axil_wdata  (wdata),
      .s_axil_wstrb  (wstrb),
      .s_axil_bvalid (bvalid),
      .s_axil_bready (bready),
      .s_axil_bresp  (bresp),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_araddr (araddr),
      .s_axil_arprot (arprot),
      .s_axil_rvalid (rvalid),
      .s_axil_rready (rready),
      .s_axil_rdata  (rdata),
      .s_axil_rresp  (rresp),
      .regs          (regs)
  );

  // ===========================================================================
  // Register model
  // ===========================================================================
  typedef struct packed {
    logic [RINGS-1:0] ring_reset;
    logic             cpl_reset;
    logic             cpl_cons_write;
    logic [2:0]       irq_clear;
    logic             cpl_err_clear;
  } strobes_t;

  logic [47:0] ring_base    [RINGS];
  logic [ 3:0] ring_size    [RINGS];
  logic        ring_enable  [RINGS];
  logic        ring_bad_db  [RINGS];
  logic [15:0] ring_prod    [RINGS];
  logic [47:0] cpl_base;
  logic [ 3:0] cpl_size;
  logic [15:0] cpl_cons;
  logic [ 3:0] irq_mask;
  logic [15:0] coal_count;
  logic [23:0] coal_timeout;

  function automatic void model_reset();
    for (int r = 0; r < RINGS; r++) begin
      ring_base[r]   = '0;
      ring_size[r]   = 4'd1;
      ring_enable[r] = 1'b0;
      ring_bad_db[r] = 1'b0;
      ring_prod[r]   = '0;
    end
    cpl_base     = '0;
    cpl_size     = 4'd1;
    cpl_cons     = '0;
    irq_mask     = '0;
    coal_count   = 16'd1;
    coal_timeout = '0;
  endfunction

  function automatic logic [11:0] ring_reg(input int r, input logic [11:0] field);
    return 12'h020 + RING_STRIDE * 12'(r) + field;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] value = old;
    for (int b = 0; b < 4; b++) if (strb[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  function automatic bit index_fits(input logic [15:0] value, input logic [3:0] size);
    return (32'(value) >> size) == 0;
  endfunction

  // Value of a register as the map defines it, with the job-queue inputs of
  // this cycle
  function automatic bit read_model(input logic [11:0] offset, output logic [31:0] value);
    value = '0;
    unique case (offset)
      12'h000: value = 32'h5054_4443;
      12'h004: value = 32'h0001_0000;
      12'h008: value = CAPABILITY;
      12'h00C: value = 32'(regs.busy);
      12'h060: value = cpl_base[31:0];
      12'h064: value = 32'(cpl_base[47:32]);
      12'h068: value = 32'(cpl_size);
      12'h070: value = 32'(regs.cpl_prod);
      12'h074: value = 32'(cpl_cons);
      12'h080: value = 32'(regs.irq_status);
      12'h084: value = 32'(irq_mask);
      12'h088: value = 32'(coal_count);
      12'h08C: value = 32'(coal_timeout);
      12'h090: value = 32'(regs.cpl_err_valid) | (32'(regs.cpl_err_resp) << 4);
      12'h094: value = 32'(regs.cpl_err_index);
      default: begin
        for (int r = 0; r < RINGS; r++) begin
          if (offset == ring_reg(r, OFS_BASE_LO)) begin
            value = ring_base[r][31:0];
            return 1'b1;
          end
          if (offset == ring_reg(r, OFS_BASE_HI)) begin
            value = 32'(ring_base[r][47:32]);
            return 1'b1;
          end
          if (offset == ring_reg(r, OFS_SIZE)) begin
            value = 32'(ring_size[r]);
            return 1'b1;
          end
          if (offset == ring_reg(r, OFS_CTRL)) begin
            value = 32'(ring_enable[r]) | (32'(ring_bad_db[r]) << 8) |
                (32'(regs.ring_active[r]) << 16);
            return 1'b1;
          end
          if (offset == ring_reg(r, OFS_PROD)) begin
            value = 32'(ring_prod[r]);
            return 1'b1;
          end
          if (offset == ring_reg(r, OFS_CONS)) begin
            value = 32'(regs.ring_cons[r]);
            return 1'b1;
          end
        end
        return 1'b0;
      end
    endcase
    return 1'b1;
  endfunction

  // A write as the map and the configuration rules define it. Returns the
  // response and sets the strobes the job queue must see.
  function automatic logic [1:0] write_model(input logic [11:0] offset, input logic [31:0] data,
                                             input logic [3:0] strb, output strobes_t want);
    logic [31:0] current;
    logic [31:0] merged;
    logic [31:0] ones;
    logic [15:0] mask;
    bit          locked;

    want = '0;
    if (!read_model(offset, current)) return RESP_SLVERR;
    merged = merge(current, data, strb);
    ones   = merge('0, data, strb);

    for (int r = 0; r < RINGS; r++) begin
      locked = ring_enable[r] || regs.ring_active[r];
      if (offset == ring_reg(r, OFS_BASE_LO) && !locked) begin
        ring_base[r][31:0] = {merged[31:7], 7'd0};
        ring_prod[r] = '0;
        want.ring_reset[r] = 1'b1;
      end
      if (offset == ring_reg(r, OFS_BASE_HI) && !locked) begin
        ring_base[r][47:32] = merged[15:0];
        ring_prod[r] = '0;
        want.ring_reset[r] = 1'b1;
      end
      if (offset == ring_reg(r, OFS_SIZE) && !locked && merged[3:0] != 0) begin
        ring_size[r] = merged[3:0];
        ring_prod[r] = '0;
        want.ring_reset[r] = 1'b1;
      end
      if (offset == ring_reg(r, OFS_CTRL)) begin
        ring_enable[r] = merged[0];
        if (ones[8]) ring_bad_db[r] = 1'b0;
      end
      if (offset == ring_reg(r, OFS_PROD)) begin
        if (index_fits(merged[15:0], ring_size[r])) ring_prod[r] = merged[15:0];
        else ring_bad_db[r] = 1'b1;
      end
    end

    locked = ring_enable[0] || ring_enable[1] || regs.busy;
    mask   = 16'((32'd1 << cpl_size) - 1);
    unique case (offset)
      12'h060:
      if (!locked) begin
        cpl_base[31:0] = {merged[31:5], 5'd0};
        cpl_cons = '0;
        want.cpl_reset = 1'b1;
      end
      12'h064:
      if (!locked) begin
        cpl_base[47:32] = merged[15:0];
        cpl_cons = '0;
        want.cpl_reset = 1'b1;
      end
      12'h068:
      if (!locked && merged[3:0] != 0) begin
        cpl_size = merged[3:0];
        cpl_cons = '0;
        want.cpl_reset = 1'b1;
      end
      12'h074:
      // Verible splits the index_fits call at its parentheses
      // verilog_format: off
      if (index_fits(merged[15:0], cpl_size) &&
          ((merged[15:0] - cpl_cons) & mask) <= ((regs.cpl_prod - cpl_cons) & mask)) begin
      // verilog_format: on
        cpl_cons = merged[15:0];
        want.cpl_cons_write = 1'b1;
      end
      12'h080: want.irq_clear = ones[2:0];
      12'h084: irq_mask = merged[3:0];
      12'h088: coal_count = merged[15:0];
      12'h08C: coal_timeout = merged[23:0];
      12'h090: want.cpl_err_clear = ones[0];
      default: ;
    endcase
    return RESP_OKAY;
  endfunction

  // ===========================================================================
  // Job-queue side
  // ===========================================================================
  function automatic strobes_t strobes_now();
    strobes_t now;
    now.ring_reset     = regs.ring_reset;
    now.cpl_reset      = regs.cpl_reset;
    now.cpl_cons_write = regs.cpl_cons_write;
    now.irq_clear      = regs.irq_clear;
    now.cpl_err_clear  = regs.cpl_err_clear;
    return now;
  endfunction

  task automatic check_outputs(input string when);
    for (int r = 0; r < RINGS; r++) begin
      if (regs.ring_base[r] !== ring_base[r] || regs.ring_size[r] !== ring_size[r] ||
          regs.ring_enable[r] !== ring_enable[r] || regs.ring_prod[r] !== ring_prod[r]) begin
        // Verible splits this message call at its parentheses
        // verilog_format: off
        fail($sformatf("%s: ring %0d base %h size %0d enable %0d prod %0d, expected %h %0d %0d %0d",
                       when, r, regs.ring_base[r], regs.ring_size[r], regs.ring_enable[r],
                       regs.ring_prod[r], ring_base[r], ring_size[r], ring_enable[r],
                       ring_prod[r]));
        // verilog_format: on
      end
    end
    if (regs.cpl_base !== cpl_base || regs.cpl_size !== cpl_size ||
        regs.cpl_cons !== cpl_cons) begin
      // Verible splits this message call at its parentheses
      // verilog_format: off
      fail($sformatf("%s: completion ring base %h size %0d cons %0d, expected %h %0d %0d", when,
                     regs.cpl_base, regs.cpl_size, regs.cpl_cons, cpl_base, cpl_size, cpl_cons));
      // verilog_format: on
    end
    if (regs.irq_mask !== irq_mask || regs.coal_count !== coal_count ||
        regs.coal_timeout !== coal_timeout) begin
      // Verible splits this message call at its parentheses
      // verilog_format: off
      fail($sformatf("%s: mask %h count %0d timeout %0d, expected %h %0d %0d", when,
                     regs.irq_mask, regs.coal_count, regs.coal_timeout, irq_mask, coal_count,
                     coal_timeout));
      // verilog_format: on
    end
  endtask

  // Job-queue values change only between register accesses
  task automatic shuffle_inputs();
    for (int r = 0; r < RINGS; r++) begin
      regs.ring_cons[r]   = 16'($urandom);
      regs.ring_active[r] = ($urandom_range(99, 0) < 30);
    end
    regs.cpl_prod = ($urandom_range(1, 0) == 0) ? 16'($urandom) :
        16'($urandom_range(int'((32'd1 << cpl_size) - 1), 0));
    regs.irq_status = 4'($urandom);
    regs.cpl_err_valid = 1'($urandom);
    regs.cpl_err_resp = 2'($urandom);
    regs.cpl_err_index = 16'($urandom);
    regs.busy = ($urandom_range(99, 0) < 30);
  endtask

  task automatic clear_inputs();
    regs.ring_cons     = '0;
    regs.ring_active   = '0;
    regs.cpl_prod      = '0;
    regs.irq_status    = '0;
    regs.cpl_err_valid = 1'b0;
    regs.cpl_err_resp  = '0;
    regs.cpl_err_index = '0;
    regs.busy          = 1'b0;
  endtask

  // Outside a write every strobe is low and every output holds its model value
  bit write_open;

  always @(negedge clk) begin
    if (rst_n && !write_open) begin
      if (strobes_now() != '0) fail($sformatf("strobe %b outside a write", strobes_now()));
      check_outputs("idle");
    end
  end

  // ===========================================================================
  // AXI4-Lite manager
  // ===========================================================================
  // Signals change at the falling edge, and a handshake is seen at the falling
  // edge of its cycle
  task automatic send_aw(input logic [11:0] offset, input int delay, output longint unsigned at);
    repeat (delay) @(negedge clk);
    awvalid = 1'b1;
    awaddr  = offset;
    awprot  = 3'($urandom);
    #1;
    for (int n = 0; !awready; n++) begin
      if (n == HANDSHAKE_LIMIT) begin
        fail("AWREADY never came");
        break;
      end
      @(negedge clk);
    end
    at = cycle;
    @(negedge clk);
    awvalid = 1'b0;
    awaddr  = 12'($urandom);
  endtask

  task automatic send_w(input logic [31:0] data, input logic [3:0] strb, input int delay,
                        output longint unsigned at);
    repeat (delay) @(negedge clk);
    wvalid = 1'b1;
    wdata  = data;
    wstrb  = strb;
    #1;
    for (int n = 0; !wready; n++) begin
      if (n == HANDSHAKE_LIMIT) begin
        fail("WREADY never came");
        break;
      end
      @(negedge clk);
    end
    at = cycle;
    @(negedge clk);
    wvalid = 1'b0;
    wdata  = $urandom;
    wstrb  = 4'($urandom);
  endtask

  // Address and data in either order or together. The write takes effect in
  // the first BVALID cycle, two cycles after the later handshake, and the
  // job queue sees its strobes in the cycle before.
  task automatic reg_write(input logic [11:0] offset, input logic [31:0] data,
                           input logic [3:0] strb, input bit together = 1'b0);
    longint unsigned       aw_at;
    longint unsigned       w_at;
    longint unsigned       later;
    int                    aw_delay;
    int                    w_delay;
    strobes_t              want;
    strobes_t              previous;
    logic            [1:0] want_resp;

    // Verible splits the $urandom_range call of a block header
    // verilog_format: off
    unique case (together ? 0 : $urandom_range(2, 0))
    // verilog_format: on
      0: begin
        aw_delay = 0;
        w_delay  = 0;
      end
      1: begin
        aw_delay = 0;
        w_delay  = $urandom_range(4, 1);
      end
      default: begin
        aw_delay = $urandom_range(4, 1);
        w_delay  = 0;
      end
    endcase
    write_open = 1'b1;
    fork
      send_aw(offset, aw_delay, aw_at);
      send_w(data, strb, w_delay, w_at);
    join
    later = (aw_at > w_at) ? aw_at : w_at;

    previous = '0;
    while (!bvalid) begin
      if (cycle > later + 2) begin
        fail($sformatf("no BVALID for the write of %h", offset));
        break;
      end
      previous = strobes_now();
      @(negedge clk);
    end
    if (cycle != later + 2) begin
      // Verible splits this message call at its parentheses
      // verilog_format: off
      fail($sformatf("write of %h: BVALID in cycle %0d, handshakes end in %0d", offset, cycle,
                     later));
      // verilog_format: on
    end
    want_resp = write_model(offset, data, strb, want);
    if (previous != want) begin
      // Verible splits this message call at its parentheses
      // verilog_format: off
      fail($sformatf("write of %h data %h strobes %b: job-queue strobes %b, expected %b", offset,
                     data, strb, previous, want));
      // verilog_format: on
    end
    if (strobes_now() != '0) fail($sformatf("write of %h: strobe held into BVALID", offset));
    check_outputs($sformatf("write of %h data %h strobes %b", offset, data, strb));

    // Verible splits the $urandom_range call of a block header
    // verilog_format: off
    repeat ($urandom_range(2, 0)) begin
    // verilog_format: on
      @(negedge clk);
      if (!bvalid) fail("BVALID dropped before BREADY");
    end
    bready = 1'b1;
    if (bresp !== want_resp) begin
      fail($sformatf("write of %h: BRESP %0d, expected %0d", offset, bresp, want_resp));
    end
    @(negedge clk);
    bready = 1'b0;
    write_open = 1'b0;
    if (bvalid) fail("BVALID held after its handshake");
  endtask

  // The value returned is the one held in the cycle of the AR handshake
  task automatic reg_read(input logic [11:0] offset);
    logic [31:0] want;
    logic [ 1:0] want_resp;

    arvalid = 1'b1;
    araddr  = offset;
    arprot  = 3'($urandom);
    #1;
    for (int n = 0; !arready; n++) begin
      if (n == HANDSHAKE_LIMIT) begin
        fail("ARREADY never came");
        break;
      end
      @(negedge clk);
    end
    want_resp = read_model(offset, want) ? RESP_OKAY : RESP_SLVERR;
    @(negedge clk);
    arvalid = 1'b0;
    araddr  = 12'($urandom);
    for (int n = 0; !rvalid; n++) begin
      if (n == HANDSHAKE_LIMIT) begin
        fail($sformatf("no RVALID for the read of %h", offset));
        break;
      end
      @(negedge clk);
    end
    repeat ($urandom_range(2, 0)) @(negedge clk);
    rready = 1'b1;
    if (rdata !== want || rresp !== want_resp) begin
      fail($sformatf(
           "read of %h: %h resp %0d, expected %h resp %0d", offset, rdata, rresp, want, want_resp));
    end
    @(negedge clk);
    rready = 1'b0;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic [11:0] mapped[$];

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (awready || wready || arready || bvalid || rvalid) begin
        fail("ready or valid asserted in reset");
      end
    end
    clear_inputs();
    model_reset();
    rst_n = 1'b1;
  endtask

  // An access presented in the first cycle out of reset is taken in it
  task automatic first_cycle_access();
    #1;
    if (!(awready && wready && arready)) fail("first cycle after reset refuses an access");
    fork
      reg_write(12'h084, 32'h0000_000A, 4'hF, 1'b1);
      reg_read(12'h088);
    join
  endtask

  task automatic check_reset_values();
    foreach (mapped[i]) reg_read(mapped[i]);
    for (int offset = 0; offset < 12'h100; offset += 4) begin
      if (!(12'(offset) inside {mapped})) reg_read(12'(offset));
    end
  endtask

  // ===========================================================================
  // Random accesses
  // ===========================================================================
  function automatic logic [11:0] pick_offset();
    logic [11:0] offset;
    if ($urandom_range(9, 0) != 0) return mapped[$urandom_range(mapped.size()-1, 0)];
    do offset = 12'($urandom) & 12'hFFC; while (offset inside {mapped});
    return offset;
  endfunction

  function automatic logic [31:0] pick_data(input logic [11:0] offset);
    bit small_value;
    small_value = offset inside {12'h028, 12'h030, 12'h048, 12'h050, 12'h068, 12'h074, 12'h02C,
                                 12'h04C};
    if (small_value && $urandom_range(3, 0) != 0) return 32'($urandom_range(20, 0));
    return $urandom;
  endfunction

  task automatic random_accesses(input int ops);
    logic [11:0] offset;
    for (int n = 0; n < ops; n++) begin
      if ($urandom_range(4, 0) == 0) shuffle_inputs();
      offset = pick_offset();
      if ($urandom_range(9, 0) < 6) begin
        reg_write(offset, pick_data(offset), ($urandom_range(9, 0) < 6) ? 4'hF : 4'($urandom));
      end else begin
        reg_read(offset);
      end
      repeat ($urandom_range(2, 0)) @(negedge clk);
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n      = 1'b0;
    errors     = 0;
    cycle      = 0;
    write_open = 1'b0;
    awvalid    = 1'b0;
    awaddr     = '0;
    awprot     = '0;
    wvalid     = 1'b0;
    wdata      = '0;
    wstrb      = '0;
    bready     = 1'b0;
    arvalid    = 1'b0;
    araddr     = '0;
    arprot     = '0;
    rready     = 1'b0;
    clear_inputs();
    // Verible puts each offset of the list on a line of its own
    // verilog_format: off
    mapped = '{12'h000, 12'h004, 12'h008, 12'h00C, 12'h060, 12'h064, 12'h068, 12'h070, 12'h074,
               12'h080, 12'h084, 12'h088, 12'h08C, 12'h090, 12'h094};
    // verilog_format: on
    for (int r = 0; r < RINGS; r++) begin
      for (int field = 0; field < 6; field++) mapped.push_back(ring_reg(r, 12'(4 * field)));
    end

    @(negedge clk);
    apply_reset(5);
    first_cycle_access();
    apply_reset(3);
    check_reset_values();
    random_accesses(OPS);

    // Every register returns to its reset value
    apply_reset(4);
    check_reset_values();
    random_accesses(OPS / 4);

    if (errors != 0) begin
      $display("FAIL csr: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS csr: %0d accesses, capability %h", OPS + OPS / 4, CAPABILITY);
    $finish;
  end

endmodule
