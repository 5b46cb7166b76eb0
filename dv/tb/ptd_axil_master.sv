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

  // Requests are served by one write and one read process, so the caller
  // side stays small when Verilator inlines it at every call site.
  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } request_t;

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
  logic            [ 1:0] write_resp;
  logic            [33:0] read_result;
  event                   write_kick;
  event                   read_kick;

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
    void'($value$plusargs("axil_gap=%d", max_gap));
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

  function automatic int unsigned gap();
    return no_gap ? 0 : $urandom_range(max_gap, 0);
  endfunction

  // ===========================================================================
  // Caller side
  // ===========================================================================
  task automatic write(input logic [11:0] addr, input logic [31:0] data, input logic [3:0] strb,
                       output logic [1:0] resp);
    int unsigned ticket = writes_asked;
    writes_asked++;
    write_queue.push_back('{addr, data, strb});
    ->write_kick;
    while (writes_done <= ticket) @(posedge clk);
    resp = write_resp;
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic [1:0] resp);
    int unsigned ticket = reads_asked;
    reads_asked++;
    read_queue.push_back('{addr, 32'h0, 4'h0});
    ->read_kick;
    while (reads_done <= ticket) @(posedge clk);
    {resp, data} = read_result;
  endtask

  // ===========================================================================
  // Write server
  // ===========================================================================
  task automatic send_address(input logic [11:0] addr, input int unsigned delay);
    repeat (delay) @(posedge clk);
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

  initial begin
    request_t    request;
    int unsigned order;
    int unsigned delay;
    logic [1:0]  resp;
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

      if (aw_done && w_done) begin
        accept_cycle = cycle;
        repeat (gap()) @(posedge clk);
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
      if (!rst_n) aborted = 1'b1;
      write_resp = resp;
      writes_done++;
    end
  end

  // ===========================================================================
  // Read server
  // ===========================================================================
  initial begin
    request_t        request;
    bit              ar_done;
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

      if (ar_done) begin
        repeat (gap()) @(posedge clk);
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
      if (!rst_n) aborted = 1'b1;
      read_result = {resp, data};
      reads_done++;
    end
  end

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

  // Counts handshakes, so a response can be matched to finished requests
  initial begin
    aw_count = 0;
    w_count  = 0;
    ar_count = 0;
    b_count  = 0;
    r_count  = 0;
    b_hold   = 1'b0;
    r_hold   = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        aw_count = 0;
        w_count  = 0;
        ar_count = 0;
        b_count  = 0;
        r_count  = 0;
        b_hold   = 1'b0;
        r_hold   = 1'b0;
        continue;
      end
      if (b_hold && (!bvalid || bresp !== b_prev)) fail("AXI-Lite B changed before ready");
      if (r_hold && (!rvalid || {rresp, rdata} !== r_prev)) fail("AXI-Lite R changed before ready");
      if (bvalid && (aw_count <= b_count || w_count <= b_count)) begin
        fail("AXI-Lite write response before address and data were accepted");
      end
      if (rvalid && ar_count <= r_count) fail("AXI-Lite read data without a read address");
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

endmodule
