// =============================================================================
// ptd_dma_tb_mem.sv : AXI4 memory model with latency and errors
// =============================================================================

module ptd_dma_tb_mem
  import ptd_pkg::*;
  import ptd_dma_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                  m_axi_awvalid,
    output logic                  m_axi_awready,
    input  logic [  AXI_ID_W-1:0] m_axi_awid,
    input  logic [    ADDR_W-1:0] m_axi_awaddr,
    input  logic [ AXI_LEN_W-1:0] m_axi_awlen,
    input  logic                  m_axi_wvalid,
    output logic                  m_axi_wready,
    input  logic [AXI_DATA_W-1:0] m_axi_wdata,
    input  logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input  logic                  m_axi_wlast,
    output logic                  m_axi_bvalid,
    input  logic                  m_axi_bready,
    output logic [  AXI_ID_W-1:0] m_axi_bid,
    output logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_arvalid,
    output logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_arid,
    input  logic [    ADDR_W-1:0] m_axi_araddr,
    input  logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic                  m_axi_rvalid,
    input  logic                  m_axi_rready,
    output logic [  AXI_ID_W-1:0] m_axi_rid,
    output logic [AXI_DATA_W-1:0] m_axi_rdata,
    output logic [           1:0] m_axi_rresp,
    output logic                  m_axi_rlast
);

  typedef struct {
    u64          addr;
    int unsigned beats;
    int unsigned beat;
    u64          due;
    logic [1:0]  resp;
    int unsigned id;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } w_beat_t;

  burst_t      reads      [AXI_IDS] [$];
  burst_t      writes     [      $];
  burst_t      responses  [AXI_IDS] [$];
  w_beat_t     w_beats    [      $];
  int          read_id;
  int          resp_id;
  int unsigned aw_taken;
  int unsigned w_started;
  bit          w_in_burst;

  function automatic u64 due_after_latency();
    return cycle + u64'(pick(latency_min, latency_max));
  endfunction

  // Oldest due head, or a random due head when responses are reordered
  function automatic int choose(bit shuffle, bit use_reads);
    int          chosen;
    int unsigned seen;
    u64          oldest;
    chosen = -1;
    seen   = 0;
    oldest = '1;
    for (int id = 0; id < AXI_IDS; id++) begin
      burst_t head;
      if (use_reads ? reads[id].size() == 0 : responses[id].size() == 0) continue;
      head = use_reads ? reads[id][0] : responses[id][0];
      if (head.due > cycle) continue;
      seen++;
      if (shuffle ? pick(1, seen) == 1 : head.due < oldest) begin
        chosen = id;
        oldest = head.due;
      end
    end
    return chosen;
  endfunction

  // ===========================================================================
  // Read channels
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (reads[id]) reads[id].delete();
      read_id = -1;
      m_axi_arready <= 1'b0;
      m_axi_rvalid  <= 1'b0;
    end else begin
      if (m_axi_arvalid && m_axi_arready) begin
        burst_t burst;
        burst.addr  = u64'(m_axi_araddr);
        burst.beats = int'(m_axi_arlen) + 1;
        burst.beat  = 0;
        burst.due   = due_after_latency();
        burst.resp  = RESP_OKAY;
        burst.id    = int'(m_axi_arid);
        reads[m_axi_arid].push_back(burst);
        if (burst.id < RD_CLIENTS && in_ranges(closed_reads[burst.id], burst.addr)) begin
          fail($sformatf("read ID %0d burst at %h after its transfer failed", burst.id, burst.addr
               ));
        end
      end
      m_axi_arready <= chance(ar_ready_pct);

      if (m_axi_rvalid && m_axi_rready) begin
        reads[read_id][0].beat++;
        if (reads[read_id][0].beat == reads[read_id][0].beats) begin
          void'(reads[read_id].pop_front());
          read_id = -1;
        end
      end

      // Beats of different IDs interleave when reordering is on
      if (!m_axi_rvalid || m_axi_rready) begin
        if (read_id < 0 || (reorder && chance(25))) begin
          read_id = choose(reorder, 1'b1);
        end
        if (read_id >= 0 && chance(r_valid_pct)) begin
          burst_t                  burst;
          u64                      beat_addr;
          logic   [AXI_DATA_W-1:0] beat;
          burst     = reads[read_id][0];
          beat_addr = burst.addr + u64'(burst.beat * BEAT_BYTES);
          for (int lane = 0; lane < BEAT_BYTES; lane++) begin
            beat[lane*8+:8] = peek(beat_addr + u64'(lane));
          end
          m_axi_rvalid <= 1'b1;
          m_axi_rid    <= AXI_ID_W'(read_id);
          m_axi_rdata  <= beat;
          m_axi_rresp  <= window_resp(beat_addr, beat_addr + u64'(BEAT_BYTES));
          m_axi_rlast  <= (burst.beat + 1 == burst.beats);
        end else begin
          m_axi_rvalid <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Write channels
  // ===========================================================================
  // W beats queue up and are matched to AW bursts in order, so W can come
  // first. An erroring burst leaves memory untouched.
  function automatic void write_beat(w_beat_t beat);
    burst_t burst;
    u64     beat_addr;
    burst     = writes[0];
    beat_addr = burst.addr + u64'(burst.beat * BEAT_BYTES);
    for (int lane = 0; lane < BEAT_BYTES; lane++) begin
      if (beat.strb[lane]) begin
        u64 addr;
        addr = beat_addr + u64'(lane);
        if (burst.id >= WR_CLIENTS || !in_ranges(open_writes[burst.id], addr)) begin
          fail($sformatf("write ID %0d strobes byte %h outside its transfer", burst.id, addr));
        end else if (burst.resp == RESP_OKAY) begin
          mem[addr] = beat.data[lane*8+:8];
        end
      end
    end
    burst.beat++;
    if (beat.last != (burst.beat == burst.beats)) begin
      fail($sformatf("WLAST %0d on beat %0d of %0d", beat.last, burst.beat, burst.beats));
    end
    if (beat.last) begin
      burst.due = due_after_latency();
      responses[burst.id].push_back(burst);
      void'(writes.pop_front());
    end else begin
      writes[0] = burst;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      writes.delete();
      w_beats.delete();
      foreach (responses[id]) responses[id].delete();
      resp_id    = -1;
      aw_taken   = 0;
      w_started  = 0;
      w_in_burst = 1'b0;
      m_axi_awready <= 1'b0;
      m_axi_wready  <= 1'b0;
      m_axi_bvalid  <= 1'b0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) begin
        burst_t burst;
        burst.addr  = u64'(m_axi_awaddr);
        burst.beats = int'(m_axi_awlen) + 1;
        burst.beat  = 0;
        burst.due   = 0;
        burst.resp  = window_resp(burst.addr, burst.addr + u64'(burst.beats * BEAT_BYTES));
        burst.id    = int'(m_axi_awid);
        writes.push_back(burst);
        aw_taken++;
        if (burst.id < WR_CLIENTS && in_ranges(closed_writes[burst.id], burst.addr)) begin
          fail($sformatf("write ID %0d burst at %h after its transfer failed", burst.id, burst.addr
               ));
        end
      end
      if (!aw_after_w) m_axi_awready <= chance(aw_ready_pct);

      if (m_axi_wvalid && m_axi_wready) begin
        if (!w_in_burst) w_started++;
        w_in_burst = !m_axi_wlast;
        if (aw_taken < w_started) w_early_beats++;
        w_beats.push_back('{data: m_axi_wdata, strb: m_axi_wstrb, last: m_axi_wlast});
      end
      while (writes.size() != 0 && w_beats.size() != 0) begin
        write_beat(w_beats.pop_front());
      end

      if (aw_after_w) begin
        m_axi_awready <= (aw_taken < w_started);
        m_axi_wready  <= 1'b1;
      end else begin
        m_axi_wready <= chance(w_ready_pct) && (writes.size() != 0);
      end

      if (m_axi_bvalid && m_axi_bready) begin
        void'(responses[resp_id].pop_front());
      end
      if (!m_axi_bvalid || m_axi_bready) begin
        resp_id = choose(reorder, 1'b0);
        if (resp_id >= 0 && chance(b_valid_pct)) begin
          m_axi_bvalid <= 1'b1;
          m_axi_bid    <= AXI_ID_W'(resp_id);
          m_axi_bresp  <= responses[resp_id][0].resp;
        end else begin
          m_axi_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
