// =============================================================================
// ptd_jq_fetch.sv : descriptor fetch from the two rings
// =============================================================================

module ptd_jq_fetch
  import ptd_pkg::*;
#(
    parameter int unsigned RINGS = 2
) (
    input logic clk,
    input logic rst_n,

    // ring registers
    input  addr_t     [RINGS-1:0]                  ring_base,
    input  logic      [RINGS-1:0][RING_LOG2_W-1:0] ring_size,
    input  logic      [RINGS-1:0]                  ring_enable,
    input  ring_idx_t [RINGS-1:0]                  ring_prod,
    input  logic      [RINGS-1:0]                  ring_reset,
    output ring_idx_t [RINGS-1:0]                  ring_cons,

    // the ring can take another job
    input logic [RINGS-1:0] ring_open,

    ptd_dma_rd_if.client desc_rd,

    output logic  fetch_start,
    output ring_e fetch_ring,

    // fetched descriptor
    output logic                         desc_valid,
    input  logic                         desc_ready,
    output logic      [DESC_BYTES*8-1:0] desc,
    output ring_e                        desc_ring,
    output ring_idx_t                    desc_index,
    output logic                         desc_err,
    output logic      [             1:0] desc_resp
);

  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned BEAT_W = $clog2(DESC_BEATS);

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_REQ,
    FETCH_DATA,
    FETCH_HOLD
  } fetch_state_e;

  fetch_state_e             state;

  // ===========================================================================
  // Ring choice
  // ===========================================================================
  logic         [RINGS-1:0] ring_ready;
  ring_e                    last_ring;
  ring_e                    next_ring;

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_ready[ring] = ring_enable[ring] && ring_open[ring] && ring_prod[ring] != ring_cons[ring];
    end

    // alternate when both rings have work
    if (ring_ready[RING_DEC] && ring_ready[RING_ENC]) begin
      next_ring = (last_ring == RING_DEC) ? RING_ENC : RING_DEC;
    end else begin
      next_ring = ring_ready[RING_ENC] ? RING_ENC : RING_DEC;
    end
  end

  assign fetch_start = (state == FETCH_IDLE) && (|ring_ready);
  assign fetch_ring  = next_ring;

  // ===========================================================================
  // Fetch sequence
  // ===========================================================================
  logic      [BEAT_W-1:0] beat;
  logic                   data_beat;
  logic                   stale;
  ring_idx_t              next_index;

  assign data_beat  = (state == FETCH_DATA) && desc_rd.data_valid;
  assign next_index = (desc_index + 1'b1) & ~(RING_IDX_W'('1) << ring_size[desc_ring]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state     <= FETCH_IDLE;
      last_ring <= RING_ENC;
      ring_cons <= '0;
      stale     <= 1'b0;
      beat      <= '0;
    end else begin
      unique case (state)
        FETCH_IDLE: begin
          if (fetch_start) begin
            state     <= FETCH_REQ;
            last_ring <= next_ring;
            stale     <= 1'b0;
            beat      <= '0;
          end
        end
        FETCH_REQ: begin
          if (desc_rd.req_ready) state <= FETCH_DATA;
        end
        FETCH_DATA: begin
          if (data_beat) begin
            beat <= beat + 1'b1;
            if (desc_rd.data_last) state <= FETCH_HOLD;
          end
        end
        FETCH_HOLD: begin
          if (desc_ready) state <= FETCH_IDLE;
        end
        default: state <= FETCH_IDLE;
      endcase

      // A base or size write on a disabled ring can land while its last fetch
      // is still in flight. The reset index then wins over the advance.
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_reset[ring]) begin
          ring_cons[ring] <= '0;
          if (state != FETCH_IDLE && desc_ring == ring_e'(ring)) stale <= 1'b1;
        end else if (data_beat && desc_rd.data_last && !stale && desc_ring == ring_e'(ring)) begin
          ring_cons[ring] <= next_index;
        end
      end
    end
  end

  // ===========================================================================
  // Request and data capture
  // ===========================================================================
  logic  [DESC_BEATS-1:0][AXI_DATA_W-1:0] desc_beats;
  addr_t                                  req_addr;

  always_ff @(posedge clk) begin
    if (fetch_start) begin
      desc_ring  <= next_ring;
      desc_index <= ring_cons[next_ring];
      req_addr   <= ring_base[next_ring] + ADDR_W'({ring_cons[next_ring], DESC_ALIGN_W'(0)});
      desc_err   <= 1'b0;
      desc_resp  <= RESP_OKAY;
    end
    if (data_beat) begin
      desc_beats[beat] <= desc_rd.data;
      if (desc_rd.data_err) begin
        desc_err  <= 1'b1;
        desc_resp <= desc_rd.data_resp;
      end
    end
  end

  assign desc_rd.req_valid  = rst_n && state == FETCH_REQ;
  assign desc_rd.req_addr   = req_addr;
  assign desc_rd.req_len    = DMA_LEN_W'(DESC_BYTES);
  assign desc_rd.data_ready = (state == FETCH_DATA);

  assign desc_valid         = (state == FETCH_HOLD);
  assign desc               = desc_beats;

  // Descriptor reads are whole beats, so the byte count carries nothing
  logic unused_bytes;
  assign unused_bytes = ^desc_rd.data_bytes;

endmodule
