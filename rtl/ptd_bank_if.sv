// =============================================================================
// ptd_bank_if.sv : extrinsic sub-bank ports and active geometry
// =============================================================================

// Sub-bank i is bank i/2 and holds the addresses of parity i mod 2. Read data
// follows one cycle after rd_en. Bank b holds the address pairs from
// bank_start[b] up to bank_start[b+1] - 1 (K/2 - 1 for bank 7), row r being
// pair bank_start[b] + r. wr_pair repeats the pair of each write so the output
// sets need no second map.
interface ptd_bank_if;
  import ptd_pkg::*;

  localparam int unsigned PAIR_W = K_W - 1;

  // reads
  logic       [EXT_SUBBANKS-1:0]                rd_en;
  logic       [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] rd_row;
  ext_entry_t [EXT_SUBBANKS-1:0]                rd_entry;

  // writes
  logic       [EXT_SUBBANKS-1:0]                wr_en;
  logic       [EXT_SUBBANKS-1:0][EXT_ROW_W-1:0] wr_row;
  logic       [EXT_SUBBANKS-1:0][   PAIR_W-1:0] wr_pair;
  ext_entry_t [EXT_SUBBANKS-1:0]                wr_entry;
  logic       [EXT_SUBBANKS-1:0][   SOFT_W-1:0] wr_soft;
  logic                                         wr_set;
  logic                                         wr_busy;

  // geometry of the active job
  k_t                                           k;
  logic       [   EXT_BANKS-1:0][   PAIR_W-1:0] bank_start;

  modport perm(
      output rd_en,
      output rd_row,
      input rd_entry,
      output wr_en,
      output wr_row,
      output wr_pair,
      output wr_entry,
      output wr_soft,
      output wr_set,
      input wr_busy,
      output k,
      output bank_start
  );
  modport store(
      input rd_en,
      input rd_row,
      output rd_entry,
      input wr_en,
      input wr_row,
      input wr_pair,
      input wr_entry,
      input wr_soft,
      input wr_set,
      output wr_busy,
      input k,
      input bank_start
  );

  // Layout pieces of the store
  modport banks(
      input rd_en,
      input rd_row,
      output rd_entry,
      input wr_en,
      input wr_row,
      input wr_entry
  );
  modport sets(
      input wr_en,
      input wr_pair,
      input wr_entry,
      input wr_soft,
      input wr_set,
      output wr_busy,
      input k,
      input bank_start
  );
endinterface
