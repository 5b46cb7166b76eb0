// =============================================================================
// ptd_agu_table.sv : interleaver table load, check and lane reads
// =============================================================================

module ptd_agu_table
  import ptd_pkg::*;
#(
    parameter int unsigned PAIR_W = K_W - 1
) (
    input logic clk,
    input logic rst_n,

    ptd_dma_rd_if.client table_rd,

    // load and check
    input  logic                                 load_start,
    input  addr_t                                load_addr,
    input  k_t                                   load_k,
    input  logic                                 load_slot,
    input  logic    [ENGINES-1:0][   PAIR_W-1:0] load_win_start,
    input  logic    [ENGINES-1:0][EXT_ROW_W-1:0] load_win_row,
    output logic                                 load_done,
    output status_e                              load_status,
    output logic    [        7:0]                load_detail,

    // lane reads, data two cycles after read_en
    input  logic                              read_en,
    input  logic [ PAIR_W-1:0]                read_beat,
    input  logic                              read_slot,
    input  logic [ENGINES-1:0]                read_win_en,
    input  logic [ENGINES-1:0][EXT_ROW_W-1:0] read_win_row,
    output logic [  LANES-1:0][      K_W-1:0] read_addr
);

  localparam int unsigned WIN_W = $clog2(ENGINES);
  localparam int unsigned SUBBANK_W = $clog2(EXT_SUBBANKS);
  localparam int unsigned ENTRY_W = 16;
  localparam int unsigned ENTRIES = AXI_DATA_W / ENTRY_W;
  localparam int unsigned BEAT_W = PAIR_W - $clog2(ENTRIES / 2);
  localparam int unsigned SEEN_BANKS = 16;
  localparam int unsigned SEEN_KEY_W = $clog2(SEEN_BANKS);
  localparam int unsigned SEEN_ROWS = K_MAX / SEEN_BANKS;
  localparam int unsigned SEEN_ROW_W = $clog2(SEEN_ROWS);
  localparam int unsigned RAM_DEPTH = 2 * EXT_ROWS;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  typedef enum logic [1:0] {
    LOAD_IDLE,
    LOAD_REQ,
    LOAD_DATA,
    LOAD_DRAIN
  } load_state_e;

  function automatic logic [RAM_ADDR_W-1:0] ram_addr(input logic slot,
                                                     input logic [EXT_ROW_W-1:0] row);
    return (slot ? RAM_ADDR_W'(EXT_ROWS) : '0) + RAM_ADDR_W'(row);
  endfunction

  // ===========================================================================
  // Table RAM
  // ===========================================================================
  // Two tables are held, the decoding job's and the next one's. Entry j of
  // window w, pair t = (j - wS)/2, sits in sub-bank {(w + t) mod 8, j mod 2} at
  // row w R + t/8 (R = ceil(S/16)). The eight windows of a beat and the eight
  // pairs of a loaded beat then fall in different sub-banks.
  logic [EXT_SUBBANKS-1:0]                 ram_we;
  logic [EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] ram_waddr;
  logic [EXT_SUBBANKS-1:0][       K_W-1:0] ram_wdata;
  logic [EXT_SUBBANKS-1:0]                 ram_re;
  logic [EXT_SUBBANKS-1:0][RAM_ADDR_W-1:0] ram_raddr;
  logic [EXT_SUBBANKS-1:0][       K_W-1:0] ram_rdata;

  for (genvar s = 0; s < EXT_SUBBANKS; s++) begin : g_ram
    ptd_ram_1r1w #(
        .WIDTH(K_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .we   (ram_we[s]),
        .waddr(ram_waddr[s]),
        .wdata(ram_wdata[s]),
        .re   (ram_re[s]),
        .raddr(ram_raddr[s]),
        .rdata(ram_rdata[s])
    );
  end

  // ===========================================================================
  // Load control
  // ===========================================================================
  load_state_e              load_state;
  k_t                       job_k;
  logic                     job_slot;
  logic        [BEAT_W-1:0] beat_count;
  logic                     dma_failed;
  logic        [       1:0] dma_resp;
  logic                     bad_entry;
  logic                     data_accept;
  logic                     stage_a_valid;
  logic                     stage_a_advance;
  logic                     stage_b_busy;
  logic                     stage_b_done;
  logic                     stage_b_duplicate;

  assign table_rd.req_valid  = load_state == LOAD_REQ;
  assign table_rd.req_addr   = load_addr;
  assign table_rd.req_len    = dma_len_t'({job_k, 1'b0});
  assign table_rd.data_ready = load_state == LOAD_DATA && (!stage_a_valid || stage_a_advance);
  assign data_accept         = table_rd.data_valid && table_rd.data_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_state <= LOAD_IDLE;
      load_done  <= 1'b0;
    end else begin
      load_done <= 1'b0;
      unique case (load_state)
        LOAD_IDLE: if (load_start) load_state <= LOAD_REQ;
        LOAD_REQ:  if (table_rd.req_ready) load_state <= LOAD_DATA;
        LOAD_DATA: if (data_accept && table_rd.data_last) load_state <= LOAD_DRAIN;
        LOAD_DRAIN: begin
          if (!stage_a_valid && !stage_b_busy) begin
            load_state <= LOAD_IDLE;
            load_done  <= 1'b1;
          end
        end
        default:   load_state <= LOAD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (load_start) begin
      job_k      <= load_k;
      job_slot   <= load_slot;
      beat_count <= '0;
      dma_failed <= 1'b0;
      dma_resp   <= RESP_OKAY;
    end else if (data_accept) begin
      beat_count <= beat_count + 1'b1;
      if (table_rd.data_err) begin
        dma_failed <= 1'b1;
        dma_resp   <= table_rd.data_resp;
      end
    end
  end

  // A failed read outranks a bad entry, because the table was not seen whole
  always_comb begin
    if (dma_failed) begin
      load_status = ST_DMA_ERR;
      load_detail = {2'b00, dma_resp, XFER_TABLE};
    end else if (bad_entry) begin
      load_status = ST_BAD_TABLE;
      load_detail = '0;
    end else begin
      load_status = ST_OK;
      load_detail = '0;
    end
  end

  // ===========================================================================
  // Stage A: entries and their windows
  // ===========================================================================
  logic [  ENTRIES-1:0][ENTRY_W-1:0] a_value;
  logic [  ENTRIES-1:0]              a_enable;
  logic [   BEAT_W-1:0]              a_beat;
  logic [ENTRIES/2-1:0][  WIN_W-1:0] a_win;
  logic [ENTRIES/2-1:0][  WIN_W-1:0] pair_win;
  logic [  ENTRIES-1:0]              entry_present;
  logic [  ENTRIES-1:0]              entry_outside;

  always_comb begin
    for (int i = 0; i < ENTRIES / 2; i++) begin
      logic [PAIR_W-1:0] pair;
      pair        = {beat_count, WIN_W'(i)};
      pair_win[i] = '0;
      for (int w = 1; w < ENGINES; w++) begin
        if (pair >= load_win_start[w]) pair_win[i] = WIN_W'(w);
      end
    end
    for (int i = 0; i < ENTRIES; i++) begin
      entry_present[i] = !table_rd.data_err &&
          table_rd.data_bytes >= (BEAT_OFS_W + 1)'(ENTRY_W / 8 * (i + 1));
      entry_outside[i] = table_rd.data[i*ENTRY_W+:ENTRY_W] >= ENTRY_W'(job_k);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || load_start) begin
      stage_a_valid <= 1'b0;
      bad_entry     <= 1'b0;
    end else begin
      if (data_accept) begin
        stage_a_valid <= 1'b1;
      end else if (stage_a_advance) begin
        stage_a_valid <= 1'b0;
      end
      if (data_accept && (entry_present & entry_outside) != '0) bad_entry <= 1'b1;
      if (stage_b_duplicate) bad_entry <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      a_beat   <= beat_count;
      a_win    <= pair_win;
      a_enable <= entry_present & ~entry_outside;
      for (int i = 0; i < ENTRIES; i++) begin
        a_value[i] <= table_rd.data[i*ENTRY_W+:ENTRY_W];
      end
    end
  end

  assign stage_a_advance = stage_a_valid && (!stage_b_busy || stage_b_done);

  // ===========================================================================
  // Stage B: RAM writes and the seen map
  // ===========================================================================
  logic [ENTRIES-1:0]                 b_pending;
  logic [ENTRIES-1:0][ SUBBANK_W-1:0] b_subbank;
  logic [ENTRIES-1:0][ EXT_ROW_W-1:0] b_row;
  logic [ENTRIES-1:0][       K_W-1:0] b_value;
  logic [ENTRIES-1:0][SEEN_KEY_W-1:0] b_seen_key;
  logic [ENTRIES-1:0]                 ram_blocked;
  logic [ENTRIES-1:0]                 seen_blocked;
  logic [ENTRIES-1:0]                 b_grant;

  ptd_perm_blocked #(
      .LANE_COUNT(ENTRIES),
      .KEY_W     (SUBBANK_W)
  ) u_ram_blocked (
      .pending(b_pending),
      .key    (b_subbank),
      .blocked(ram_blocked)
  );

  ptd_perm_blocked #(
      .LANE_COUNT(ENTRIES),
      .KEY_W     (SEEN_KEY_W)
  ) u_seen_blocked (
      .pending(b_pending),
      .key    (b_seen_key),
      .blocked(seen_blocked)
  );

  assign b_grant      = b_pending & ~ram_blocked & ~seen_blocked;
  assign stage_b_busy = b_pending != '0;
  assign stage_b_done = (b_pending & ~b_grant) == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || load_start) begin
      b_pending <= '0;
    end else if (stage_a_advance) begin
      b_pending <= a_enable;
    end else begin
      b_pending <= b_pending & ~b_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_a_advance) begin
      for (int i = 0; i < ENTRIES; i++) begin
        logic [ WIN_W-1:0] win;
        logic [PAIR_W-1:0] pair;
        logic [PAIR_W-1:0] offset;
        win    = a_win[i/2];
        pair   = {a_beat, WIN_W'(i / 2)};
        offset = pair - load_win_start[win];
        b_subbank[i]  <= {win + offset[WIN_W-1:0], i[0]};
        b_row[i]      <= load_win_row[win] + EXT_ROW_W'(offset >> WIN_W);
        b_value[i]    <= a_value[i][K_W-1:0];
        b_seen_key[i] <= a_value[i][SEEN_KEY_W-1:0];
      end
    end
  end

  always_comb begin
    ram_we    = '0;
    ram_waddr = '0;
    ram_wdata = '0;
    for (int s = 0; s < EXT_SUBBANKS; s++) begin
      logic [EXT_ROW_W-1:0] row;
      row = '0;
      for (int i = 0; i < ENTRIES; i++) begin
        if (b_grant[i] && b_subbank[i] == SUBBANK_W'(s)) begin
          ram_we[s]    = 1'b1;
          row          = row | b_row[i];
          ram_wdata[s] = ram_wdata[s] | b_value[i];
        end
      end
      ram_waddr[s] = ram_addr(job_slot, row);
    end
  end

  // Value v is bit v/16 of seen bank v mod 16. An entry that finds its bit
  // already set is a repeat.
  logic [SEEN_BANKS-1:0][ SEEN_ROWS-1:0] seen;
  logic [SEEN_BANKS-1:0]                 seen_set;
  logic [SEEN_BANKS-1:0][SEEN_ROW_W-1:0] seen_row;

  always_comb begin
    seen_set = '0;
    seen_row = '0;
    for (int bank = 0; bank < SEEN_BANKS; bank++) begin
      for (int i = 0; i < ENTRIES; i++) begin
        if (b_grant[i] && b_seen_key[i] == SEEN_KEY_W'(bank)) begin
          seen_set[bank] = 1'b1;
          seen_row[bank] = seen_row[bank] | b_value[i][K_W-1:SEEN_KEY_W];
        end
      end
    end
    stage_b_duplicate = 1'b0;
    for (int bank = 0; bank < SEEN_BANKS; bank++) begin
      if (seen_set[bank] && seen[bank][seen_row[bank]]) stage_b_duplicate = 1'b1;
    end
  end

  // The map is cleared in the cycle after load_start, from one flop per bank,
  // so that the strobe does not drive all 6,144 flops. No entry is granted
  // before the first table beat, several cycles later, so the map needs no
  // reset. keep sits on each flop's block, because synthesis merges equal
  // flops even when their nets are kept.
  logic [SEEN_BANKS-1:0] seen_clear;

  for (genvar bank = 0; bank < SEEN_BANKS; bank++) begin : g_seen_clear
    (* keep *)
    always_ff @(posedge clk) begin
      if (!rst_n) seen_clear[bank] <= 1'b0;
      else seen_clear[bank] <= load_start;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < SEEN_BANKS; bank++) begin
      if (seen_clear[bank]) seen[bank] <= '0;
      else if (seen_set[bank]) seen[bank][seen_row[bank]] <= 1'b1;
    end
  end

  // ===========================================================================
  // Lane reads
  // ===========================================================================
  logic [WIN_W-1:0]          read_rotate;
  logic                      read_taken;
  logic [LANES-1:0][K_W-1:0] read_rotated;

  always_comb begin
    for (int bank = 0; bank < ENGINES; bank++) begin
      logic [WIN_W-1:0] win;
      win = WIN_W'(bank) - read_beat[WIN_W-1:0];
      for (int parity = 0; parity < 2; parity++) begin
        ram_re[2*bank+parity] = read_en && read_win_en[win];
        ram_raddr[2*bank+parity] =
            ram_addr(read_slot, read_win_row[win] + EXT_ROW_W'(read_beat >> WIN_W));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_en) read_rotate <= read_beat[WIN_W-1:0];
  end

  always_comb begin
    for (int win = 0; win < ENGINES; win++) begin
      logic [WIN_W-1:0] bank;
      bank = WIN_W'(win) + read_rotate;
      for (int parity = 0; parity < 2; parity++) begin
        read_rotated[2*win+parity] = ram_rdata[2*bank+parity];
      end
    end
  end

  // The rotated lanes are registered because the RAM outputs cross the whole
  // macro array. A beat stays in read_addr until the second cycle after the
  // next read, so the AGU reads each beat one cycle before it issues it.
  always_ff @(posedge clk) begin
    if (!rst_n) read_taken <= 1'b0;
    else read_taken <= read_en;
  end

  always_ff @(posedge clk) begin
    if (read_taken) read_addr <= read_rotated;
  end

endmodule
