module pd_fakeregfile_model #(
    parameter int    DEPTH = 32,
    parameter int    WIDTH = 46,
    parameter string NAME  = "fakeregfile"
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  initial pd_macro_census::add(NAME);

  // write under mask
  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // A read of the address written at the same edge returns the old word.
  // The output is undefined after a cycle without a read.
  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

  always @(posedge wclk) begin
    if (wen_in && $isunknown(waddr_in)) begin
      $error("%m: write with unknown address");
    end
  end

  always @(posedge rclk) begin
    if (ren_in && $isunknown(raddr_in)) begin
      $error("%m: read with unknown address");
    end
  end

endmodule

// one wrapper per platform macro, named and ported as in its LEF
`define PD_FAKEREGFILE(D, W, A) \
module fakeregfile_``D``x``W ( \
    input  logic              wclk, \
    input  logic              wen_in, \
    input  logic [   A-1:0] waddr_in, \
    input  logic [   W-1:0] wdata_in, \
    input  logic [   W-1:0] wmask_in, \
    input  logic              rclk, \
    input  logic              ren_in, \
    input  logic [   A-1:0] raddr_in, \
    output logic [   W-1:0] rdata_out \
); \
  pd_fakeregfile_model #( \
      .DEPTH(D), \
      .WIDTH(W), \
      .NAME (`"fakeregfile_``D``x``W`") \
  ) u_model ( \
      .wclk     (wclk), \
      .wen_in   (wen_in), \
      .waddr_in (waddr_in), \
      .wdata_in (wdata_in), \
      .wmask_in (wmask_in), \
      .rclk     (rclk), \
      .ren_in   (ren_in), \
      .raddr_in (raddr_in), \
      .rdata_out(rdata_out) \
  ); \
endmodule

`PD_FAKEREGFILE(32, 46, 5)
`PD_FAKEREGFILE(64, 64, 6)
`PD_FAKEREGFILE(128, 64, 7)
