// =============================================================================
// ptd_axil_master.sv : AXI4-Lite master tasks with response checks
// =============================================================================

module ptd_axil_master
  import ptd_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic        awvalid,
    input  logic        awready,
    output logic [11:0] awaddr,
    output logic [ 2:0] awprot,
    output logic        wvalid,
    input  logic        wready,
    output logic [31:0] wdata,
    output logic [ 3:0] wstrb,
    input  logic        bvalid,
    output logic        bready,
    input  logic [ 1:0] bresp,
    output logic        arvalid,
    input  logic        arready,
    output logic [11:0] araddr,
    output logic [ 2:0] arprot,
    input  logic        rvalid,
    output logic        rready,
    input  logic [31:0] rdata,
    input  logic [ 1:0] rresp
);

  localparam int unsigned TIMEOUT = 2000;
  localparam logic [11:0] PROBE_FIRST = 12'h100;

  // Requests are served by one write and one read process, so the caller
  // side stays small when Verilator inlines it at every call site.
  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
    int unsigned ticket;
  } request_t;

  // An access of the early mode between its address and its response
  typedef struct packed {
    bit              probe;
    bit              accepted;
    int unsigned     ticket;
    logic [11:0]     addr;
    longint unsigned accepted_at;
  } pending_t;

  int unsigned            max_gap;
  bit                     no_gap;
  bit                     aw_done;
  bit                     w_done;
  bit                     aborted;
  longint unsigned        accept_cycle;

  request_t               write_queue  [$];
  request_t               read_queue   [$];
  int unsigned            writes_asked;
  int unsigned            writes_done;
  int unsigned            reads_asked;
  int unsigned            reads_done;
  logic            [ 1:0] write_results[int unsigned];
  logic            [33:0] read_results [int unsigned];
  event                   write_kick;
  event                   read_kick;

  bit                     early;
  int unsigned            max_stall;
  pending_t               write_pending[$];
  pending_t               read_pending [$];
  bit                     write_busy;
  bit                     read_busy;

  // Channels held back by a test until the next reset
  bit                     hold_aw;
  bit                     hold_w;
  bit                     hold_b;
  bit                     hold_r;

  initial begin
    max_gap      = 3;
    no_gap       = 1'b0;
    aw_done      = 1'b0;
    w_done       = 1'b0;
    aborted      = 1'b0;
    accept_cycle = 0;
    writes_asked = 0;
    writes_done  = 0;
    reads_asked  = 0;
    reads_done   = 0;
    write_busy   = 1'b0;
    read_busy    = 1'b0;
    hold_aw      = 1'b0;
    hold_w       = 1'b0;
    hold_b       = 1'b0;
    hold_r       = 1'b0;
    early        = $test$plusargs("axil_early");
    max_stall    = 16;
    void'($value$plusargs("axil_gap=%d", max_gap));
    void'($value$plusargs("axil_stall=%d", max_stall));
    awvalid <= 1'b0;
    awaddr  <= '0;
    awprot  <= '0;
    wvalid  <= 1'b0;
    wdata   <= '0;
    wstrb   <= '0;
    bready  <= 1'b0;
    arvalid <= 1'b0;
    araddr  <= '0;
    arprot  <= '0;
    rready  <= 1'b0;
  end

  // A reset releases every held channel
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) {hold_aw, hold_w, hold_b, hold_r} = '0;
    end
  end

  function automatic int unsigned gap();
    return no_gap ? 0 : $urandom_range(max_gap, 0);
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    /* verilator no_inline_task */
    logic [11:0] word = {addr[11:2], 2'b00};
    case (word)
      R_ID, R_VERSION, R_CAPABILITY, R_STATUS,
      R_DEC_BASE_LO, R_DEC_BASE_HI, R_DEC_SIZE, R_DEC_CTRL, R_DEC_PROD, R_DEC_CONS,
      R_ENC_BASE_LO, R_ENC_BASE_HI, R_ENC_SIZE, R_ENC_CTRL, R_ENC_PROD, R_ENC_CONS,
      R_CPL_BASE_LO, R_CPL_BASE_HI, R_CPL_SIZE, R_CPL_PROD, R_CPL_CONS,
      R_IRQ_STATUS, R_IRQ_MASK, R_COAL_COUNT, R_COAL_TIMEOUT, R_CPL_ERR, R_CPL_ERR_INDEX:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Caller side
  // ===========================================================================
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int unsigned ticket = writes_asked;
    writes_asked++;
    write_queue.push_back('{addr, data, strb, ticket});
    ->write_kick;
    while (writes_done <= ticket) @(posedge clk);
    resp = write_results[ticket];
    write_results.delete(ticket);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned ticket = reads_asked;
    reads_asked++;
    read_queue.push_back('{addr, 32'h0, 4'h0, ticket});
    ->read_kick;
    while (reads_done <= ticket) @(posedge clk);
    {resp, data} = read_results[ticket];
    read_results.delete(ticket);
  endtask

  // ===========================================================================
  // Write server
  // ===========================================================================
  task automatic send_address(input logic [11:0] addr, input int unsigned delay);
    repeat (delay) @(posedge clk);
    if (hold_aw) begin
      while (hold_aw && rst_n) @(posedge clk);
      if (!rst_n) return;
    end
    awvalid <= 1'b1;
    awaddr  <= addr;
    awprot  <= 3'($urandom);
    for (int i = 0; i < TIMEOUT; i++) begin
      @(posedge clk);
      if (!rst_n) break;
      if (awready) begin
        aw_done = 1'b1;
        break;
      end
    end
    awvalid <= 1'b0;
    if (!aw_done && rst_n) fail($sformatf("AXI-Lite write address %03h not accepted", addr));
  endtask

  task automatic send_data(input logic [31:0] data, input logic [3:0] strb,
                           input int unsigned delay);
    repeat (delay) @(posedge clk);
    if (hold_w) begin
      while (hold_w && rst_n) @(posedge clk);
      if (!rst_n) return;
    end
    wvalid <= 1'b1;
    wdata  <= data;
    wstrb  <= strb;
    for (int i = 0; i < TIMEOUT; i++) begin
      @(posedge clk);
      if (!rst_n) break;
      if (wready) begin
        w_done = 1'b1;
        break;
      end
    end
    wvalid <= 1'b0;
    if (!w_done && rst_n) fail("AXI-Lite write data not accepted");
  endtask

  task automatic serve_writes();
    request_t          request;
    int unsigned       order;
    int unsigned       delay;
    logic        [1:0] resp;
    bit                cut;
    forever begin
      if (write_queue.size() == 0) @(write_kick);
      request = write_queue.pop_front();
      aw_done = 1'b0;
      w_done  = 1'b0;
      resp    = 2'bxx;
      order   = no_gap ? 2 : $urandom_range(2, 0);
      delay   = gap();

      // Address first, data first, or both together
      fork
        send_address(request.addr, order == 1 ? delay : 0);
        send_data(request.data, request.strb, order == 0 ? delay : 0);
      join

      cut = 1'b0;
      if (aw_done && w_done) begin
        accept_cycle = cycle;
        repeat (gap()) @(posedge clk);
        if (hold_b) begin
          while (hold_b && rst_n) @(posedge clk);
          cut = !rst_n;
        end
        if (!cut) begin
          bready <= 1'b1;
          for (int i = 0; i < TIMEOUT; i++) begin
            @(posedge clk);
            if (!rst_n) break;
            if (bvalid) begin
              resp = bresp;
              break;
            end
          end
          bready <= 1'b0;
          if (resp === 2'bxx && rst_n) begin
            fail($sformatf("AXI-Lite write %03h got no response", request.addr));
          end
        end
      end else if (!aw_done || !w_done) begin
        cut = 1'b1;
      end
      if (!rst_n || cut) aborted = 1'b1;
      write_results[request.ticket] = resp;
      writes_done++;
    end
  endtask

  initial begin
    if ($test$plusargs("axil_early")) run_early_writes();
    else serve_writes();
  end

  // ===========================================================================
  // Read server
  // ===========================================================================
  task automatic serve_reads();
    request_t        request;
    bit              ar_done;
    bit              cut;
    logic     [ 1:0] resp;
    logic     [31:0] data;
    forever begin
      if (read_queue.size() == 0) @(read_kick);
      request = read_queue.pop_front();
      ar_done = 1'b0;
      data    = 'x;
      resp    = 2'bxx;
      repeat (gap()) @(posedge clk);
      arvalid <= 1'b1;
      araddr  <= request.addr;
      arprot  <= 3'($urandom);
      for (int i = 0; i < TIMEOUT; i++) begin
        @(posedge clk);
        if (!rst_n) break;
        if (arready) begin
          ar_done = 1'b1;
          break;
        end
      end
      arvalid <= 1'b0;
      if (!ar_done && rst_n)
        fail($sformatf("AXI-Lite read address %03h not accepted", request.addr));

      cut = !ar_done;
      if (ar_done) begin
        repeat (gap()) @(posedge clk);
        if (hold_r) begin
          while (hold_r && rst_n) @(posedge clk);
          cut = !rst_n;
        end
        if (!cut) begin
          rready <= 1'b1;
          for (int i = 0; i < TIMEOUT; i++) begin
            @(posedge clk);
            if (!rst_n) break;
            if (rvalid) begin
              data = rdata;
              resp = rresp;
              break;
            end
          end
          rready <= 1'b0;
          if (resp === 2'bxx && rst_n)
            fail($sformatf("AXI-Lite read %03h got no data", request.addr));
        end
      end
      if (!rst_n || cut) aborted = 1'b1;
      read_results[request.ticket] = {resp, data};
      reads_done++;
    end
  endtask

  initial begin
    if ($test$plusargs("axil_early")) run_early_reads();
    else serve_reads();
  end

  // ===========================================================================
  // Early mode
  // ===========================================================================
  // With +axil_early an access is presented as soon as the address of the
  // previous one in its direction is accepted, while that response is still
  // due or held back by a stalled ready. Where no request is queued behind a
  // register access, a probe of an unmapped offset follows it instead, because
  // its response is known and it changes nothing in the block.
  function automatic int unsigned stall();
    return $urandom_range(max_stall, 0);
  endfunction

  function automatic request_t probe_request();
    request_t probe;
    probe.addr   = 12'($urandom_range(32'hFFF, 32'(PROBE_FIRST)));
    probe.data   = $urandom;
    probe.strb   = 4'($urandom);
    probe.ticket = 0;
    return probe;
  endfunction

  // Each response must match the offset of the access it answers, so a
  // response that is lost or out of order shows as a wrong code
  function automatic void check_early_response(input string what, input pending_t entry,
                                               input logic [1:0] resp, input logic [31:0] data);
    logic  [1:0] expected = mapped(entry.addr) ? RESP_OKAY : RESP_SLVERR;
    string       kind = entry.probe ? "probe" : "register";
    string       access = $sformatf("AXI-Lite %s %s %03h", kind, what, entry.addr);
    if (resp !== expected) begin
      fail($sformatf(
           "%s returned %s, its offset gives %s", access, resp_name(resp), resp_name(expected)));
    end
    if (what == "read" && expected == RESP_SLVERR && data !== 32'h0) begin
      fail($sformatf("%s returned %08h, an unmapped offset reads zero", access, data));
    end
  endfunction

  // Results of register accesses to their callers, in ticket order
  function automatic void deliver_write(input pending_t entry, input logic [1:0] resp);
    if (entry.probe) return;
    if (resp === 2'bxx) aborted = 1'b1;
    else accept_cycle = entry.accepted_at;
    write_results[entry.ticket] = resp;
    writes_done++;
  endfunction

  function automatic void deliver_read(input pending_t entry, input logic [33:0] result);
    if (entry.probe) return;
    if (result[33:32] === 2'bxx) aborted = 1'b1;
    read_results[entry.ticket] = result;
    reads_done++;
  endfunction

  // One process per direction waits only for the clock and reads every
  // handshake from the port. The forked servers above lost a valid raised in
  // the cycle of the previous handshake, because Verilator let the clear of
  // one process land after the set of another in the same time step.
  task automatic run_early_writes();
    request_t          request;
    pending_t          entry;
    bit                follow = 1'b0;
    bit                aw_wait = 1'b0;
    bit                w_wait = 1'b0;
    int unsigned       aw_delay = 0;
    int unsigned       w_delay = 0;
    int unsigned       order;
    int unsigned       presented = 0;
    int unsigned       answered = 0;
    int unsigned       held = 0;
    logic        [2:0] prot = '0;
    forever begin
      @(posedge clk);

      // Reset abandons every access, oldest first
      if (!rst_n) begin
        while (write_pending.size() != 0) deliver_write(write_pending.pop_front(), 2'bxx);
        if (write_busy) deliver_write(entry, 2'bxx);
        while (write_queue.size() != 0) begin
          request      = write_queue.pop_front();
          entry.probe  = 1'b0;
          entry.ticket = request.ticket;
          deliver_write(entry, 2'bxx);
        end
        write_busy = 1'b0;
        follow     = 1'b0;
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        bready  <= 1'b0;
        continue;
      end

      // Handshakes of this edge
      if (awvalid && awready) aw_wait = 1'b0;
      if (wvalid && wready) w_wait = 1'b0;
      if (write_busy && !aw_wait && !w_wait) begin
        entry.accepted    = 1'b1;
        entry.accepted_at = cycle;
        if (write_pending.size() == 0) held = stall();
        write_pending.push_back(entry);
        write_busy = 1'b0;
        follow     = !entry.probe;
      end
      if (bvalid && bready && write_pending.size() != 0) begin
        check_early_response("write", write_pending[0], bresp, 32'h0);
        deliver_write(write_pending.pop_front(), bresp);
        answered = 0;
        if (write_pending.size() != 0) held = stall();
      end

      // Next access, presented while the response before it is still due
      if (!write_busy && (write_queue.size() != 0 || follow)) begin
        entry.probe    = write_queue.size() == 0;
        entry.accepted = 1'b0;
        request        = entry.probe ? probe_request() : write_queue.pop_front();
        entry.ticket   = request.ticket;
        entry.addr     = request.addr;
        order          = no_gap ? 2 : $urandom_range(2, 0);
        aw_delay       = order == 1 ? gap() : 0;
        w_delay        = order == 0 ? gap() : 0;
        prot           = 3'($urandom);
        aw_wait        = 1'b1;
        w_wait         = 1'b1;
        write_busy     = 1'b1;
        follow         = 1'b0;
        presented      = 0;
      end

      // Address and data, each held until its handshake
      if (write_busy) begin
        if (presented++ == TIMEOUT) fail($sformatf("AXI-Lite write %03h not accepted", entry.addr));
        awvalid <= aw_wait && aw_delay == 0;
        awaddr  <= request.addr;
        awprot  <= prot;
        wvalid  <= w_wait && w_delay == 0;
        wdata   <= request.data;
        wstrb   <= request.strb;
        if (aw_delay != 0) aw_delay--;
        if (w_delay != 0) w_delay--;
      end else begin
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
      end

      // Response after a stall of BREADY
      if (write_pending.size() == 0) begin
        bready <= 1'b0;
      end else if (held != 0) begin
        bready <= 1'b0;
        held--;
      end else begin
        bready <= 1'b1;
        if (answered++ == TIMEOUT) begin
          fail($sformatf("AXI-Lite write %03h got no response", write_pending[0].addr));
        end
      end
    end
  endtask

  task automatic run_early_reads();
    request_t          request;
    pending_t          entry;
    bit                follow = 1'b0;
    int unsigned       ar_delay = 0;
    int unsigned       presented = 0;
    int unsigned       answered = 0;
    int unsigned       held = 0;
    logic        [2:0] prot = '0;
    forever begin
      @(posedge clk);

      // Reset abandons every access, oldest first
      if (!rst_n) begin
        while (read_pending.size() != 0) deliver_read(read_pending.pop_front(), 'x);
        if (read_busy) deliver_read(entry, 'x);
        while (read_queue.size() != 0) begin
          request      = read_queue.pop_front();
          entry.probe  = 1'b0;
          entry.ticket = request.ticket;
          deliver_read(entry, 'x);
        end
        read_busy = 1'b0;
        follow    = 1'b0;
        arvalid <= 1'b0;
        rready  <= 1'b0;
        continue;
      end

      // Handshakes of this edge
      if (read_busy && arvalid && arready) begin
        entry.accepted    = 1'b1;
        entry.accepted_at = cycle;
        if (read_pending.size() == 0) held = stall();
        read_pending.push_back(entry);
        read_busy = 1'b0;
        follow    = !entry.probe;
      end
      if (rvalid && rready && read_pending.size() != 0) begin
        check_early_response("read", read_pending[0], rresp, rdata);
        deliver_read(read_pending.pop_front(), {rresp, rdata});
        answered = 0;
        if (read_pending.size() != 0) held = stall();
      end

      // Next access, presented while the data before it is still due
      if (!read_busy && (read_queue.size() != 0 || follow)) begin
        entry.probe    = read_queue.size() == 0;
        entry.accepted = 1'b0;
        request        = entry.probe ? probe_request() : read_queue.pop_front();
        entry.ticket   = request.ticket;
        entry.addr     = request.addr;
        ar_delay       = gap();
        prot           = 3'($urandom);
        read_busy      = 1'b1;
        follow         = 1'b0;
        presented      = 0;
      end

      // Address, held until its handshake
      if (read_busy) begin
        if (presented++ == TIMEOUT) fail($sformatf("AXI-Lite read %03h not accepted", entry.addr));
        arvalid <= ar_delay == 0;
        araddr  <= request.addr;
        arprot  <= prot;
        if (ar_delay != 0) ar_delay--;
      end else begin
        arvalid <= 1'b0;
      end

      // Data after a stall of RREADY
      if (read_pending.size() == 0) begin
        rready <= 1'b0;
      end else if (held != 0) begin
        rready <= 1'b0;
        held--;
      end else begin
        rready <= 1'b1;
        if (answered++ == TIMEOUT) begin
          fail($sformatf("AXI-Lite read %03h got no data", read_pending[0].addr));
        end
      end
    end
  endtask

  // ===========================================================================
  // Checked accesses
  // ===========================================================================
  task automatic write_ok(input logic [11:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, 4'hF, resp);
    if (resp !== RESP_OKAY) begin
      fail($sformatf("write %03h = %08h returned %s", addr, data, resp_name(resp)));
    end
  endtask

  task automatic read_ok(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp !== RESP_OKAY) fail($sformatf("read %03h returned %s", addr, resp_name(resp)));
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input string what);
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      fail($sformatf(
           "%s: register %03h reads %08h, expected %08h (mask %08h)",
           what,
           addr,
           data,
           expected,
           mask
           ));
    end
  endtask

  // ===========================================================================
  // Subordinate response checks
  // ===========================================================================
  int unsigned        aw_count;
  int unsigned        w_count;
  int unsigned        ar_count;
  int unsigned        b_count;
  int unsigned        r_count;
  logic               b_hold;
  logic               r_hold;
  logic        [ 1:0] b_prev;
  logic        [33:0] r_prev;
  int unsigned        b_taken;
  int unsigned        r_taken;

  // Accesses presented while the response before them was due or stalled
  bit                 aw_early;
  bit                 aw_stalled;
  bit                 w_early;
  bit                 w_stalled;
  bit                 ar_early;
  bit                 ar_stalled;
  int unsigned        writes_seen;
  int unsigned        writes_early;
  int unsigned        writes_stalled;
  int unsigned        data_seen;
  int unsigned        data_early;
  int unsigned        data_stalled;
  int unsigned        reads_seen;
  int unsigned        reads_early;
  int unsigned        reads_stalled;

  // Counts handshakes, so a response can be matched to finished requests
  initial begin
    aw_count       = 0;
    w_count        = 0;
    ar_count       = 0;
    b_count        = 0;
    r_count        = 0;
    b_hold         = 1'b0;
    r_hold         = 1'b0;
    aw_early       = 1'b0;
    aw_stalled     = 1'b0;
    w_early        = 1'b0;
    w_stalled      = 1'b0;
    ar_early       = 1'b0;
    ar_stalled     = 1'b0;
    writes_seen    = 0;
    writes_early   = 0;
    writes_stalled = 0;
    data_seen      = 0;
    data_early     = 0;
    data_stalled   = 0;
    reads_seen     = 0;
    reads_early    = 0;
    reads_stalled  = 0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aw_count   = 0;
        w_count    = 0;
        ar_count   = 0;
        b_count    = 0;
        r_count    = 0;
        b_hold     = 1'b0;
        r_hold     = 1'b0;
        aw_early   = 1'b0;
        aw_stalled = 1'b0;
        w_early    = 1'b0;
        w_stalled  = 1'b0;
        ar_early   = 1'b0;
        ar_stalled = 1'b0;
        continue;
      end
      if (b_hold && (!bvalid || bresp !== b_prev)) fail("AXI-Lite B changed before ready");
      if (r_hold && (!rvalid || {rresp, rdata} !== r_prev)) fail("AXI-Lite R changed before ready");
      if (bvalid && (aw_count <= b_count || w_count <= b_count)) begin
        fail("AXI-Lite write response before address and data were accepted");
      end
      if (rvalid && ar_count <= r_count) fail("AXI-Lite read data without a read address");

      // One write and one read at a time. The next access can be accepted in
      // the cycle of the previous response handshake.
      b_taken = (bvalid && bready) ? 1 : 0;
      r_taken = (rvalid && rready) ? 1 : 0;
      if (awvalid && awready && aw_count > b_count + b_taken) begin
        fail($sformatf(
             "AXI-Lite write address %03h accepted before the previous write response", awaddr));
      end
      if (wvalid && wready && w_count > b_count + b_taken) begin
        fail("AXI-Lite write data accepted before the previous write response");
      end
      if (arvalid && arready && ar_count > r_count + r_taken) begin
        fail($sformatf("AXI-Lite read address %03h accepted before the previous read data", araddr
             ));
      end

      if (awvalid && aw_count > b_count) begin
        aw_early   = 1'b1;
        aw_stalled = aw_stalled || (bvalid && !bready);
      end
      if (wvalid && w_count > b_count) begin
        w_early   = 1'b1;
        w_stalled = w_stalled || (bvalid && !bready);
      end
      if (arvalid && ar_count > r_count) begin
        ar_early   = 1'b1;
        ar_stalled = ar_stalled || (rvalid && !rready);
      end
      if (awvalid && awready) begin
        writes_seen++;
        if (aw_early) writes_early++;
        if (aw_stalled) writes_stalled++;
        aw_early   = 1'b0;
        aw_stalled = 1'b0;
      end
      if (wvalid && wready) begin
        data_seen++;
        if (w_early) data_early++;
        if (w_stalled) data_stalled++;
        w_early   = 1'b0;
        w_stalled = 1'b0;
      end
      if (arvalid && arready) begin
        reads_seen++;
        if (ar_early) reads_early++;
        if (ar_stalled) reads_stalled++;
        ar_early   = 1'b0;
        ar_stalled = 1'b0;
      end

      if (awvalid && awready) aw_count++;
      if (wvalid && wready) w_count++;
      if (arvalid && arready) ar_count++;
      if (bvalid && bready) b_count++;
      if (rvalid && rready) r_count++;
      b_hold = bvalid && !bready;
      r_hold = rvalid && !rready;
      b_prev = bresp;
      r_prev = {rresp, rdata};
    end
  end

  // ===========================================================================
  // End of the run
  // ===========================================================================
  // A run of the early mode fails when an access still waits for its
  // response, or when no write address, write data or read address was
  // offered while the response before it was held by a low ready.
  function automatic bit early_idle();
    if (write_busy || write_queue.size() != 0 || write_pending.size() != 0) return 1'b0;
    return !read_busy && read_queue.size() == 0 && read_pending.size() == 0;
  endfunction

  task automatic finish();
    int unsigned waited = 0;
    if (!early) return;
    while (!early_idle()) begin
      if (waited++ == 4 * TIMEOUT) fail("AXI-Lite accesses still waiting at the end of the run");
      @(posedge clk);
    end
    if (aw_count != b_count || w_count != b_count || ar_count != r_count) begin
      fail($sformatf(
           "AXI-Lite handshakes at the end: AW %0d W %0d B %0d AR %0d R %0d",
           aw_count,
           w_count,
           b_count,
           ar_count,
           r_count
           ));
    end
    note($sformatf(
         "AXI-Lite early mode: AW %0d/%0d/%0d, W %0d/%0d/%0d, AR %0d/%0d/%0d %s",
         writes_seen,
         writes_early,
         writes_stalled,
         data_seen,
         data_early,
         data_stalled,
         reads_seen,
         reads_early,
         reads_stalled,
         "(accepted/offered while a response was due/while it was held)"
         ));
    if (writes_stalled == 0) fail("AXI-Lite early mode offered no write address behind a held B");
    if (data_stalled == 0) fail("AXI-Lite early mode offered no write data behind a held B");
    if (reads_stalled == 0) fail("AXI-Lite early mode offered no read address behind a held R");
  endtask

endmodule
