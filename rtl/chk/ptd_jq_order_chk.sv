// =============================================================================
// ptd_jq_order_chk.sv : consumed descriptors retire once, in ring order
// =============================================================================

module ptd_jq_order_chk
  import ptd_pkg::*;
#(
    parameter int unsigned STALL_LIMIT = 1_000_000
) (
    input logic clk,
    input logic rst_n,

    // rings
    input logic      [1:0]                  ring_reset,
    input logic      [1:0][RING_LOG2_W-1:0] ring_size,
    input ring_idx_t [1:0]                  ring_cons,
    input logic                             cpl_reset,
    input logic      [RING_LOG2_W-1:0]      cpl_size,
    input addr_t                            cpl_base,
    input ring_idx_t                        cpl_prod,
    input logic                             cpl_err_valid,

    // record writes
    input logic     cpl_req_valid,
    input logic     cpl_req_ready,
    input addr_t    cpl_req_addr,
    input dma_len_t cpl_req_len,
    input logic     cpl_data_valid,
    input logic     cpl_data_ready,
    input beat_t    cpl_data
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned SLOTS = 1 << RING_IDX_W;
  localparam int unsigned REC_BYTES = 32;
  localparam int unsigned REC_RING = CPL_STATUS * 8 + 16;
  localparam int unsigned REC_INDEX = CPL_INDEX * 8;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ===========================================================================
  // Consumed descriptors, per ring
  // ===========================================================================
  // A descriptor is consumed when CONS steps past it. A ring reset moves CONS
  // to zero without consuming anything.
  ring_idx_t              cons_last    [RINGS];
  logic                   reset_seen   [RINGS];
  ring_idx_t              ring_mask    [RINGS];
  ring_idx_t              cons_step    [RINGS];
  logic                   consume      [RINGS];
  ring_idx_t              dec_open     [$];
  ring_idx_t              enc_open     [$];
  int unsigned            open_count   [RINGS];
  ring_idx_t              open_head    [RINGS];
  int unsigned            waiting      [RINGS];

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_mask[ring] = ~(RING_IDX_W'('1) << ring_size[ring]);
      cons_step[ring] = (ring_cons[ring] - cons_last[ring]) & ring_mask[ring];
      consume[ring]   = !reset_seen[ring] && cons_step[ring] == ring_idx_t'(1);
    end
    open_count[RING_DEC] = dec_open.size();
    open_count[RING_ENC] = enc_open.size();
    open_head[RING_DEC]  = open_count[RING_DEC] != 0 ? dec_open[0] : '0;
    open_head[RING_ENC]  = open_count[RING_ENC] != 0 ? enc_open[0] : '0;
  end

  // ===========================================================================
  // Records in the completion ring
  // ===========================================================================
  // Each data beat is one record. Beats and requests may arrive in either
  // order, so the slots of accepted requests and the records of accepted
  // beats are paired in order. A record retires when CPL_PROD steps past
  // its slot.
  typedef struct packed {
    logic      ring;
    ring_idx_t index;
  } record_t;

  ring_idx_t   req_slots   [$];
  record_t     beat_records[$];
  ring_idx_t   cpl_mask;
  ring_idx_t   cpl_last;
  logic        cpl_reset_seen;
  ring_idx_t   cpl_step;
  logic        retire;
  logic        slot_written[SLOTS];
  logic        slot_ring   [SLOTS];
  ring_idx_t   slot_index  [SLOTS];
  logic        retire_written;
  logic        retire_ring;
  ring_idx_t   retire_index;
  int unsigned retired;

  always_comb begin
    cpl_mask  = ~(RING_IDX_W'('1) << cpl_size);
    cpl_step  = (cpl_prod - cpl_last) & cpl_mask;
    retire    = !cpl_reset_seen && cpl_step == ring_idx_t'(1);
    retire_written = slot_written[cpl_last];
    retire_ring    = slot_ring[cpl_last];
    retire_index   = slot_index[cpl_last];
  end

  always_ff @(posedge clk) begin
    ring_idx_t first_slot;
    ring_idx_t slot;
    record_t   written;
    if (!rst_n) begin
      cons_last      <= '{default: '0};
      reset_seen     <= '{default: 1'b0};
      cpl_last       <= '0;
      cpl_reset_seen <= 1'b0;
      retired        <= 0;
      waiting        <= '{default: 0};
      dec_open.delete();
      enc_open.delete();
      req_slots.delete();
      beat_records.delete();
      slot_written   <= '{default: 1'b0};
    end else begin
      for (int ring = 0; ring < RINGS; ring++) begin
        cons_last[ring]  <= ring_cons[ring];
        reset_seen[ring] <= ring_reset[ring];
        if (open_count[ring] == 0 || (retire && retire_ring == ring[0])) waiting[ring] <= 0;
        else waiting[ring] <= waiting[ring] + 1;
      end
      if (consume[RING_DEC]) dec_open.push_back(cons_last[RING_DEC]);
      if (consume[RING_ENC]) enc_open.push_back(cons_last[RING_ENC]);

      cpl_last       <= cpl_prod;
      cpl_reset_seen <= cpl_reset;
      if (cpl_req_valid && cpl_req_ready) begin
        first_slot = ring_idx_t'((cpl_req_addr - cpl_base) >> $clog2(REC_BYTES));
        for (int beat = 0; beat < int'(cpl_req_len) / REC_BYTES; beat++) begin
          req_slots.push_back((first_slot + ring_idx_t'(beat)) & cpl_mask);
        end
      end
      if (cpl_data_valid && cpl_data_ready) begin
        beat_records.push_back('{ring: cpl_data[REC_RING], index: cpl_data[REC_INDEX+:RING_IDX_W]});
      end
      while (req_slots.size() != 0 && beat_records.size() != 0) begin
        slot          = req_slots.pop_front();
        written       = beat_records.pop_front();
        slot_written[slot] <= 1'b1;
        slot_ring[slot]    <= written.ring;
        slot_index[slot]   <= written.index;
      end

      if (retire) begin
        slot_written[cpl_last] <= 1'b0;
        retired <= retired + 1;
        if (retire_ring == RING_DEC && dec_open.size() != 0) void'(dec_open.pop_front());
        if (retire_ring == RING_ENC && enc_open.size() != 0) void'(enc_open.pop_front());
      end
    end
  end

  // ===========================================================================
  // Order, duplicates and loss
  // ===========================================================================
  for (genvar ring = 0; ring < RINGS; ring++) begin : g_ring
    a_cons_step :
    assert property (!reset_seen[ring] |-> cons_step[ring] <= ring_idx_t'(1))
    else $error("FAIL: ring %0d CONS moved by %0d in one cycle", ring, cons_step[ring]);

    a_no_loss :
    assert property (waiting[ring] < STALL_LIMIT || cpl_err_valid)
    else $error("FAIL: ring %0d job %0d not retired in %0d cycles", ring, open_head[ring],
                STALL_LIMIT);
  end

  a_cpl_step :
  assert property (!cpl_reset_seen |-> cpl_step <= ring_idx_t'(1))
  else $error("FAIL: CPL_PROD moved by %0d in one cycle", cpl_step);

  a_record_written :
  assert property (retire |-> retire_written)
  else $error("FAIL: CPL_PROD passed slot %0d before its record was written", cpl_last);

  a_record_consumed :
  assert property (retire |-> open_count[retire_ring] != 0)
  else $error("FAIL: ring %0d record %0d without a consumed descriptor", retire_ring, retire_index);

  a_record_order :
  assert property (retire && open_count[retire_ring] != 0 |-> retire_index == open_head[retire_ring])
  else
    $error("FAIL: ring %0d record %0d, expected %0d", retire_ring, retire_index,
           open_head[retire_ring]);

  final $display("ptd_jq_order_chk: %0d records checked", retired);

endmodule

bind ptd_job_queue ptd_jq_order_chk u_order_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .ring_reset    (regs.ring_reset),
    .ring_size     (regs.ring_size),
    .ring_cons     (regs.ring_cons),
    .cpl_reset     (regs.cpl_reset),
    .cpl_size      (regs.cpl_size),
    .cpl_base      (regs.cpl_base),
    .cpl_prod      (regs.cpl_prod),
    .cpl_err_valid (regs.cpl_err_valid),
    .cpl_req_valid (cpl_wr.req_valid),
    .cpl_req_ready (cpl_wr.req_ready),
    .cpl_req_addr  (cpl_wr.req_addr),
    .cpl_req_len   (cpl_wr.req_len),
    .cpl_data_valid(cpl_wr.data_valid),
    .cpl_data_ready(cpl_wr.data_ready),
    .cpl_data      (cpl_wr.data)
);
