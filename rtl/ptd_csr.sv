// =============================================================================
// ptd_csr.sv : AXI4-Lite register file
// =============================================================================

module ptd_csr
  import ptd_pkg::*;
#(
    parameter bit ENCODER_EN  = 1'b1,
    parameter bit HARQ_EN     = 1'b1,
    parameter bit TABLE_EN    = 1'b1,
    parameter bit SOFT_OUT_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    output logic [            1:0] s_axil_bresp,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,

    ptd_csr_if.csr regs
);

  localparam int unsigned RINGS = 2;

  localparam logic [AXIL_DATA_W-1:0] CAPABILITY_VALUE = {
    8'd0, 8'(ADDR_W), 4'd0, 4'(ENGINES), 4'd0, SOFT_OUT_EN, TABLE_EN, HARQ_EN, ENCODER_EN
  };

  // Per-ring register offsets, indexed by ring_e
  localparam logic [AXIL_ADDR_W-1:0] OFS_BASE_LO[RINGS] = '{REG_DEC_BASE_LO, REG_ENC_BASE_LO};
  localparam logic [AXIL_ADDR_W-1:0] OFS_BASE_HI[RINGS] = '{REG_DEC_BASE_HI, REG_ENC_BASE_HI};
  localparam logic [AXIL_ADDR_W-1:0] OFS_SIZE[RINGS] = '{REG_DEC_SIZE, REG_ENC_SIZE};
  localparam logic [AXIL_ADDR_W-1:0] OFS_CTRL[RINGS] = '{REG_DEC_CTRL, REG_ENC_CTRL};
  localparam logic [AXIL_ADDR_W-1:0] OFS_PROD[RINGS] = '{REG_DEC_PROD, REG_ENC_PROD};
  localparam logic [AXIL_ADDR_W-1:0] OFS_CONS[RINGS] = '{REG_DEC_CONS, REG_ENC_CONS};

  // Descriptors are 128-byte aligned, completion records 32-byte aligned
  localparam int unsigned DESC_ALIGN_W = $clog2(DESC_BYTES);
  localparam int unsigned CPL_ALIGN_W = $clog2(CPL_BYTES);

  // ===========================================================================
  // Registers
  // ===========================================================================
  addr_t     [         RINGS-1:0]                  ring_base;
  logic      [         RINGS-1:0][RING_LOG2_W-1:0] ring_size;
  logic      [         RINGS-1:0]                  ring_enable;
  logic      [         RINGS-1:0]                  ring_bad_db;
  ring_idx_t [         RINGS-1:0]                  ring_prod;

  addr_t                                           cpl_base;
  logic      [   RING_LOG2_W-1:0]                  cpl_size;
  ring_idx_t                                       cpl_cons;
  logic      [    IRQ_CAUSES-1:0]                  irq_mask;
  logic      [  COAL_COUNT_W-1:0]                  coal_count;
  logic      [COAL_TIMEOUT_W-1:0]                  coal_timeout;

  // ===========================================================================
  // Register lookup
  // ===========================================================================
  function automatic logic [AXIL_DATA_W-1:0] merge(input logic [AXIL_DATA_W-1:0] current,
                                                   input logic [AXIL_DATA_W-1:0] data,
                                                   input logic [AXIL_STRB_W-1:0] strb);
    logic [AXIL_DATA_W-1:0] result;
    for (int lane = 0; lane < AXIL_STRB_W; lane++) begin
      result[lane*8+:8] = strb[lane] ? data[lane*8+:8] : current[lane*8+:8];
    end
    return result;
  endfunction

  // Index below 2^size
  function automatic logic index_fits(input ring_idx_t value, input logic [RING_LOG2_W-1:0] size);
    return (value >> size) == '0;
  endfunction

  // Value and map hit at a word offset. Port 0 serves AXI reads and port 1
  // the merge of byte strobes into a committing write.
  logic [AXIL_DATA_W-1:0] read_value   [2];
  logic                   read_hit     [2];
  logic [AXIL_ADDR_W-1:0] lookup_offset[2];

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      read_value[port] = '0;
      read_hit[port]   = 1'b1;
      unique case (lookup_offset[port])
        REG_ID:            read_value[port] = ID_VALUE;
        REG_VERSION:       read_value[port] = VERSION_VALUE;
        REG_CAPABILITY:    read_value[port] = CAPABILITY_VALUE;
        REG_STATUS:        read_value[port][STATUS_BUSY] = regs.busy;
        REG_CPL_BASE_LO:   read_value[port] = cpl_base[31:0];
        REG_CPL_BASE_HI:   read_value[port] = 32'(cpl_base[ADDR_W-1:32]);
        REG_CPL_SIZE:      read_value[port] = 32'(cpl_size);
        REG_CPL_PROD:      read_value[port] = 32'(regs.cpl_prod);
        REG_CPL_CONS:      read_value[port] = 32'(cpl_cons);
        REG_IRQ_STATUS:    read_value[port] = 32'(regs.irq_status);
        REG_IRQ_MASK:      read_value[port] = 32'(irq_mask);
        REG_COAL_COUNT:    read_value[port] = 32'(coal_count);
        REG_COAL_TIMEOUT:  read_value[port] = 32'(coal_timeout);
        REG_CPL_ERR_INDEX: read_value[port] = 32'(regs.cpl_err_index);
        REG_CPL_ERR: begin
          read_value[port][CPL_ERR_VALID]       = regs.cpl_err_valid;
          read_value[port][CPL_ERR_RESP_LSB+:2] = regs.cpl_err_resp;
        end
        default: begin
          read_hit[port] = 1'b0;
          for (int ring = 0; ring < RINGS; ring++) begin
            if (lookup_offset[port] == OFS_BASE_LO[ring]) begin
              read_value[port] = ring_base[ring][31:0];
              read_hit[port]   = 1'b1;
            end
            if (lookup_offset[port] == OFS_BASE_HI[ring]) begin
              read_value[port] = 32'(ring_base[ring][ADDR_W-1:32]);
              read_hit[port]   = 1'b1;
            end
            if (lookup_offset[port] == OFS_SIZE[ring]) begin
              read_value[port] = 32'(ring_size[ring]);
              read_hit[port]   = 1'b1;
            end
            if (lookup_offset[port] == OFS_CTRL[ring]) begin
              read_value[port][RING_CTRL_ENABLE] = ring_enable[ring];
              read_value[port][RING_CTRL_BAD_DB] = ring_bad_db[ring];
              read_value[port][RING_CTRL_ACTIVE] = regs.ring_active[ring];
              read_hit[port]                     = 1'b1;
            end
            if (lookup_offset[port] == OFS_PROD[ring]) begin
              read_value[port] = 32'(ring_prod[ring]);
              read_hit[port]   = 1'b1;
            end
            if (lookup_offset[port] == OFS_CONS[ring]) begin
              read_value[port] = 32'(regs.ring_cons[ring]);
              read_hit[port]   = 1'b1;
            end
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Write channel
  // ===========================================================================
  logic                   aw_held;
  logic                   w_held;
  logic [AXIL_ADDR_W-1:0] write_offset;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [AXIL_STRB_W-1:0] write_strb;
  logic                   write_commit;
  logic                   bvalid;
  logic [            1:0] bresp;

  assign s_axil_awready = rst_n && !aw_held && !bvalid;
  assign s_axil_wready  = rst_n && !w_held && !bvalid;
  assign s_axil_bvalid  = rst_n && bvalid;
  assign s_axil_bresp   = bresp;
  assign write_commit   = aw_held && w_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held <= 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_held <= 1'b1;

      if (write_commit) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        bvalid  <= 1'b1;
        bresp   <= read_hit[1] ? RESP_OKAY : RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) write_offset <= {s_axil_awaddr[AXIL_ADDR_W-1:2], 2'b00};
    if (s_axil_wvalid && s_axil_wready) begin
      write_data <= s_axil_wdata;
      write_strb <= s_axil_wstrb;
    end
  end

  // ===========================================================================
  // Register update
  // ===========================================================================
  logic      [AXIL_DATA_W-1:0] write_value;
  logic      [AXIL_DATA_W-1:0] write_ones;
  logic      [      RINGS-1:0] ring_config_write;
  logic                        cpl_config_write;
  logic                        cpl_cons_write;
  ring_idx_t                   cpl_mask;
  logic                        cons_within;

  // CPL_CONS never moves past CPL_PROD, because records beyond it can still
  // be rewritten after a failed record write
  assign cpl_mask = ~(RING_IDX_W'('1) << cpl_size);
  assign cons_within = ((write_value[RING_IDX_W-1:0] - cpl_cons) & cpl_mask) <=
      ((regs.cpl_prod - cpl_cons) & cpl_mask);

  assign lookup_offset[1] = write_offset;
  assign write_value = merge(read_value[1], write_data, write_strb);
  assign write_ones = merge('0, write_data, write_strb);

  always_comb begin
    for (int ring = 0; ring < RINGS; ring++) begin
      ring_config_write[ring] = write_commit && !ring_enable[ring] && !regs.ring_active[ring] &&
          (write_offset == OFS_BASE_LO[ring] || write_offset == OFS_BASE_HI[ring] ||
           (write_offset == OFS_SIZE[ring] && write_value[RING_LOG2_W-1:0] != '0));
    end
    cpl_config_write = write_commit && !(|ring_enable) && !regs.busy &&
        (write_offset == REG_CPL_BASE_LO || write_offset == REG_CPL_BASE_HI ||
         (write_offset == REG_CPL_SIZE && write_value[RING_LOG2_W-1:0] != '0));
    cpl_cons_write = write_commit && write_offset == REG_CPL_CONS &&
        index_fits(write_value[RING_IDX_W-1:0], cpl_size) && cons_within;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ring_base    <= '0;
      ring_enable  <= '0;
      ring_bad_db  <= '0;
      ring_prod    <= '0;
      cpl_base     <= '0;
      cpl_size     <= RING_LOG2_W'(RING_LOG2_MIN);
      cpl_cons     <= '0;
      irq_mask     <= '0;
      coal_count   <= COAL_COUNT_W'(1);
      coal_timeout <= '0;
      for (int ring = 0; ring < RINGS; ring++) begin
        ring_size[ring] <= RING_LOG2_W'(RING_LOG2_MIN);
      end
    end else begin

      // descriptor rings
      for (int ring = 0; ring < RINGS; ring++) begin
        if (ring_config_write[ring]) begin
          ring_prod[ring] <= '0;
          if (write_offset == OFS_BASE_LO[ring]) begin
            ring_base[ring][31:0] <= {write_value[31:DESC_ALIGN_W], DESC_ALIGN_W'(0)};
          end
          if (write_offset == OFS_BASE_HI[ring]) begin
            ring_base[ring][ADDR_W-1:32] <= write_value[ADDR_W-33:0];
          end
          if (write_offset == OFS_SIZE[ring]) ring_size[ring] <= write_value[RING_LOG2_W-1:0];
        end

        if (write_commit && write_offset == OFS_CTRL[ring]) begin
          ring_enable[ring] <= write_value[RING_CTRL_ENABLE];
          if (write_ones[RING_CTRL_BAD_DB]) ring_bad_db[ring] <= 1'b0;
        end

        if (write_commit && write_offset == OFS_PROD[ring]) begin
          if (index_fits(write_value[RING_IDX_W-1:0], ring_size[ring])) begin
            ring_prod[ring] <= write_value[RING_IDX_W-1:0];
          end else begin
            ring_bad_db[ring] <= 1'b1;
          end
        end
      end

      // completion ring
      if (cpl_config_write) begin
        cpl_cons <= '0;
        if (write_offset == REG_CPL_BASE_LO)
          cpl_base[31:0] <= {write_value[31:CPL_ALIGN_W], CPL_ALIGN_W'(0)};
        if (write_offset == REG_CPL_BASE_HI) cpl_base[ADDR_W-1:32] <= write_value[ADDR_W-33:0];
        if (write_offset == REG_CPL_SIZE) cpl_size <= write_value[RING_LOG2_W-1:0];
      end
      if (cpl_cons_write) cpl_cons <= write_value[RING_IDX_W-1:0];

      // interrupt control
      if (write_commit) begin
        unique case (write_offset)
          REG_IRQ_MASK:     irq_mask <= write_value[IRQ_CAUSES-1:0];
          REG_COAL_COUNT:   coal_count <= write_value[COAL_COUNT_W-1:0];
          REG_COAL_TIMEOUT: coal_timeout <= write_value[COAL_TIMEOUT_W-1:0];
          default:          ;
        endcase
      end
    end
  end

  // ===========================================================================
  // Read channel
  // ===========================================================================
  logic                   rvalid;
  logic [AXIL_DATA_W-1:0] rdata;
  logic [            1:0] rresp;

  assign lookup_offset[0] = {s_axil_araddr[AXIL_ADDR_W-1:2], 2'b00};
  assign s_axil_arready   = rst_n && !rvalid;
  assign s_axil_rvalid    = rst_n && rvalid;
  assign s_axil_rdata     = rdata;
  assign s_axil_rresp     = rresp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rvalid <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      rvalid <= 1'b1;
    end else if (s_axil_rready) begin
      rvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      rdata <= read_hit[0] ? read_value[0] : '0;
      rresp <= read_hit[0] ? RESP_OKAY : RESP_SLVERR;
    end
  end

  // ===========================================================================
  // Job queue side
  // ===========================================================================
  assign regs.ring_base = ring_base;
  assign regs.ring_size = ring_size;
  assign regs.ring_enable = ring_enable;
  assign regs.ring_prod = ring_prod;
  assign regs.ring_reset = ring_config_write;
  assign regs.cpl_base = cpl_base;
  assign regs.cpl_size = cpl_size;
  assign regs.cpl_cons = cpl_cons;
  assign regs.cpl_cons_write = cpl_cons_write;
  assign regs.cpl_reset = cpl_config_write;
  assign regs.irq_mask = irq_mask;
  assign regs.coal_count = coal_count;
  assign regs.coal_timeout = coal_timeout;
  assign regs.irq_clear = (write_commit && write_offset == REG_IRQ_STATUS) ?
      write_ones[IRQ_CAUSES-2:0] : '0;
  assign regs.cpl_err_clear = write_commit && write_offset == REG_CPL_ERR &&
      write_ones[CPL_ERR_VALID];

  // awprot and arprot carry no meaning here
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot, s_axil_arprot, s_axil_awaddr[1:0], s_axil_araddr[1:0]};

endmodule
