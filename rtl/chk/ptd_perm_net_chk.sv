// =============================================================================
// ptd_perm_net_chk.sv : sub-bank exclusivity, QPP conflicts and beat FIFO
// =============================================================================

module ptd_perm_net_chk
  import ptd_pkg::*;
#(
    parameter int unsigned SUBBANK_W  = 4,
    parameter int unsigned FIFO_DEPTH = 4,
    parameter int unsigned FIFO_PTR_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic geom_table,
    input logic job_switch,
    input logic flush,
    input logic addr_valid,

    // read issue
    input logic                            addr_accept,
    input logic [LANES-1:0]                addr_lane_en,
    input logic                            cur_valid,
    input logic                            cur_first,
    input logic                            cur_done,
    input logic [LANES-1:0]                cur_pending,
    input logic [LANES-1:0]                cur_lane_en,
    input logic [LANES-1:0][SUBBANK_W-1:0] cur_subbank,
    input logic [LANES-1:0]                rd_grant,

    // beat FIFO
    input logic                               fifo_push,
    input logic                               fifo_pop,
    input logic       [FIFO_PTR_W:0]          fifo_count,
    input logic                               ext_rd_valid,
    input logic                               ext_rd_ready,
    input logic       [   LANES-1:0][K_W-1:0] ext_rd_addr,
    input ext_entry_t [   LANES-1:0]          ext_rd_entry,

    // writes
    input logic                                   wr_accept,
    input logic [       LANES-1:0]                wr_valid,
    input logic                                   wcur_first,
    input logic [       LANES-1:0]                wcur_pending,
    input logic [       LANES-1:0][SUBBANK_W-1:0] wcur_subbank,
    input logic [       LANES-1:0]                wr_grant,
    input logic [       LANES-1:0]                wr_blocked,
    input logic                                   wr_ready,
    input logic [EXT_SUBBANKS-1:0]                bank_wr_en,
    input logic                                   wr_idle,
    input logic                                   wr_busy
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  function automatic logic collides(input logic [LANES-1:0] grant,
                                    input logic [LANES-1:0][SUBBANK_W-1:0] subbank);
    for (int lane = 0; lane < LANES; lane++) begin
      for (int other = 0; other < lane; other++) begin
        if (grant[lane] && grant[other] && subbank[lane] == subbank[other]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // One access per sub-bank port
  // ===========================================================================
  a_rd_exclusive :
  assert property (!collides(rd_grant, cur_subbank))
  else $error("FAIL: two reads granted to one sub-bank");

  a_wr_exclusive :
  assert property (!collides(wr_grant, wcur_subbank))
  else $error("FAIL: two writes granted to one sub-bank");

  // ===========================================================================
  // QPP beats never conflict
  // ===========================================================================
  a_qpp_read_free :
  assert property (cur_first && !geom_table |-> rd_grant == cur_pending)
  else $error("FAIL: bank conflict on a QPP read beat");

  a_qpp_write_free :
  assert property (wcur_first && !geom_table |-> wr_grant == wcur_pending)
  else $error("FAIL: bank conflict on a QPP write beat");

  // ===========================================================================
  // Every read lane served once per beat
  // ===========================================================================
  logic [LANES-1:0] served;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      served <= '0;
    end else if (addr_accept) begin
      served <= '0;
    end else begin
      served <= served | rd_grant;
    end
  end

  a_rd_once :
  assert property (cur_valid |-> (served & rd_grant) == '0)
  else $error("FAIL: read lane served twice in one beat");

  a_rd_complete :
  assert property (cur_done |-> (served | rd_grant) == cur_lane_en)
  else $error("FAIL: beat completed with lanes unserved");

  a_rd_enable :
  assert property (addr_accept |-> addr_lane_en != '0)
  else $error("FAIL: address beat with no lane enabled");

  // ===========================================================================
  // Every accepted write lands once
  // ===========================================================================
  int unsigned writes_accepted;
  int unsigned writes_landed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_accepted <= 0;
      writes_landed   <= 0;
    end else begin
      if (wr_accept) writes_accepted <= writes_accepted + $countones(wr_valid);
      writes_landed <= writes_landed + $countones(bank_wr_en);
    end
  end

  a_wr_balance :
  assert property (writes_accepted - writes_landed == $countones(wcur_pending))
  else
    $error(
        "FAIL: accepted writes %0d, landed %0d, queued %0d",
        writes_accepted,
        writes_landed,
        $countones(
            wcur_pending
        )
    );

  a_wr_ready :
  assert property (wr_ready == ((wcur_pending & wr_blocked) == '0))
  else $error("FAIL: write ready does not match the queued conflicts");

  a_wr_grant_land :
  assert property ($countones(wr_grant) == $countones(bank_wr_en))
  else $error("FAIL: granted writes do not match sub-bank writes");

  a_idle :
  assert property (wr_idle |-> wcur_pending == '0)
  else $error("FAIL: idle with writes still queued");

  // The soft-output merge stage is left out of idle, so it must drain within
  // the cycle after
  a_idle_merge :
  assert property (wr_idle |=> !wr_busy)
  else $error("FAIL: soft-output merge still busy a cycle after idle");

  // ===========================================================================
  // Beat FIFO
  // ===========================================================================
  a_fifo_overflow :
  assert property (fifo_push |-> fifo_count < (FIFO_PTR_W + 1)'(FIFO_DEPTH))
  else $error("FAIL: beat FIFO overflow");

  a_fifo_underflow :
  assert property (fifo_pop |-> fifo_count != '0)
  else $error("FAIL: beat FIFO underflow");

  a_ext_rd_hold :
  assert property (ext_rd_valid && !ext_rd_ready && !flush |=> ext_rd_valid && $stable(
      ext_rd_addr
  ) && $stable(
      ext_rd_entry
  ))
  else $error("FAIL: ext_rd beat changed before it was taken");

  // ===========================================================================
  // Geometry hand-over
  // ===========================================================================
  a_switch_idle :
  assert property (job_switch |-> !addr_valid)
  else $error("FAIL: job_switch while address beats are in flight");

endmodule

bind ptd_perm_net ptd_perm_net_chk #(
    .SUBBANK_W (SUBBANK_W),
    .FIFO_DEPTH(FIFO_DEPTH),
    .FIFO_PTR_W(FIFO_PTR_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .geom_table  (geom_table),
    .job_switch  (half.job_switch),
    .flush       (flush),
    .addr_valid  (addr.valid),
    .addr_accept (addr_accept),
    .addr_lane_en(addr.lane_en),
    .cur_valid   (cur_valid),
    .cur_first   (cur_first),
    .cur_done    (cur_done),
    .cur_pending (cur_pending),
    .cur_lane_en (cur_lane_en),
    .cur_subbank (cur_subbank),
    .rd_grant    (rd_grant),
    .fifo_push   (fifo_push),
    .fifo_pop    (fifo_pop),
    .fifo_count  (fifo_count),
    .ext_rd_valid(ext_rd.valid),
    .ext_rd_ready(ext_rd.ready),
    .ext_rd_addr (ext_rd.addr),
    .ext_rd_entry(ext_rd.entry),
    .wr_accept   (wr_accept),
    .wr_valid    (ext_wr.valid),
    .wcur_first  (wcur_first),
    .wcur_pending(wcur_pending),
    .wcur_subbank(wcur_subbank),
    .wr_grant    (wr_grant),
    .wr_blocked  (wr_blocked),
    .wr_ready    (ext_wr.ready),
    .bank_wr_en  (banks.wr_en),
    .wr_idle     (ext_wr.idle),
    .wr_busy     (banks.wr_busy)
);
