// =============================================================================
// ptd_axi_mem_chk.sv : memory responses against the requests of each ID
// =============================================================================

module ptd_axi_mem_chk
  import ptd_tb_pkg::*;
  import ptd_top_bus_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input axi_req_t req,
    input axi_rsp_t rsp
);

  localparam int unsigned ID_W = AXI_ID_W;
  localparam int unsigned ADDR_W = AXI_ADDR_W;
  localparam int unsigned DATA_W = AXI_DATA_W;
  localparam int unsigned STRB_W = AXI_STRB_W;
  localparam int unsigned IDS = 1 << ID_W;

  // Accepted burst in request order of its ID. Responses holds one bit per
  // response code that the burst may return.
  typedef struct packed {
    logic [31:0]     serial;
    logic [ID_W-1:0] id;
    logic [63:0]     addr;
    logic [8:0]      beats;
    logic [1:0]      forced;
    logic [3:0]      responses;
  } request_t;

  // ===========================================================================
  // State
  // ===========================================================================
  request_t          reads         [IDS] [$];
  request_t          writes        [IDS] [$];
  request_t          aw_queue      [  $];
  int unsigned       w_pending;
  int unsigned       w_beat;
  int unsigned       r_beat        [IDS];

  // Injected errors, counted from the plusargs of the memory
  int unsigned       err_rd_nth;
  int unsigned       err_wr_nth;
  int                err_rd_id;
  int                err_wr_id;
  logic        [1:0] err_resp;
  int unsigned       rd_counted    [IDS];
  int unsigned       wr_counted    [IDS];

  int unsigned       serial_next;
  int unsigned       read_bursts;
  int unsigned       data_beats;
  int unsigned       write_bursts;
  int unsigned       error_answers;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic longint unsigned line_of(input request_t request, input int unsigned beat);
    return (request.addr & ~longint'(STRB_W - 1)) + longint'(beat) * STRB_W;
  endfunction

  // Counts bursts of the chosen ID, or of every ID, and returns the error of
  // the n-th one
  function automatic logic [1:0] injected(input bit write, input int unsigned id);
    int          chosen = write ? err_wr_id : err_rd_id;
    int unsigned nth = write ? err_wr_nth : err_rd_nth;
    int unsigned slot = chosen < 0 ? 0 : id;
    if (nth == 0 || (chosen >= 0 && chosen != int'(id))) return RESP_OKAY;
    if (write) begin
      wr_counted[slot]++;
      return wr_counted[slot] == nth ? err_resp : RESP_OKAY;
    end
    rd_counted[slot]++;
    return rd_counted[slot] == nth ? err_resp : RESP_OKAY;
  endfunction

  // Request of a burst the memory accepts, with the error injected into it
  function automatic request_t accepted(input bit write, input logic [ID_W-1:0] id,
                                        input logic [ADDR_W-1:0] addr, input logic [7:0] len);
    request_t request;
    request.serial    = serial_next++;
    request.id        = id;
    request.addr      = 64'(addr);
    request.beats     = 9'(len) + 9'd1;
    request.forced    = injected(write, int'(id));
    request.responses = '0;
    return request;
  endfunction

  function automatic string request_text(input string channel, input int unsigned id,
                                         input request_t request);
    return $sformatf(
        "%s id %0d request %0d at %012h, %0d beats",
        channel,
        id,
        request.serial,
        request.addr,
        request.beats
    );
  endfunction

  function automatic void clear_all();
    for (int i = 0; i < IDS; i++) begin
      reads[i].delete();
      writes[i].delete();
      r_beat[i] = 0;
    end
    aw_queue.delete();
    w_pending = 0;
    w_beat    = 0;
  endfunction

  // ===========================================================================
  // Read data
  // ===========================================================================
  // A beat belongs to the oldest unfinished read of its ID. Of the memory
  // model only the contents and the error ranges are read, never its queues,
  // so a beat of a younger burst shows as wrong data, RLAST or RRESP.
  function automatic void check_read_beat();
    request_t                     request;
    longint unsigned              line;
    logic            [       1:0] want;
    logic            [DATA_W-1:0] data;
    int unsigned                  id = int'(rsp.rid);
    string                        name;
    if (reads[id].size() == 0) begin
      fail($sformatf("R id %0d: beat with no read of this ID outstanding", id));
      return;
    end
    request = reads[id][0];
    name = $sformatf("%s, beat %0d", request_text("R", id, request), r_beat[id]);
    line = line_of(request, r_beat[id]);
    want = request.forced != RESP_OKAY ? request.forced : u_mem.mem.range_error(1'b0, line);
    if (rsp.rresp !== want) begin
      fail($sformatf("%s: RRESP %s, expected %s", name, resp_name(rsp.rresp), resp_name(want)));
    end
    if (rsp.rlast !== (r_beat[id] + 1 == int'(request.beats))) begin
      fail($sformatf("%s: RLAST %0d", name, rsp.rlast));
    end
    if (want == RESP_OKAY) begin
      data = u_mem.mem.read_line(line);
      if (rsp.rdata !== data) begin
        fail($sformatf("%s: data is not the memory line at %012h", name, line));
      end
      data_beats++;
    end else begin
      error_answers++;
    end
  endfunction

  // ===========================================================================
  // Write data and responses
  // ===========================================================================
  // W beats follow the accepted addresses in order, and a burst may be
  // answered only from the cycle after its last beat
  function automatic void match_write_beats();
    while (aw_queue.size() != 0 && w_pending != 0) begin
      request_t       request = aw_queue[0];
      logic     [1:0] resp = u_mem.mem.range_error(1'b1, line_of(request, w_beat));
      if (resp != RESP_OKAY) aw_queue[0].responses[resp] = 1'b1;
      w_pending--;
      w_beat++;
      if (w_beat == int'(request.beats)) begin
        request = aw_queue.pop_front();
        if (request.responses == '0) request.responses[RESP_OKAY] = 1'b1;
        writes[request.id].push_back(request);
        w_beat = 0;
      end
    end
  endfunction

  // A write that meets both an injected error and an error range can return
  // either response
  function automatic string allowed_text(input logic [3:0] responses);
    string text = "";
    for (int code = 0; code < 4; code++) begin
      if (!responses[code]) continue;
      if (text != "") text = {text, " or "};
      text = {text, resp_name(2'(code))};
    end
    return text;
  endfunction

  function automatic void check_write_response();
    request_t          request;
    int unsigned       id = int'(rsp.bid);
    logic        [1:0] resp = rsp.bresp;
    string             want;
    if (writes[id].size() == 0) begin
      fail($sformatf("B id %0d: response with no write of this ID that has all its data", id));
      return;
    end
    request = writes[id][0];
    want    = allowed_text(request.responses);
    if (!request.responses[resp]) begin
      fail($sformatf(
           "%s: BRESP %s, expected %s", request_text("B", id, request), resp_name(resp), want));
    end
    if (resp != RESP_OKAY) error_answers++;
  endfunction

  // ===========================================================================
  // Monitor
  // ===========================================================================
  string resp_arg;

  initial begin
    err_rd_nth = 0;
    err_wr_nth = 0;
    err_rd_id  = -1;
    err_wr_id  = -1;
    err_resp   = RESP_SLVERR;
    void'($value$plusargs("axi_err_rd_nth=%d", err_rd_nth));
    void'($value$plusargs("axi_err_wr_nth=%d", err_wr_nth));
    void'($value$plusargs("axi_err_rd_id=%d", err_rd_id));
    void'($value$plusargs("axi_err_wr_id=%d", err_wr_id));
    if ($value$plusargs("axi_err_resp=%s", resp_arg) && resp_arg == "DECERR") begin
      err_resp = RESP_DECERR;
    end
    for (int i = 0; i < IDS; i++) begin
      rd_counted[i] = 0;
      wr_counted[i] = 0;
    end
    serial_next   = 0;
    read_bursts   = 0;
    data_beats    = 0;
    write_bursts  = 0;
    error_answers = 0;
    clear_all();

    forever begin
      @(posedge clk);
      if (!rst_n) begin
        clear_all();
        continue;
      end

      // Responses before requests, so that no burst is answered in the cycle
      // that accepts it, and B before W for the same reason
      if (rsp.rvalid && req.rready) begin
        check_read_beat();
        r_beat[rsp.rid]++;
        if (rsp.rlast) begin
          void'(reads[rsp.rid].pop_front());
          r_beat[rsp.rid] = 0;
        end
      end
      if (rsp.bvalid && req.bready) begin
        check_write_response();
        void'(writes[rsp.bid].pop_front());
      end

      // Requests
      if (req.arvalid && rsp.arready) begin
        reads[req.arid].push_back(accepted(1'b0, req.arid, req.araddr, req.arlen));
        read_bursts++;
      end
      if (req.awvalid && rsp.awready) begin
        request_t request;
        request = accepted(1'b1, req.awid, req.awaddr, req.awlen);
        if (request.forced != RESP_OKAY) request.responses[request.forced] = 1'b1;
        aw_queue.push_back(request);
        write_bursts++;
      end
      if (req.wvalid && rsp.wready) w_pending++;
      match_write_beats();
    end
  end

  // ===========================================================================
  // End of run
  // ===========================================================================
  function automatic void report();
    note($sformatf(
         "AXI responses checked: %0d read and %0d write bursts, %0d beats against memory, %0d errors",
         read_bursts,
         write_bursts,
         data_beats,
         error_answers
         ));
  endfunction

endmodule
