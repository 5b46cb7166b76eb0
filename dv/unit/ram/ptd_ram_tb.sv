// =============================================================================
// ptd_ram_tb.sv : macro-mapped RAM wrappers against behavioural ones
// =============================================================================

module ptd_ram_pair_check #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              ce;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ADDR_W-1:0] raddr;
  logic              re;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] wmask;
  logic [ WIDTH-1:0] sp_model;
  logic [ WIDTH-1:0] sp_macro;
  logic [ WIDTH-1:0] rw_model;
  logic [ WIDTH-1:0] rw_macro;
  logic [ WIDTH-1:0] written       [DEPTH];
  logic [ DEPTH-1:0] valid_row;
  logic              check_sp;
  logic              check_rw;
  logic [ADDR_W-1:0] check_sp_addr;
  logic [ADDR_W-1:0] check_rw_addr;

  ptd_ram_sp #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sp_model (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(sp_model)
  );

  ptd_ram_sp_asap7 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_sp_macro (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(sp_macro)
  );

  ptd_ram_1r1w_mask #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rw_model (
      .clk  (clk),
      .we   (ce && we),
      .waddr(addr),
      .wmask(wmask),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rw_model)
  );

  ptd_ram_1r1w_asap7 #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rw_macro (
      .clk  (clk),
      .we   (ce && we),
      .waddr(addr),
      .wmask(wmask),
      .wdata(wdata),
      .re   (re),
      .raddr(raddr),
      .rdata(rw_macro)
  );

  // Stimulus and checks
  initial begin
    errors    = 0;
    done      = 1'b0;
    valid_row = '0;
    ce        = 1'b0;
    we        = 1'b0;
    re        = 1'b0;
    check_sp  = 1'b0;
    check_rw  = 1'b0;
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk);
      if (check_sp && valid_row[check_sp_addr] && sp_macro !== written[check_sp_addr]) begin
        errors++;
        $display("FAIL sp %0dx%0d addr %0d: macro %h expected %h", DEPTH, WIDTH, check_sp_addr,
                 sp_macro, written[check_sp_addr]);
      end
      if (check_rw && valid_row[check_rw_addr] && rw_macro !== rw_model) begin
        errors++;
        $display("FAIL 1r1w %0dx%0d addr %0d: macro %h model %h", DEPTH, WIDTH, check_rw_addr,
                 rw_macro, rw_model);
      end
      if (check_sp && valid_row[check_sp_addr] && sp_model !== written[check_sp_addr]) begin
        errors++;
        $display("FAIL sp model %0dx%0d addr %0d", DEPTH, WIDTH, check_sp_addr);
      end
      ce    = ($urandom_range(0, 3) != 0) || (op < DEPTH);
      we    = ($urandom_range(0, 1) != 0) || (op < DEPTH);
      addr  = (op < DEPTH) ? ADDR_W'(op) : ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      re    = ($urandom_range(0, 1) != 0);
      // Verible puts each word of the list on a line of its own
      // verilog_format: off
      wdata = WIDTH'({$urandom(), $urandom(), $urandom(), $urandom(),
                      $urandom(), $urandom(), $urandom(), $urandom()});
      // verilog_format: on
      // Rows are filled whole first, then written through random masks
      wmask = (op < DEPTH) ? '1 : WIDTH'({$urandom(), $urandom(), $urandom(), $urandom(),
                                          $urandom(), $urandom(), $urandom(), $urandom()});
      check_sp      = ce && !we;
      check_sp_addr = addr;
      check_rw      = re && !(ce && we && addr == raddr);
      check_rw_addr = raddr;
      @(posedge clk);
      #1;
      if (ce && we) begin
        written[addr]   = wdata;
        valid_row[addr] = 1'b1;
      end
    end
    done = 1'b1;
  end

endmodule

module ptd_ram_tb;

  logic clk = 1'b0;
  logic [5:0] done;
  int errors[6];

  always #5 clk = ~clk;

  ptd_ram_pair_check #(
      .WIDTH(256),
      .DEPTH(72)
  ) u_ch (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );
  ptd_ram_pair_check #(
      .WIDTH(14),
      .DEPTH(384)
  ) u_ext (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );
  ptd_ram_pair_check #(
      .WIDTH(256),
      .DEPTH(256)
  ) u_buf (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );
  ptd_ram_pair_check #(
      .WIDTH(80),
      .DEPTH(24)
  ) u_bnd (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );
  ptd_ram_pair_check #(
      .WIDTH(13),
      .DEPTH(40)
  ) u_small (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );
  ptd_ram_pair_check #(
      .WIDTH(32),
      .DEPTH(32)
  ) u_hd (
      .clk(clk),
      .done(done[5]),
      .errors(errors[5])
  );

  initial begin
    int total;
    do @(posedge clk); while (done != 6'b111111);
    total = errors[0] + errors[1] + errors[2] + errors[3] + errors[4] + errors[5];
    if (total == 0) begin
      $display("PASS ram");
    end else begin
      $display("FAIL ram: %0d mismatches", total);
      $fatal(1);
    end
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL ram: watchdog");
    $fatal(1);
  end

endmodule
