// =============================================================================
// fakeregfile_32x46.v : simulation model of the fakeregfile_32x46 macro
// =============================================================================

module fakeregfile_32x46 (
    input  wire           wclk,
    input  wire           rclk,
    input  wire           wen_in,
    input  wire [4:0]     waddr_in,
    input  wire [45:0]   wdata_in,
    input  wire [45:0]   wmask_in,
    input  wire           ren_in,
    input  wire [4:0]     raddr_in,
    output reg  [45:0]   rdata_out
);

  reg [45:0] mem[0:31];
  integer i;

  always @(posedge wclk) begin
    if (wen_in) begin
      for (i = 0; i < 46; i = i + 1) begin
        if (wmask_in[i]) mem[waddr_in][i] <= wdata_in[i];
      end
    end
  end

  always @(posedge rclk) begin
    if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
