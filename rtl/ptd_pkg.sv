// =============================================================================
// ptd_pkg.sv : shared widths, layouts and codes
// =============================================================================

package ptd_pkg;

  // ===========================================================================
  // Bus geometry
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned ADDR_W        = 48;
  localparam int unsigned AXI_DATA_W    = 256;
  localparam int unsigned AXI_STRB_W    = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W      = 4;
  localparam int unsigned AXI_LEN_W     = 8;
  localparam int unsigned AXI_MAX_BEATS = 32;
  localparam int unsigned BEAT_BYTES    = AXI_DATA_W / 8;
  localparam int unsigned BEAT_OFS_W    = $clog2(BEAT_BYTES);
  localparam int unsigned AXIL_ADDR_W   = 12;
  localparam int unsigned AXIL_DATA_W   = 32;
  localparam int unsigned AXIL_STRB_W   = AXIL_DATA_W / 8;
  localparam int unsigned DMA_LEN_W     = 16;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [DMA_LEN_W-1:0] dma_len_t;
  typedef logic [AXI_DATA_W-1:0] beat_t;

  // DMA burst split
  localparam int unsigned DMA_XFER_W  = DMA_LEN_W - BEAT_OFS_W + 1;
  localparam int unsigned DMA_BURST_W = $clog2(AXI_MAX_BEATS + 1);
  localparam int unsigned DMA_PAGE_W  = $clog2(4096 / BEAT_BYTES);
  // verilog_format: on

  // Bursts are split only at 32 beats and at 4 KiB boundaries
  function automatic logic [DMA_BURST_W-1:0] dma_burst_length(
      input logic [DMA_XFER_W-1:0] beats, input logic [DMA_PAGE_W-1:0] page_beat);
    logic [DMA_PAGE_W:0] page_room;
    page_room = (DMA_PAGE_W + 1)'(1 << DMA_PAGE_W) - (DMA_PAGE_W + 1)'(page_beat);
    if (beats <= DMA_XFER_W'(AXI_MAX_BEATS) && beats <= DMA_XFER_W'(page_room)) begin
      return DMA_BURST_W'(beats);
    end else if (page_room < (DMA_PAGE_W + 1)'(AXI_MAX_BEATS)) begin
      return DMA_BURST_W'(page_room);
    end
    return DMA_BURST_W'(AXI_MAX_BEATS);
  endfunction

  // AXI response codes
  // verilog_format: off
  localparam logic [1:0] RESP_OKAY   = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  // verilog_format: on

  // ===========================================================================
  // Code geometry
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned K_MIN      = 40;
  localparam int unsigned K_MAX      = 6144;
  localparam int unsigned K_W        = 13;
  localparam int unsigned MEM_MAX    = 3;
  localparam int unsigned NCB_MAX    = 3 * K_MAX + 4 * MEM_MAX;
  localparam int unsigned NCB_W      = 15;
  localparam int unsigned E_W        = 16;
  localparam int unsigned POLY_W     = 4;
  localparam int unsigned TAIL_LLRS  = 4 * MEM_MAX;
  localparam int unsigned MASK_W     = 32;
  localparam int unsigned PERIOD_W   = 6;
  localparam int unsigned CRC_W      = 24;
  localparam int unsigned CRC_LEN_W  = 5;
  localparam int unsigned HALF_MAX   = 32;
  localparam int unsigned HALF_W     = 6;
  localparam int unsigned SCALE_W    = 5;
  localparam int unsigned SCALE_MAX  = 16;
  localparam int unsigned FLIPS_W    = 13;
  // verilog_format: on

  typedef logic [K_W-1:0] k_t;
  typedef logic [NCB_W-1:0] ncb_t;

  // ===========================================================================
  // Decoder geometry
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned ENGINES       = 8;
  localparam int unsigned ENGINE_W      = $clog2(ENGINES);
  localparam int unsigned LANES         = 2 * ENGINES;
  localparam int unsigned STATES        = 8;
  localparam int unsigned STATE_W       = 3;
  localparam int unsigned SUBWIN        = 32;
  localparam int unsigned SUBWIN_PAIRS  = SUBWIN / 2;
  localparam int unsigned WIN_COUNT_W   = 4;
  localparam int unsigned BOUNDARY_ROWS = 24;
  localparam int unsigned BOUNDARY_W    = $clog2(BOUNDARY_ROWS);

  // Arithmetic widths
  localparam int unsigned LLR_IN_W  = 8;
  localparam int unsigned LLR_CH_W  = 6;
  localparam int unsigned EXT_W     = 7;
  localparam int unsigned METRIC_W  = 10;
  localparam int unsigned APP_W     = 13;
  localparam int unsigned SOFT_W    = 8;

  localparam int signed LLR_IN_SAT = 127;
  localparam int signed LLR_CH_SAT = 31;
  localparam int signed EXT_SAT    = 63;
  localparam int signed START_LOW  = -256;
  // verilog_format: on

  typedef logic signed [LLR_IN_W-1:0] llr_in_t;
  typedef logic signed [LLR_CH_W-1:0] llr_ch_t;
  typedef logic signed [EXT_W-1:0] ext_t;
  typedef logic [METRIC_W-1:0] metric_t;

  // Extrinsic-store entry
  typedef struct packed {
    llr_ch_t ls;
    ext_t    ext;
    logic    hd;
  } ext_entry_t;

  // verilog_format: off
  localparam int unsigned EXT_ENTRY_W  = $bits(ext_entry_t);
  localparam int unsigned EXT_ROWS     = 384;
  localparam int unsigned EXT_ROW_W    = $clog2(EXT_ROWS);
  localparam int unsigned EXT_BANKS    = 8;
  localparam int unsigned EXT_SUBBANKS = 2 * EXT_BANKS;

  // Channel LLR store
  localparam int unsigned CH_BANKS        = 8;
  localparam int unsigned CH_BANK_W       = $clog2(CH_BANKS);
  localparam int unsigned CH_ROWS_FIELD   = 24;
  localparam int unsigned CH_FIELDS       = 3;
  localparam int unsigned CH_ROWS         = CH_FIELDS * CH_ROWS_FIELD;
  localparam int unsigned CH_ROW_W        = $clog2(CH_ROWS);
  localparam int unsigned CH_STEPS_ROW    = 32;
  localparam int unsigned CH_DATA_W       = CH_STEPS_ROW * LLR_IN_W;
  // verilog_format: on

  typedef enum logic [1:0] {
    FIELD_SYS = 2'd0,
    FIELD_P1  = 2'd1,
    FIELD_P2  = 2'd2
  } ch_field_e;

  // ===========================================================================
  // Rings and registers
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned RING_IDX_W       = 16;
  localparam int unsigned RING_LOG2_MIN    = 1;
  localparam int unsigned RING_LOG2_MAX    = 15;
  localparam int unsigned RING_LOG2_W      = 4;
  localparam int unsigned DESC_BYTES       = 128;
  localparam int unsigned DESC_BEATS       = DESC_BYTES / BEAT_BYTES;
  localparam int unsigned CPL_BYTES        = 32;
  localparam int unsigned COAL_COUNT_W     = 16;
  localparam int unsigned COAL_TIMEOUT_W   = 24;

  localparam logic [31:0] ID_VALUE      = 32'h5054_4443;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0000;

  typedef logic [RING_IDX_W-1:0] ring_idx_t;

  typedef enum logic [0:0] {
    RING_DEC = 1'b0,
    RING_ENC = 1'b1
  } ring_e;

  // Register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID              = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION         = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_CAPABILITY      = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS          = 12'h00C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEC_BASE_LO     = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEC_BASE_HI     = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEC_SIZE        = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEC_CTRL        = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEC_PROD        = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_DEC_CONS        = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_BASE_LO     = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_BASE_HI     = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_SIZE        = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CTRL        = 12'h04C;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_PROD        = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_ENC_CONS        = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_BASE_LO     = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_BASE_HI     = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_SIZE        = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_PROD        = 12'h070;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_CONS        = 12'h074;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS      = 12'h080;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_MASK        = 12'h084;
  localparam logic [AXIL_ADDR_W-1:0] REG_COAL_COUNT      = 12'h088;
  localparam logic [AXIL_ADDR_W-1:0] REG_COAL_TIMEOUT    = 12'h08C;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_ERR         = 12'h090;
  localparam logic [AXIL_ADDR_W-1:0] REG_CPL_ERR_INDEX   = 12'h094;

  // Ring CTRL and STATUS fields
  localparam int unsigned RING_CTRL_ENABLE  = 0;
  localparam int unsigned RING_CTRL_BAD_DB  = 8;
  localparam int unsigned RING_CTRL_ACTIVE  = 16;
  localparam int unsigned STATUS_BUSY       = 0;
  localparam int unsigned STATUS_DEC_IDLE   = 1;
  localparam int unsigned STATUS_ENC_IDLE   = 2;

  // Capability fields
  localparam int unsigned CAP_ENCODER     = 0;
  localparam int unsigned CAP_HARQ        = 1;
  localparam int unsigned CAP_TABLE       = 2;
  localparam int unsigned CAP_SOFT_OUT    = 3;
  localparam int unsigned CAP_ENGINES_LSB = 8;
  localparam int unsigned CAP_ADDR_W_LSB  = 16;

  // Interrupt causes
  localparam int unsigned IRQ_COUNT     = 0;
  localparam int unsigned IRQ_TIMER     = 1;
  localparam int unsigned IRQ_ERROR     = 2;
  localparam int unsigned IRQ_CPL_WRITE = 3;
  localparam int unsigned IRQ_CAUSES    = 4;

  // CPL_ERR fields
  localparam int unsigned CPL_ERR_VALID    = 0;
  localparam int unsigned CPL_ERR_RESP_LSB = 4;

  // ===========================================================================
  // Descriptor layout (byte offsets, little endian)
  // ===========================================================================
  localparam int unsigned DESC_TAG       = 'h00;
  localparam int unsigned DESC_CTRL0     = 'h04;
  localparam int unsigned DESC_CTRL1     = 'h08;
  localparam int unsigned DESC_QPP       = 'h0C;
  localparam int unsigned DESC_RATE      = 'h10;
  localparam int unsigned DESC_MASK      = 'h14;
  localparam int unsigned DESC_ITER      = 'h18;
  localparam int unsigned DESC_CRC       = 'h1C;
  localparam int unsigned DESC_IN_ADDR   = 'h20;
  localparam int unsigned DESC_HARQ_ADDR = 'h28;
  localparam int unsigned DESC_TBL_ADDR  = 'h30;
  localparam int unsigned DESC_OUT_ADDR  = 'h38;
  localparam int unsigned DESC_SOFT_ADDR = 'h40;
  localparam int unsigned DESC_SCALE     = 'h60;

  // CTRL0 fields
  localparam int unsigned C0_OP_LSB     = 0;
  localparam int unsigned C0_OP_W       = 4;
  localparam int unsigned C0_K_LSB      = 8;
  localparam int unsigned C0_WIN_LSB    = 24;
  localparam int unsigned C0_MEM_LSB    = 28;
  localparam int unsigned C0_ILV_BIT    = 31;

  // CTRL1 fields
  localparam int unsigned C1_POLY_FB_LSB   = 0;
  localparam int unsigned C1_POLY_FF_LSB   = 4;
  localparam int unsigned C1_HARQ_LSB      = 8;
  localparam int unsigned C1_SOFT_BIT      = 12;
  localparam int unsigned C1_IN_SHIFT_LSB  = 16;
  localparam int unsigned C1_DEC_SHIFT_LSB = 20;

  // QPP fields
  localparam int unsigned QPP_F1_LSB = 0;
  localparam int unsigned QPP_F2_LSB = 16;

  // RATE fields
  localparam int unsigned RATE_E_LSB  = 0;
  localparam int unsigned RATE_K0_LSB = 16;

  // ITER fields
  localparam int unsigned ITER_PERIOD_LSB  = 0;
  localparam int unsigned ITER_LIMIT_LSB   = 8;
  localparam int unsigned ITER_MIN_LSB     = 16;
  localparam int unsigned ITER_STAB_BIT    = 23;
  localparam int unsigned ITER_CRC_LEN_LSB = 24;
  // verilog_format: on

  typedef enum logic [3:0] {
    OP_DECODE = 4'd1,
    OP_ENCODE = 4'd2
  } op_e;

  typedef enum logic [1:0] {
    HARQ_OFF     = 2'd0,
    HARQ_STORE   = 2'd1,
    HARQ_COMBINE = 2'd2
  } harq_mode_e;

  typedef enum logic [0:0] {
    ILV_QPP   = 1'b0,
    ILV_TABLE = 1'b1
  } ilv_mode_e;

  // ===========================================================================
  // Completion record layout
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned CPL_TAG    = 'h00;
  localparam int unsigned CPL_STATUS = 'h04;
  localparam int unsigned CPL_INDEX  = 'h08;
  localparam int unsigned CPL_STATS  = 'h0C;
  localparam int unsigned CPL_PHASE  = 'h1C;

  // Completion record fields
  localparam int unsigned CPL_STATUS_LSB   = 0;
  localparam int unsigned CPL_DETAIL_LSB   = 8;
  localparam int unsigned CPL_RING_BIT     = 16;
  localparam int unsigned CPL_HARQ_LSB     = 20;
  localparam int unsigned CPL_HALF_LSB     = 0;
  localparam int unsigned CPL_CRC_CHK_BIT  = 8;
  localparam int unsigned CPL_CRC_PASS_BIT = 9;
  localparam int unsigned CPL_STOP_LSB     = 12;
  localparam int unsigned CPL_FLIPS_LSB    = 16;
  localparam int unsigned CPL_PHASE_BIT    = 31;
  // verilog_format: on

  typedef enum logic [7:0] {
    ST_OK          = 8'd0,
    ST_BAD_FIELD   = 8'd1,
    ST_UNSUPPORTED = 8'd2,
    ST_BAD_TABLE   = 8'd3,
    ST_DMA_ERR     = 8'd4,
    ST_FETCH_ERR   = 8'd5
  } status_e;

  // Failing field of BAD_FIELD and UNSUPPORTED
  typedef enum logic [7:0] {
    FLD_NONE       = 8'd0,
    FLD_OP         = 8'd1,
    FLD_K          = 8'd2,
    FLD_WINDOWS    = 8'd3,
    FLD_MEMORY     = 8'd4,
    FLD_POLY_FB    = 8'd5,
    FLD_POLY_FF    = 8'd6,
    FLD_ILV_MODE   = 8'd7,
    FLD_QPP        = 8'd8,
    FLD_E          = 8'd9,
    FLD_K0         = 8'd10,
    FLD_MASK       = 8'd11,
    FLD_HARQ_MODE  = 8'd12,
    FLD_SOFT_OUT   = 8'd13,
    FLD_IN_SHIFT   = 8'd14,
    FLD_HALF_LIMIT = 8'd15,
    FLD_MIN_HALF   = 8'd16,
    FLD_CRC        = 8'd17,
    FLD_SCALE      = 8'd18,
    FLD_ADDR       = 8'd19
  } field_e;

  // DMA transfer that failed (DMA_ERR and FETCH_ERR)
  typedef enum logic [3:0] {
    XFER_DESC    = 4'd0,
    XFER_INPUT   = 4'd1,
    XFER_HARQ_RD = 4'd2,
    XFER_TABLE   = 4'd3,
    XFER_ENC_IN  = 4'd4,
    XFER_HARQ_WR = 4'd8,
    XFER_HARD    = 4'd9,
    XFER_SOFT    = 4'd10,
    XFER_ENC_OUT = 4'd11
  } xfer_e;

  // PENDING marks a token whose write-back still runs behind its decode. It
  // is resolved in the decode stage and never reaches a record.
  typedef enum logic [1:0] {
    HARQ_UNCHANGED = 2'd0,
    HARQ_UPDATED   = 2'd1,
    HARQ_UNDEFINED = 2'd2,
    HARQ_PENDING   = 2'd3
  } harq_state_e;

  typedef enum logic [1:0] {
    STOP_LIMIT  = 2'd0,
    STOP_CRC    = 2'd1,
    STOP_STABLE = 2'd2
  } stop_e;

  // ===========================================================================
  // DMA clients (the index is also the AXI ID)
  // ===========================================================================
  // verilog_format: off
  localparam int unsigned RD_CLIENTS = 5;
  localparam int unsigned WR_CLIENTS = 5;

  localparam int unsigned RD_DESC   = 0;
  localparam int unsigned RD_INPUT  = 1;
  localparam int unsigned RD_HARQ   = 2;
  localparam int unsigned RD_TABLE  = 3;
  localparam int unsigned RD_ENC_IN = 4;

  localparam int unsigned WR_HARQ    = 0;
  localparam int unsigned WR_HARD    = 1;
  localparam int unsigned WR_SOFT    = 2;
  localparam int unsigned WR_CPL     = 3;
  localparam int unsigned WR_ENC_OUT = 4;
  // verilog_format: on

  // Read receive buffers in beats, sized for a 200-cycle memory: input LLRs
  // and HARQ read each keep eight bursts in flight, descriptors four, table
  // and encoder input two
  function automatic int unsigned dma_rd_buf_beats(input int unsigned client);
    case (client)
      RD_INPUT, RD_HARQ: return 8 * AXI_MAX_BEATS;
      RD_DESC:           return 4 * AXI_MAX_BEATS;
      default:           return 2 * AXI_MAX_BEATS;
    endcase
  endfunction

  // Read transfers in flight per client
  function automatic int unsigned dma_rd_slots(input int unsigned client);
    return (client == RD_ENC_IN) ? 8 : 4;
  endfunction

  // Streaming write clients get room to fill one burst while the previous
  // drains
  function automatic int unsigned dma_wr_buf_beats(input int unsigned client);
    return (client == WR_CPL) ? AXI_MAX_BEATS : 2 * AXI_MAX_BEATS;
  endfunction

  // Write transfers in flight per client
  function automatic int unsigned dma_wr_slots(input int unsigned client);
    return (client == WR_CPL || client == WR_ENC_OUT) ? 8 : 4;
  endfunction

  // ===========================================================================
  // Job token carried from stage to stage
  // ===========================================================================
  typedef struct packed {
    logic [HALF_W-1:0]  half_used;
    logic               crc_checked;
    logic               crc_pass;
    stop_e              stop_reason;
    logic [FLIPS_W-1:0] flips;
  } job_stats_t;

  typedef struct packed {
    // identity
    ring_e                            ring;
    ring_idx_t                        ring_index;
    logic [31:0]                      tag;
    op_e                              op;
    // code
    k_t                               k;
    logic [WIN_COUNT_W-1:0]           windows;
    logic [1:0]                       memory;
    logic [POLY_W-1:0]                poly_fb;
    logic [POLY_W-1:0]                poly_ff;
    ilv_mode_e                        ilv_mode;
    k_t                               f1;
    k_t                               f2;
    // rate matching
    logic [E_W-1:0]                   e;
    ncb_t                             k0;
    logic [MASK_W-1:0]                punct_mask;
    logic [PERIOD_W-1:0]              punct_period;
    logic signed [2:0]                in_shift;
    logic [1:0]                       dec_shift;
    harq_mode_e                       harq_mode;
    logic                             soft_out;
    // iteration control
    logic [HALF_W-1:0]                half_limit;
    logic [HALF_W-1:0]                min_half;
    logic                             stab_en;
    logic [CRC_LEN_W-1:0]             crc_len;
    logic [CRC_W-1:0]                 crc_poly;
    logic [HALF_MAX-1:0][SCALE_W-1:0] scale;
    // buffers
    addr_t                            in_addr;
    addr_t                            harq_addr;
    addr_t                            table_addr;
    addr_t                            out_addr;
    addr_t                            soft_addr;
    // outcome
    status_e                          status;
    logic [7:0]                       err_field;
    harq_state_e                      harq_state;
    job_stats_t                       stats;
    // resources
    logic                             setup_held;
    logic                             ch_half;
    logic                             hd_set;
  } job_t;

  localparam int unsigned JOB_W = $bits(job_t);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Depth check of queues whose pointers wrap by overflow
  function automatic bit is_pow2(input int unsigned value);
    return value != 0 && (value & (value - 1)) == 0;
  endfunction

  // Circular-buffer length for memory m
  function automatic ncb_t ncb_of(input k_t k, input logic [1:0] memory);
    return ncb_t'(3 * k) + ncb_t'({memory, 2'b00});
  endfunction

  // Channel-store bank and row of field f, window w, sub-window n (n < 8/M*24)
  function automatic logic [CH_BANK_W-1:0] ch_bank_of(input logic [ENGINE_W-1:0] window,
                                                      input logic [WIN_COUNT_W-1:0] windows,
                                                      input logic [7:0] subwin);
    logic [CH_BANK_W-1:0] group;
    logic [CH_BANK_W-1:0] chunk;
    unique case (windows)
      4'd1:    group = '0;
      4'd2:    group = {window[0], 2'b00};
      4'd4:    group = {window[1:0], 1'b0};
      default: group = window;
    endcase
    // verilog_format: off
    chunk = (subwin >= 8'd168) ? 3'd7 :
            (subwin >= 8'd144) ? 3'd6 :
            (subwin >= 8'd120) ? 3'd5 :
            (subwin >= 8'd96)  ? 3'd4 :
            (subwin >= 8'd72)  ? 3'd3 :
            (subwin >= 8'd48)  ? 3'd2 :
            (subwin >= 8'd24)  ? 3'd1 : 3'd0;
    // verilog_format: on
    return group + chunk;
  endfunction

  // Row of field f for sub-window n inside its bank
  function automatic logic [CH_ROW_W-1:0] ch_row_of(input ch_field_e field,
                                                    input logic [7:0] subwin);
    logic [7:0] offset;
    // verilog_format: off
    offset = (subwin >= 8'd168) ? 8'd168 :
             (subwin >= 8'd144) ? 8'd144 :
             (subwin >= 8'd120) ? 8'd120 :
             (subwin >= 8'd96)  ? 8'd96  :
             (subwin >= 8'd72)  ? 8'd72  :
             (subwin >= 8'd48)  ? 8'd48  :
             (subwin >= 8'd24)  ? 8'd24  : 8'd0;
    // verilog_format: on
    return CH_ROW_W'(field) * CH_ROW_W'(CH_ROWS_FIELD) + CH_ROW_W'(subwin - offset);
  endfunction

endpackage
