// =============================================================================
// ptd_irq_checker.sv : interrupt reference model against irq and reads
// =============================================================================

// The sibling instance u_mem is reached by upward name lookup, for the status
// of each record that a completion write carried.
module ptd_irq_checker
  import ptd_tb_pkg::*;
#(
    parameter int unsigned ID_W   = 4,
    parameter int unsigned ADDR_W = 48
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s_axil_awvalid,
    input logic              s_axil_awready,
    input logic [      11:0] s_axil_awaddr,
    input logic              s_axil_wvalid,
    input logic              s_axil_wready,
    input logic [      31:0] s_axil_wdata,
    input logic [       3:0] s_axil_wstrb,
    input logic              s_axil_bvalid,
    input logic              s_axil_arvalid,
    input logic              s_axil_arready,
    input logic [      11:0] s_axil_araddr,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,
    input logic [      31:0] s_axil_rdata,
    input logic              m_axi_awvalid,
    input logic              m_axi_awready,
    input logic [  ID_W-1:0] m_axi_awid,
    input logic [ADDR_W-1:0] m_axi_awaddr,
    input logic [       7:0] m_axi_awlen,
    input logic              m_axi_bvalid,
    input logic              m_axi_bready,
    input logic [  ID_W-1:0] m_axi_bid,
    input logic [       1:0] m_axi_bresp,
    input logic              m_axi_arvalid,
    input logic              m_axi_arready,
    input logic [  ID_W-1:0] m_axi_arid,
    input logic [       7:0] m_axi_arlen,
    input logic              m_axi_rvalid,
    input logic              m_axi_rready,
    input logic [  ID_W-1:0] m_axi_rid,
    input logic [       1:0] m_axi_rresp,
    input logic              irq
);

  // Every value is modelled at the exact cycle of the latency table, so the
  // port is compared with no tolerance. Cycle t is the one whose signals are
  // sampled at a rising edge.
  localparam int unsigned RESPONSE_LATENCY = 4;
  localparam int unsigned RESPONSE_SPACING = 2;
  localparam int unsigned AGE_MAX = (1 << 24) - 1;
  localparam int unsigned MAX_SLOTS = 1 << 15;
  localparam int unsigned STATUS_BYTE = 4;

  // A record write holds up to eight records and never crosses a 4 KiB
  // boundary, so each completion burst is a write with its own response
  localparam int unsigned WRITE_RECORDS = 8;
  localparam int unsigned PAGE_BYTES = 4096;

  typedef struct packed {
    logic [31:0] slot;
    logic [31:0] count;
  } cpl_write_t;

  typedef struct packed {
    logic [63:0] due;
    logic [31:0] slot;
  } record_pass_t;

  typedef struct packed {
    logic [63:0] due;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_write_t;

  typedef struct packed {
    logic [63:0] cycle;
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } reg_half_t;

  typedef struct packed {
    logic [11:0] addr;
    logic [3:0]  status;
    logic [31:0] prod;
  } reg_read_t;

  bit                     enabled;
  bit                     trace;

  // ===========================================================================
  // Reference state of the current cycle
  // ===========================================================================
  logic            [15:0] coal_count;
  logic            [23:0] coal_timeout;
  logic            [ 3:0] irq_mask;
  longint unsigned        cpl_base;
  int unsigned            cpl_log2;
  bit                     ring_enable      [        2];
  int unsigned            prod;
  int unsigned            cons;
  int unsigned            age;
  logic            [ 3:0] status;
  logic            [ 2:0] condition;
  bit                     cpl_valid;
  bit                     slot_error       [MAX_SLOTS];
  int unsigned            errors_pending;

  // Values of the previous cycle
  int unsigned            pending_before;
  logic            [ 2:0] condition_before;
  logic                   irq_expected;

  // Completion writes issued, responses taken and records waiting to pass
  cpl_write_t             cpl_writes       [        $];
  bit                     aw_waiting;
  int unsigned            stale;
  bit                     write_failed;
  int unsigned            prod_answered;
  bit                     response_seen;
  longint unsigned        response_cycle;
  longint unsigned        last_pass;
  record_pass_t           passes           [        $];
  longint unsigned        error_sets       [        $];

  // Register writes and reads in flight
  reg_half_t              aw_halves        [        $];
  reg_half_t              w_halves         [        $];
  reg_write_t             reg_writes       [        $];
  reg_read_t              reg_reads        [        $];

  // STATUS.BUSY of each cycle, as far as it decides a CPL_BASE or CPL_SIZE
  // write. The span of a descriptor runs from the first cycle of its read's
  // ARVALID to the cycle in which CPL_PROD passes its record.
  localparam int unsigned DESC_BEATS = DESC_BYTES / BEAT_BYTES;

  typedef struct packed {
    logic [63:0] cycle;
    logic        busy;
    logic        known;
  } busy_edge_t;

  int unsigned span;
  bit          fetch_waiting;
  bit          busy;
  bit          busy_known;
  busy_edge_t  busy_edges    [$];
  int unsigned busy_ignored;

  // A mismatch of the line is reported some cycles later, with the edges
  // that followed it, so the report shows by how much the port was off
  localparam int unsigned REPORT_DELAY = 64;
  bit              report_due;
  longint unsigned report_cycle;
  string           report_text;
  longint unsigned ref_rise_cycle;
  longint unsigned ref_fall_cycle;
  logic            irq_before;
  logic            irq_seen;

  // Statistics
  int unsigned     timer_sets;
  int unsigned     irq_rises;
  int unsigned     status_reads;
  int unsigned     timer_reads;
  int unsigned     prod_reads;
  int unsigned     records_passed;

  function automatic int unsigned cpl_size();
    return 1 << cpl_log2;
  endfunction

  function automatic int unsigned pending();
    return (prod + cpl_size() - cons) % cpl_size();
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) mask[8*i+:8] = {8{strb[i]}};
    return mask;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    return (old & ~byte_mask(strb)) | (data & byte_mask(strb));
  endfunction

  function automatic string state_text();
    return $sformatf(
        "P %0d (PROD %0d CONS %0d), age %0d, COAL_COUNT %0d, COAL_TIMEOUT %0d, status %01h, mask %01h",
        pending(),
        prod,
        cons,
        age,
        coal_count,
        coal_timeout,
        status,
        irq_mask
    );
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  function automatic void reset_state();
    coal_count       = 16'd1;
    coal_timeout     = '0;
    irq_mask         = '0;
    cpl_base         = 0;
    cpl_log2         = 1;
    ring_enable[0]   = 1'b0;
    ring_enable[1]   = 1'b0;
    status           = '0;
    condition        = '0;
    condition_before = '0;
    cpl_valid        = 1'b0;
    irq_expected     = 1'b0;
    cpl_writes.delete();
    aw_waiting    = 1'b0;
    stale         = 0;
    write_failed  = 1'b0;
    response_seen = 1'b0;
    passes.delete();
    error_sets.delete();
    aw_halves.delete();
    w_halves.delete();
    reg_writes.delete();
    reg_reads.delete();
    span          = 0;
    fetch_waiting = 1'b0;
    busy          = 1'b0;
    busy_known    = 1'b1;
    log_busy();
    restart_ring();
  endfunction

  // BASE or SIZE accepted: both indexes restart
  function automatic void restart_ring();
    prod           = 0;
    prod_answered  = 0;
    cons           = 0;
    age            = 0;
    pending_before = 0;
    last_pass      = 0;
    errors_pending = 0;
    foreach (slot_error[i]) slot_error[i] = 1'b0;
  endfunction

  // A port event that the reference cannot follow fails a run under the
  // check. Without it the reference only keeps STATUS.BUSY for the software
  // model, which fails when it asks for a cycle after such an event.
  function automatic void mismatch(input string text);
    if (enabled) fail(text);
    busy_known = 1'b0;
  endfunction

  // ===========================================================================
  // STATUS.BUSY
  // ===========================================================================
  function automatic void log_busy();
    if (busy_edges.size() != 0 && busy_edges[$].busy == busy && busy_edges[$].known == busy_known)
      return;
    busy_edges.push_back('{cycle: cycle, busy: busy, known: busy_known});
  endfunction

  // Descriptors enter the span in the first cycle of their read's ARVALID.
  // A failed descriptor beat discards and reads again descriptors that the
  // count cannot see, so the value is unknown from then until reset.
  function automatic void take_fetch();
    bit desc_valid = m_axi_arvalid && m_axi_arid == ID_W'(RID_DESC);
    if (desc_valid && !fetch_waiting) span += (int'(m_axi_arlen) + 1) / DESC_BEATS;
    fetch_waiting = desc_valid && !m_axi_arready;
    if (m_axi_rvalid && m_axi_rready && m_axi_rid == ID_W'(RID_DESC) && m_axi_rresp != RESP_OKAY)
      busy_known = 1'b0;
    busy = span != 0;
    log_busy();
  endfunction

  // STATUS.BUSY in a cycle the reference has stepped through
  function automatic bit busy_at(input longint unsigned when);
    busy_edge_t edge_at = '0;
    if (when >= cycle) fail($sformatf("STATUS.BUSY of cycle %0d asked in cycle %0d", when, cycle));
    foreach (busy_edges[i]) begin
      if (busy_edges[i].cycle > when) break;
      edge_at = busy_edges[i];
    end
    if (!edge_at.known) begin
      fail($sformatf(
           "STATUS.BUSY of cycle %0d unknown to the reference after a failed descriptor read", when
           ));
    end
    return edge_at.busy;
  endfunction

  // ===========================================================================
  // Register writes, in the cycle they take effect
  // ===========================================================================
  // A BASE or SIZE write of the completion ring is ignored while either ring
  // is enabled or STATUS.BUSY is set
  function automatic bit cpl_setup_open(input logic [11:0] addr);
    if (ring_enable[0] || ring_enable[1]) return 1'b0;
    if (!busy_known) begin
      if (enabled)
        fail($sformatf(
             "write of %03h after a failed descriptor read, with STATUS.BUSY unknown", addr));
      return 1'b1;
    end
    if (busy) begin
      busy_ignored++;
      if (trace) note($sformatf("irq ref: write of %03h ignored while busy", addr));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void apply_write(input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, inout logic [2:0] clear,
                                      inout bit cons_written);
    logic        [31:0] value;
    int unsigned        ahead;
    case (addr)
      R_IRQ_STATUS:   clear |= data[2:0] & {3{strb[0]}};
      R_IRQ_MASK:     irq_mask = 4'(merge(32'(irq_mask), data, strb));
      R_COAL_COUNT:   coal_count = 16'(merge(32'(coal_count), data, strb));
      R_COAL_TIMEOUT: coal_timeout = 24'(merge(32'(coal_timeout), data, strb));
      R_DEC_CTRL:     if (strb[0]) ring_enable[0] = data[0];
      R_ENC_CTRL:     if (strb[0]) ring_enable[1] = data[0];
      R_CPL_ERR: begin
        if (data[0] && strb[0]) begin
          cpl_valid    = 1'b0;
          write_failed = 1'b0;
        end
      end
      R_CPL_CONS: begin
        value = merge(32'(cons), data, strb) & 32'hFFFF;
        ahead = (value + cpl_size() - cons) % cpl_size();
        if (value < cpl_size() && ahead <= pending()) begin
          for (int unsigned n = 0; n < ahead; n++) begin
            if (slot_error[(cons+n)%cpl_size()]) errors_pending--;
            slot_error[(cons+n)%cpl_size()] = 1'b0;
          end
          cons         = value;
          cons_written = 1'b1;
        end
      end
      R_CPL_BASE_LO: begin
        if (cpl_setup_open(addr)) begin
          value    = merge(cpl_base[31:0], data, strb) & 32'hFFFF_FFE0;
          cpl_base = {cpl_base[63:32], value};
          restart_ring();
        end
      end
      R_CPL_BASE_HI: begin
        if (cpl_setup_open(addr)) begin
          value    = merge({16'd0, cpl_base[47:32]}, data, strb) & 32'hFFFF;
          cpl_base = {16'd0, value[15:0], cpl_base[31:0]};
          restart_ring();
        end
      end
      R_CPL_SIZE: begin
        value = merge(32'(cpl_log2), data, strb) & 32'hF;
        if (value != 0 && cpl_setup_open(addr)) begin
          cpl_log2 = value;
          restart_ring();
        end
      end
      default:        ;
    endcase
  endfunction

  // ===========================================================================
  // Completion writes and their responses
  // ===========================================================================
  function automatic void issue_write(input longint unsigned addr, input int unsigned beats);
    longint unsigned offset = addr - cpl_base;
    int unsigned     slot = int'(offset / CPL_BYTES);
    if (addr < cpl_base || offset % CPL_BYTES != 0 || slot + beats > cpl_size()) begin
      mismatch($sformatf(
               "completion write at %012h, %0d beats, outside the ring of %0d at %012h",
               addr,
               beats,
               cpl_size(),
               cpl_base
               ));
    end
    if (write_failed || stale != 0) begin
      mismatch($sformatf(
               "completion write at slot %0d issued after a failed write, %0d %s",
               slot,
               stale,
               "earlier writes still unanswered"
               ));
    end
    if (beats > WRITE_RECORDS || addr % PAGE_BYTES + longint'(beats) * CPL_BYTES > PAGE_BYTES) begin
      mismatch($sformatf(
               "completion write at %012h of %0d records, not one write of section 4.3", addr, beats
               ));
    end
    cpl_writes.push_back('{slot: slot, count: beats});
    if (trace) begin
      note($sformatf("irq ref: burst of records %0d to %0d at %012h", slot, slot + beats - 1, addr
           ));
    end
  endfunction

  // Responses are taken at most every RESPONSE_SPACING cycles, stale and
  // failed ones included. Records pass one per cycle in slot order.
  function automatic void take_response(input logic [1:0] resp);
    cpl_write_t      write;
    longint unsigned taken = cycle;
    longint unsigned due;
    if (response_seen && taken < response_cycle + RESPONSE_SPACING) begin
      taken = response_cycle + RESPONSE_SPACING;
    end
    response_seen  = 1'b1;
    response_cycle = taken;
    if (trace)
      note($sformatf("irq ref: response %s, taken %0d cycles later", resp_name(resp), taken - cycle
           ));
    if (cpl_writes.size() == 0) begin
      mismatch("completion write response without a write");
      return;
    end
    write = cpl_writes.pop_front();

    // Responses to writes issued before a failure change nothing
    if (stale != 0) begin
      stale--;
      return;
    end
    if (write.slot != prod_answered) begin
      mismatch(
          $sformatf(
          "completion write at slot %0d answered with CPL_PROD at %0d", write.slot, prod_answered));
    end
    if (resp != RESP_OKAY) begin
      write_failed = 1'b1;
      stale        = cpl_writes.size();
      error_sets.push_back(taken + RESPONSE_LATENCY);
      return;
    end
    prod_answered = (prod_answered + write.count) % cpl_size();
    due = taken + RESPONSE_LATENCY;
    for (int unsigned n = 0; n < write.count; n++) begin
      if (due <= last_pass) due = last_pass + 1;
      passes.push_back('{due: due, slot: write.slot + n});
      last_pass = due;
      records_passed++;
    end
  endfunction

  function automatic void pass_record(input int unsigned slot);
    record_t record = u_mem.mem.read_record(cpl_base + longint'(slot) * CPL_BYTES);
    if (record[8*STATUS_BYTE+:8] != 8'(ST_OK)) begin
      slot_error[slot] = 1'b1;
      errors_pending++;
    end
    prod = (prod + 1) % cpl_size();
    if (span == 0) mismatch($sformatf("record %0d passed with no descriptor in the span", slot));
    else span--;
    if (trace) note($sformatf("irq ref: record %0d passed, %s", slot, state_text()));
  endfunction

  // ===========================================================================
  // One cycle of the reference
  // ===========================================================================
  function automatic void step();
    logic      [2:0] clear = '0;
    bit              cons_written = 1'b0;
    logic            timer_before = status[1];
    reg_half_t       aw_half;
    reg_half_t       w_half;

    // CPL_PROD, register writes and CPL_ERR.VALID of this cycle
    while (passes.size() != 0 && passes[0].due <= cycle) begin
      if (passes[0].due < cycle) mismatch("record pass skipped by the reference");
      pass_record(passes[0].slot);
      void'(passes.pop_front());
    end
    take_fetch();
    while (reg_writes.size() != 0 && reg_writes[0].due <= cycle) begin
      if (!s_axil_bvalid) mismatch("register write took effect without its write response");
      apply_write(reg_writes[0].addr, reg_writes[0].data, reg_writes[0].strb, clear, cons_written);
      if (trace) begin
        note($sformatf(
             "irq ref: write %03h %08h in effect, %s",
             reg_writes[0].addr,
             reg_writes[0].data,
             state_text()
             ));
      end
      void'(reg_writes.pop_front());
    end
    while (error_sets.size() != 0 && error_sets[0] <= cycle) begin
      cpl_valid = 1'b1;
      void'(error_sets.pop_front());
    end

    // Age counter
    if (cons_written || pending() == 0 || pending_before == 0) age = 0;
    else if (age < AGE_MAX) age++;

    // Status loaded from the causes of the previous cycle
    status[2:0] = condition_before | (status[2:0] & ~clear);
    status[3]   = cpl_valid;
    if (status[1] && !timer_before) timer_sets++;

    // Causes of this cycle
    condition[0] = coal_count != 0 && pending() >= 32'(coal_count);
    condition[1] = coal_timeout != 0 && pending() > 0 && age >= 32'(coal_timeout);
    condition[2] = errors_pending != 0;
    if (trace && (condition != condition_before || clear != 0)) begin
      note($sformatf("irq ref: causes %03b, clear %03b, %s", condition, clear, state_text()));
    end

    // Register reads return the value of their address cycle
    if (s_axil_rvalid && s_axil_rready && reg_reads.size() != 0) begin
      if (enabled) check_read(reg_reads.pop_front());
      else void'(reg_reads.pop_front());
    end
    if (s_axil_arvalid && s_axil_arready) begin
      reg_reads.push_back('{addr: s_axil_araddr, status: status, prod: 32'(prod)});
    end

    // Register writes take effect WRITE_EFFECT cycles after both halves
    if (s_axil_awvalid && s_axil_awready) begin
      aw_halves.push_back('{cycle: cycle, addr: s_axil_awaddr, data: '0, strb: '0});
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_halves.push_back('{cycle: cycle, addr: '0, data: s_axil_wdata, strb: s_axil_wstrb});
    end
    while (aw_halves.size() != 0 && w_halves.size() != 0) begin
      aw_half = aw_halves.pop_front();
      w_half  = w_halves.pop_front();
      reg_writes.push_back(
          '{due: (aw_half.cycle > w_half.cycle ? aw_half.cycle : w_half.cycle) + WRITE_EFFECT,
          addr: aw_half.addr, data: w_half.data, strb: w_half.strb});
    end

    // A write counts as issued in the first cycle of its AWVALID (section 2.4
    // of the specification). One issued in the cycle of a failed response is
    // one of the stale ones.
    if (m_axi_awvalid && !aw_waiting && m_axi_awid == ID_W'(WID_CPL)) begin
      issue_write(longint'(m_axi_awaddr), int'(m_axi_awlen) + 1);
    end
    aw_waiting = m_axi_awvalid && !m_axi_awready;
    if (m_axi_bvalid && m_axi_bready && m_axi_bid == ID_W'(WID_CPL)) take_response(m_axi_bresp);

    irq_expected     = |(status & irq_mask);
    pending_before   = pending();
    condition_before = condition;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic void check_line();
    if (irq_expected && !irq_before) ref_rise_cycle = cycle;
    if (!irq_expected && irq_before) ref_fall_cycle = cycle;
    irq_before = irq_expected;
    if (irq !== irq_seen) begin
      if (irq) irq_rises++;
      if (report_due) begin
        report_text = {
          report_text,
          $sformatf(
              ", irq went %0d at cycle %0d, %0d cycles after the reference",
              irq,
              cycle,
              cycle - (irq ? ref_rise_cycle : ref_fall_cycle)
          )
        };
      end
      if (trace) note($sformatf("irq ref: irq went %0d", irq));
    end
    irq_seen = irq;

    if (irq !== irq_expected && !report_due) begin
      report_due = 1'b1;
      report_cycle = cycle + REPORT_DELAY;
      report_text = $sformatf("irq %0d at cycle %0d, reference %0d; %s", irq, cycle, irq_expected,
                              state_text());
    end
    if (report_due && cycle >= report_cycle) fail(report_text);
  endfunction

  function automatic void check_read(input reg_read_t read);
    if (read.addr == R_IRQ_STATUS) begin
      status_reads++;
      if (s_axil_rdata[1]) timer_reads++;
      if (s_axil_rdata != 32'(read.status)) begin
        fail($sformatf(
             "IRQ_STATUS read %08h, reference %01h; %s", s_axil_rdata, read.status, state_text()));
      end
    end else if (read.addr == R_CPL_PROD) begin
      prod_reads++;
      if (s_axil_rdata != read.prod) begin
        fail($sformatf(
             "CPL_PROD read %08h, reference %0d; %s", s_axil_rdata, read.prod, state_text()));
      end
    end
  endfunction

  initial begin
    enabled        = $test$plusargs("irq_ref");
    trace          = $test$plusargs("irq_trace");
    busy_ignored   = 0;
    timer_sets     = 0;
    irq_rises      = 0;
    status_reads   = 0;
    timer_reads    = 0;
    prod_reads     = 0;
    records_passed = 0;
    irq_seen       = 1'b0;
    irq_before     = 1'b0;
    report_due     = 1'b0;
    ref_rise_cycle = 0;
    ref_fall_cycle = 0;
    reset_state();
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reset_state();
        irq_seen   = 1'b0;
        irq_before = 1'b0;
        continue;
      end
      if (enabled) check_line();
      step();
    end
  end

  // ===========================================================================
  // End of run
  // ===========================================================================
  // +min_timer_sets=N fails a run in which the reference set TIMER fewer times
  function automatic void finish();
    int unsigned least = 0;
    if (!enabled) return;
    if (report_due) fail(report_text);
    note($sformatf(
         "interrupt reference: TIMER set %0d times, irq rose %0d times, %0d IRQ_STATUS reads (%0d with TIMER), %0d CPL_PROD reads, %0d records passed, %0d completion ring writes ignored while busy",
         timer_sets,
         irq_rises,
         status_reads,
         timer_reads,
         prod_reads,
         records_passed,
         busy_ignored
         ));
    void'($value$plusargs("min_timer_sets=%d", least));
    if (timer_sets < least) begin
      fail($sformatf("TIMER set %0d times, the run asks for at least %0d", timer_sets, least));
    end
  endfunction

endmodule
