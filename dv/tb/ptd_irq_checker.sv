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
    input logic              irq
);

  // The reference runs at the earliest timing the interface specification
  // allows. The port may follow it by IRQ_LAG cycles, for a status bit loaded
  // at the end of the cycle in which its condition holds. A register write
  // takes effect from the cycle after its handshake up to its write response.
  // In between, every output that the write can change is unknown, and a
  // cause that differs between the two is unknown until a clear settles it.
  // Unknown bits are kept in masks beside the values, because the simulator
  // has no X.
  localparam int unsigned IRQ_LAG = 1;

  // A completion write response moves CPL_PROD in the next cycle, because an
  // error record sets ERROR in the cycle after it is written. +cpl_delay=N
  // moves it N cycles after an OKAY response instead, as a waiver of that
  // latency alone while the rest of the model is checked. A failed response
  // sets CPL_ERR.VALID in the next cycle either way.
  localparam int unsigned CPL_DELAY = 1;
  localparam int unsigned AGE_MAX = (1 << 24) - 1;
  localparam int unsigned MAX_SLOTS = 1 << 15;
  localparam int unsigned STATUS_BYTE = 4;

  typedef struct packed {
    logic [31:0] slot;
    logic [31:0] count;
  } cpl_write_t;

  bit                     enabled;
  bit                     trace;

  // ===========================================================================
  // Reference state, as seen in the current cycle
  // ===========================================================================
  logic            [15:0] coal_count;
  logic            [23:0] coal_timeout;
  logic            [ 3:0] irq_mask;
  longint unsigned        cpl_base;
  int unsigned            cpl_log2;
  bit                     ring_enable    [        2];
  int unsigned            prod;
  int unsigned            prod_answered;
  int unsigned            cons;
  int unsigned            age;
  logic            [ 3:0] status;
  logic            [ 3:0] status_unknown;
  bit                     cpl_valid;
  bit                     slot_error     [MAX_SLOTS];
  int unsigned            errors_pending;

  // Completion writes issued, and how many of them went out before a failure
  cpl_write_t             cpl_writes     [        $];
  int unsigned            stale;

  // Records answered and waiting for the completion delay
  typedef struct packed {
    logic [63:0] due;
    logic [31:0] slot;
    logic [31:0] count;
  } response_t;

  int unsigned            cpl_delay;

  // Register write between its handshake and its response, and the causes
  // as they stand if it has not yet taken effect
  bit                     write_open;
  bit                     cons_open;
  logic            [ 2:0] clear_open;
  logic            [ 2:0] clear_blocked;
  logic            [ 3:0] old_mask;
  int unsigned            old_cons;
  int unsigned            age_low;
  int unsigned            age_early;
  int unsigned            age_late;
  int unsigned            old_errors;
  longint unsigned        now;
  response_t              responses      [        $];

  // Register write being assembled
  bit                     aw_seen;
  bit                     w_seen;
  logic            [11:0] write_addr;
  logic            [31:0] write_data;
  logic            [ 3:0] write_strb;

  // Reference outputs of this and the last IRQ_LAG cycles, newest first
  logic                   irq_history    [IRQ_LAG+1];
  logic                   irq_unknown    [IRQ_LAG+1];
  logic            [ 3:0] status_history [IRQ_LAG+1];
  logic            [ 3:0] unknown_history[IRQ_LAG+1];
  int unsigned            prod_history   [IRQ_LAG+1];

  // Register read in flight
  bit                     read_open;
  logic            [11:0] read_addr;
  logic            [ 3:0] seen_one;
  logic            [ 3:0] seen_zero;
  int unsigned            prod_seen      [        $];

  // A mismatch of the line is reported some cycles later, with the edges
  // that followed it, so the report shows by how much the port was late
  localparam int unsigned REPORT_DELAY = 64;
  bit              report_due;
  longint unsigned report_cycle;
  string           report_text;
  longint unsigned ref_rise_cycle;
  longint unsigned ref_fall_cycle;

  // Statistics
  int unsigned     timer_sets;
  int unsigned     irq_rises;
  int unsigned     status_reads;
  int unsigned     timer_reads;
  int unsigned     prod_reads;
  logic            irq_seen;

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
    coal_count     = 16'd1;
    coal_timeout   = '0;
    irq_mask       = '0;
    cpl_base       = 0;
    cpl_log2       = 1;
    ring_enable[0] = 1'b0;
    ring_enable[1] = 1'b0;
    prod           = 0;
    prod_answered  = 0;
    cons           = 0;
    old_cons       = 0;
    old_errors     = 0;
    age            = 0;
    age_low        = 0;
    status         = '0;
    status_unknown = '0;
    old_mask       = '0;
    cpl_valid      = 1'b0;
    errors_pending = 0;
    foreach (slot_error[i]) slot_error[i] = 1'b0;
    cpl_writes.delete();
    responses.delete();
    write_open    = 1'b0;
    cons_open     = 1'b0;
    clear_open    = '0;
    clear_blocked = '0;
    stale         = 0;
    aw_seen       = 1'b0;
    w_seen        = 1'b0;
    read_open     = 1'b0;
    for (int d = 0; d <= IRQ_LAG; d++) begin
      irq_history[d]     = 1'b0;
      irq_unknown[d]     = 1'b0;
      status_history[d]  = '0;
      unknown_history[d] = '0;
      prod_history[d]    = 0;
    end
  endfunction

  // BASE or SIZE accepted: both indexes restart
  function automatic void restart_ring();
    prod           = 0;
    prod_answered  = 0;
    cons           = 0;
    old_cons       = 0;
    old_errors     = 0;
    age            = 0;
    age_low        = 0;
    errors_pending = 0;
    foreach (slot_error[i]) slot_error[i] = 1'b0;
  endfunction

  // ===========================================================================
  // Register writes
  // ===========================================================================
  // A BASE or SIZE write of the completion ring is also ignored while
  // STATUS.BUSY is set. The runs under this check set the ring up before they
  // enable a descriptor ring, so only ENABLE is followed here.
  function automatic void apply_write(input logic [11:0] addr, input logic [31:0] data,
                                      input logic [3:0] strb, output logic [2:0] clear,
                                      output bit cons_written);
    logic        [31:0] value;
    int unsigned        ahead;
    clear        = '0;
    cons_written = 1'b0;
    case (addr)
      R_IRQ_STATUS:   clear = data[2:0] & {3{strb[0]}};
      R_IRQ_MASK: begin
        old_mask = irq_mask;
        irq_mask = 4'(merge(32'(irq_mask), data, strb));
      end
      R_COAL_COUNT:   coal_count = 16'(merge(32'(coal_count), data, strb));
      R_COAL_TIMEOUT: coal_timeout = 24'(merge(32'(coal_timeout), data, strb));
      R_CPL_ERR:      if (data[0] && strb[0]) cpl_valid = 1'b0;
      R_DEC_CTRL:     if (strb[0]) ring_enable[0] = data[0];
      R_ENC_CTRL:     if (strb[0]) ring_enable[1] = data[0];
      R_CPL_CONS: begin
        value = merge(32'(cons), data, strb) & 32'hFFFF;
        ahead = (value + cpl_size() - cons) % cpl_size();
        if (value < cpl_size() && ahead <= pending()) begin
          cons_open  = 1'b1;
          old_cons   = cons;
          old_errors = errors_pending;
          for (int unsigned n = 0; n < ahead; n++) begin
            if (slot_error[(cons+n)%cpl_size()]) errors_pending--;
            slot_error[(cons+n)%cpl_size()] = 1'b0;
          end
          cons         = value;
          cons_written = 1'b1;
        end
      end
      R_CPL_BASE_LO: begin
        if (!ring_enable[0] && !ring_enable[1]) begin
          value    = merge(cpl_base[31:0], data, strb) & 32'hFFFF_FFE0;
          cpl_base = {cpl_base[63:32], value};
          restart_ring();
        end
      end
      R_CPL_BASE_HI: begin
        if (!ring_enable[0] && !ring_enable[1]) begin
          value    = merge({16'd0, cpl_base[47:32]}, data, strb) & 32'hFFFF;
          cpl_base = {16'd0, value[15:0], cpl_base[31:0]};
          restart_ring();
        end
      end
      R_CPL_SIZE: begin
        value = merge(32'(cpl_log2), data, strb) & 32'hF;
        if (!ring_enable[0] && !ring_enable[1] && value != 0) begin
          cpl_log2 = value;
          restart_ring();
        end
      end
      default:        ;
    endcase
  endfunction

  // ===========================================================================
  // Completion writes
  // ===========================================================================
  function automatic void issue_write(input longint unsigned addr, input int unsigned beats);
    longint unsigned offset = addr - cpl_base;
    int unsigned     slot = int'(offset / CPL_BYTES);
    if (addr < cpl_base || offset % CPL_BYTES != 0 || slot + beats > cpl_size()) begin
      fail($sformatf(
           "completion write at %012h, %0d beats, outside the ring of %0d at %012h",
           addr,
           beats,
           cpl_size(),
           cpl_base
           ));
    end
    if (cpl_valid || stale != 0) begin
      fail($sformatf(
           "completion write at slot %0d issued with CPL_ERR.VALID %0d and %0d %s",
           slot,
           cpl_valid,
           stale,
           "earlier writes still unanswered"
           ));
    end
    cpl_writes.push_back('{slot: slot, count: beats});
  endfunction

  function automatic void take_response(input logic [1:0] resp);
    cpl_write_t write;
    if (cpl_writes.size() == 0) fail("completion write response without a write");
    write = cpl_writes.pop_front();

    // Responses to writes issued before a failure change nothing
    if (stale != 0) begin
      stale--;
      return;
    end
    if (write.slot != prod_answered) begin
      fail($sformatf(
           "completion write at slot %0d answered with CPL_PROD at %0d", write.slot, prod_answered
           ));
    end
    if (resp != RESP_OKAY) begin
      cpl_valid = 1'b1;
      stale     = cpl_writes.size();
      return;
    end
    prod_answered = (prod_answered + write.count) % cpl_size();
    responses.push_back('{due: now + 64'(cpl_delay) - 1, slot: write.slot, count: write.count});
  endfunction

  function automatic void advance_prod(input int unsigned first, input int unsigned count);
    record_t     record;
    int unsigned slot;
    for (int unsigned n = 0; n < count; n++) begin
      slot   = first + n;
      record = u_mem.mem.read_record(cpl_base + longint'(slot) * CPL_BYTES);
      if (record[8*STATUS_BYTE+:8] != 8'(ST_OK)) begin
        slot_error[slot] = 1'b1;
        errors_pending++;
        old_errors++;
      end
    end
    prod = (prod + count) % cpl_size();
  endfunction

  // ===========================================================================
  // One cycle of the reference
  // ===========================================================================
  function automatic void step();
    int unsigned       pending_before = pending();
    int unsigned       old_pending_before;
    int unsigned       old_pending;
    logic              irq_next = |(status & ~status_unknown & irq_mask);
    logic              irq_next_unknown = !irq_next && |(status_unknown & irq_mask);
    logic              irq_old = |(status & ~status_unknown & old_mask);
    logic        [2:0] condition_unknown = '0;
    bit                closing;
    logic        [2:0] clear = '0;
    logic        [2:0] condition;
    logic        [2:0] old_condition;
    bit                cons_written = 1'b0;
    logic              timer_before = status[1];

    if (s_axil_awvalid && s_axil_awready) begin
      aw_seen    = 1'b1;
      write_addr = s_axil_awaddr;
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_seen     = 1'b1;
      write_data = s_axil_wdata;
      write_strb = s_axil_wstrb;
    end
    // Output changes of a mask write may come late
    if (write_open && !irq_next_unknown && irq_next != irq_old) irq_next_unknown = 1'b1;

    // A write response closes the window of its write, one cycle later
    closing = write_open && s_axil_bvalid;
    if (aw_seen && w_seen) begin
      aw_seen    = 1'b0;
      w_seen     = 1'b0;
      write_open = 1'b1;
      closing    = 1'b0;
      old_mask   = irq_mask;
      apply_write(write_addr, write_data, write_strb, clear, cons_written);
      clear_open    = clear;
      clear_blocked = '0;
      if (trace)
        note($sformatf("irq ref: write %03h %08h, %s", write_addr, write_data, state_text()));
    end
    old_pending_before = (prod + cpl_size() - old_cons) % cpl_size();

    // A write issued in the cycle of a failed response is one of the stale ones
    if (m_axi_awvalid && m_axi_awready && m_axi_awid == ID_W'(WID_CPL)) begin
      issue_write(longint'(m_axi_awaddr), int'(m_axi_awlen) + 1);
    end
    if (m_axi_bvalid && m_axi_bready && m_axi_bid == ID_W'(WID_CPL)) take_response(m_axi_bresp);
    while (responses.size() != 0 && responses[0].due <= now) begin
      if (trace)
        note($sformatf(
             "irq ref: records %0d to %0d answered",
             responses[0].slot,
             responses[0].slot + responses[0].count - 1
             ));
      advance_prod(responses[0].slot, responses[0].count);
      void'(responses.pop_front());
    end
    now++;

    // Age counter restarted at the earliest and at the latest effect of the
    // last CPL_CONS write
    if (cons_written || pending_before == 0) age = 0;
    else if (age < AGE_MAX) age++;
    if (cons_open && closing || old_pending_before == 0) age_low = 0;
    else if (age_low < AGE_MAX) age_low++;
    age_early = age > age_low ? age : age_low;
    age_late = age > age_low ? age_low : age;

    // Causes
    condition[0] = coal_count != 0 && pending() >= coal_count;
    condition[1] = coal_timeout != 0 && pending() > 0 && age_early >= coal_timeout;
    if (condition[1] && age_late < coal_timeout) condition_unknown[1] = 1'b1;
    condition[2] = errors_pending != 0;
    if (cons_open) begin
      old_pending      = (prod + cpl_size() - old_cons) % cpl_size();
      old_condition[0] = coal_count != 0 && old_pending >= coal_count;
      old_condition[1] = coal_timeout != 0 && old_pending > 0 && age_low >= coal_timeout;
      old_condition[2] = old_errors != 0;
      condition_unknown |= old_condition ^ condition;
    end
    if (trace && (condition != status_history[0][2:0] || condition_unknown != 0 || clear != 0)) begin
      note($sformatf(
           "irq ref: causes %03b, unknown %03b, clear %03b, %s",
           condition,
           condition_unknown,
           clear,
           state_text()
           ));
    end
    // A clear takes effect somewhere in its window, so a cleared bit is X
    // until the window closes, and stays X if its condition held in between
    for (int b = 0; b < 3; b++) begin
      bit cause_set = condition[b] && !condition_unknown[b];
      bit cause_clear = !condition[b] && !condition_unknown[b];
      bit bit_clear = !status[b] && !status_unknown[b];
      if (clear_open[b] && !cause_clear) clear_blocked[b] = 1'b1;
      if (cause_set || (!clear_open[b] && status[b] && !status_unknown[b])) begin
        status[b]         = 1'b1;
        status_unknown[b] = 1'b0;
      end else if (!clear_open[b] || (!closing && bit_clear)) begin
        status_unknown[b] = status_unknown[b] || condition_unknown[b];
        status[b]         = 1'b0;
      end else if (!closing || clear_blocked[b] || condition_unknown[b]) begin
        status[b]         = 1'b0;
        status_unknown[b] = 1'b1;
      end else begin
        status[b]         = 1'b0;
        status_unknown[b] = 1'b0;
      end
    end
    if (closing) begin
      write_open = 1'b0;
      cons_open  = 1'b0;
      clear_open = '0;
      old_cons   = cons;
      old_errors = errors_pending;
    end
    status[3] = cpl_valid;
    if (status[1] && !timer_before) timer_sets++;

    for (int d = IRQ_LAG; d > 0; d--) begin
      irq_history[d]     = irq_history[d-1];
      irq_unknown[d]     = irq_unknown[d-1];
      status_history[d]  = status_history[d-1];
      unknown_history[d] = unknown_history[d-1];
      prod_history[d]    = prod_history[d-1];
    end
    irq_history[0]     = irq_next;
    irq_unknown[0]     = irq_next_unknown;
    status_history[0]  = status;
    unknown_history[0] = status_unknown;
    prod_history[0]    = prod;
  endfunction

  // ===========================================================================
  // Checks
  // ===========================================================================
  function automatic void check_line();
    bit    match = 1'b0;
    string text = "";
    for (int d = 0; d <= IRQ_LAG; d++) begin
      if (irq === irq_history[d] || irq_unknown[d]) match = 1'b1;
      text = {text, irq_unknown[d] ? "?" : $sformatf("%0d", irq_history[d])};
    end

    // Edges of the reference and of the port
    if (irq_history[0] && !irq_history[1]) ref_rise_cycle = cycle;
    if (!irq_history[0] && irq_history[1]) ref_fall_cycle = cycle;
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
    end
    if (trace && irq !== irq_seen) note($sformatf("irq ref: irq went %0d", irq));
    irq_seen = irq;

    if (!match && !report_due) begin
      report_due = 1'b1;
      report_cycle = cycle + REPORT_DELAY;
      report_text = $sformatf(
          "irq %0d at cycle %0d, reference %s over the last %0d cycles, newest first; %s",
          irq,
          cycle,
          text,
          IRQ_LAG + 1,
          state_text()
      );
    end
    if (report_due && cycle >= report_cycle) fail(report_text);
  endfunction

  function automatic void add_to_window(input int d);
    for (int b = 0; b < 4; b++) begin
      if (status_history[d][b] || unknown_history[d][b]) seen_one[b] = 1'b1;
      if (!status_history[d][b] || unknown_history[d][b]) seen_zero[b] = 1'b1;
    end
    prod_seen.push_back(prod_history[d]);
  endfunction

  // A read returns the register at some cycle from its address handshake to
  // its data handshake, each shifted by up to IRQ_LAG
  function automatic void track_read();
    bit    good = 1'b1;
    string name;
    if (s_axil_arvalid && s_axil_arready) begin
      read_open = 1'b1;
      read_addr = s_axil_araddr;
      seen_one  = '0;
      seen_zero = '0;
      prod_seen.delete();
      for (int d = IRQ_LAG; d > 0; d--) add_to_window(d);
    end
    if (!read_open) return;
    add_to_window(0);
    if (!(s_axil_rvalid && s_axil_rready)) return;
    read_open = 1'b0;

    if (read_addr == R_IRQ_STATUS) begin
      name = "IRQ_STATUS";
      status_reads++;
      if (s_axil_rdata[1]) timer_reads++;
      if (s_axil_rdata[31:4] != 0) good = 1'b0;
      for (int b = 0; b < 4; b++) begin
        if (s_axil_rdata[b] ? !seen_one[b] : !seen_zero[b]) good = 1'b0;
      end
    end else if (read_addr == R_CPL_PROD) begin
      name = "CPL_PROD";
      prod_reads++;
      good = 1'b0;
      foreach (prod_seen[i]) if (s_axil_rdata == 32'(prod_seen[i])) good = 1'b1;
    end else begin
      return;
    end
    if (!good) begin
      fail($sformatf(
           "%s read %08h, reference %s; %s",
           name,
           s_axil_rdata,
           name == "CPL_PROD" ? $sformatf(
               "%p", prod_seen
           ) : $sformatf(
               "bits seen set %01h, seen clear %01h", seen_one, seen_zero
           ),
           state_text()
           ));
    end
  endfunction

  initial begin
    enabled   = $test$plusargs("irq_ref");
    trace     = $test$plusargs("irq_trace");
    cpl_delay = CPL_DELAY;
    void'($value$plusargs("cpl_delay=%d", cpl_delay));
    if (cpl_delay == 0) fail("+cpl_delay must be 1 or more");
    now            = 0;
    timer_sets     = 0;
    irq_rises      = 0;
    status_reads   = 0;
    timer_reads    = 0;
    prod_reads     = 0;
    irq_seen       = 1'b0;
    report_due     = 1'b0;
    ref_rise_cycle = 0;
    ref_fall_cycle = 0;
    reset_state();
    if (enabled) begin
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          reset_state();
          irq_seen = 1'b0;
          continue;
        end
        check_line();
        track_read();
        step();
      end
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
         "interrupt reference, completion delay %0d: TIMER set %0d times, irq rose %0d times, %0d IRQ_STATUS reads (%0d with TIMER), %0d CPL_PROD reads",
         cpl_delay,
         timer_sets,
         irq_rises,
         status_reads,
         timer_reads,
         prod_reads
         ));
    void'($value$plusargs("min_timer_sets=%d", least));
    if (timer_sets < least) begin
      fail($sformatf("TIMER set %0d times, the run asks for at least %0d", timer_sets, least));
    end
  endfunction

endmodule
