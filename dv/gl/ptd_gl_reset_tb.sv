// =============================================================================
// ptd_gl_reset_tb.sv : netlist reset from unknown state
// =============================================================================

module ptd_gl_reset_tb;
  import ptd_top_bus_pkg::*;

  localparam int unsigned RESET_CYCLES = 16;
  localparam int unsigned CHECK_CYCLES = 64;

  logic      clk;
  logic      rst_n;
  axil_req_t s_axil_req;
  axil_rsp_t s_axil_rsp;
  axi_req_t  m_axi_req;
  axi_rsp_t  m_axi_rsp;
  wire       irq;

  ptd_top_shell u_shell (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_axil_req(s_axil_req),
      .s_axil_rsp(s_axil_rsp),
      .m_axi_req (m_axi_req),
      .m_axi_rsp (m_axi_rsp),
      .irq       (irq)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  wire [10:0] control;

  assign control = {
    s_axil_rsp.awready,
    s_axil_rsp.wready,
    s_axil_rsp.bvalid,
    s_axil_rsp.arready,
    s_axil_rsp.rvalid,
    m_axi_req.awvalid,
    m_axi_req.wvalid,
    m_axi_req.bready,
    m_axi_req.arvalid,
    m_axi_req.rready,
    irq
  };

  function automatic string control_name(int index);
    case (index)
      10:      return "s_axil_awready";
      9:       return "s_axil_wready";
      8:       return "s_axil_bvalid";
      7:       return "s_axil_arready";
      6:       return "s_axil_rvalid";
      5:       return "m_axi_awvalid";
      4:       return "m_axi_wvalid";
      3:       return "m_axi_bready";
      2:       return "m_axi_arvalid";
      1:       return "m_axi_rready";
      default: return "irq";
    endcase
  endfunction

  // Each output is reported the first time it is unknown, and the check
  // goes on to the last cycle so that every such output is listed
  logic [10:0] unknown_seen = '0;

  task automatic check_known(input string when);
    for (int index = 0; index < 11; index++) begin
      if (control[index] !== 1'b0 && control[index] !== 1'b1 && !unknown_seen[index]) begin
        unknown_seen[index] = 1'b1;
        $display("FAIL gl_reset: %s unknown %s", control_name(index), when);
      end
    end
  endtask

  // ===========================================================================
  // Sequence
  // ===========================================================================
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // Every request input is idle and every response input ready, so a known
  // output can only come from the reset of the state behind it
  initial begin
    rst_n             = 1'b0;
    s_axil_req        = '0;
    s_axil_req.bready = 1'b1;
    s_axil_req.rready = 1'b1;
    m_axi_rsp         = '0;
    m_axi_rsp.awready = 1'b1;
    m_axi_rsp.wready  = 1'b1;
    m_axi_rsp.arready = 1'b1;

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) check_known("at the end of reset");
    rst_n = 1'b1;

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk) check_known($sformatf("in cycle %0d after reset", cycle));
    end
    if (unknown_seen == '0) begin
      $display("PASS gl_reset");
    end else begin
      $display("FAIL gl_reset: %0d control outputs unknown", $countones(unknown_seen));
    end
    $finish;
  end

endmodule
