// plain Verilog views of the platform RAM macros for Icarus
// The read port output goes unknown after a cycle without a read, as in the
// testbench models, so a wrapper that relies on it holding shows up as X.

module pd_gate_ram1p #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 21,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= {WIDTH{1'bx}};
    end
  end
endmodule

module pd_gate_ram1r1w #(
    parameter DEPTH  = 32,
    parameter WIDTH  = 46,
    parameter ADDR_W = 5
) (
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in,
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out
);

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  always @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {WIDTH{1'bx}};
    end
  end
endmodule

`define PD_GATE_RAM1P(D, W, A) \
module fakeram7_``D``x``W ( \
    input  wire         clk, \
    input  wire         ce_in, \
    input  wire         we_in, \
    input  wire [A-1:0] addr_in, \
    input  wire [W-1:0] wd_in, \
    output wire [W-1:0] rd_out \
); \
  pd_gate_ram1p #( \
      .DEPTH (D), \
      .WIDTH (W), \
      .ADDR_W(A) \
  ) u_ram ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`define PD_GATE_RAM1R1W(D, W, A) \
module fakeregfile_``D``x``W ( \
    input  wire         wclk, \
    input  wire         wen_in, \
    input  wire [A-1:0] waddr_in, \
    input  wire [W-1:0] wdata_in, \
    input  wire [W-1:0] wmask_in, \
    input  wire         rclk, \
    input  wire         ren_in, \
    input  wire [A-1:0] raddr_in, \
    output wire [W-1:0] rdata_out \
); \
  pd_gate_ram1r1w #( \
      .DEPTH (D), \
      .WIDTH (W), \
      .ADDR_W(A) \
  ) u_ram ( \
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

`PD_GATE_RAM1R1W(32, 46, 5)
`PD_GATE_RAM1R1W(64, 64, 6)
`PD_GATE_RAM1R1W(128, 64, 7)

`PD_GATE_RAM1P(64, 21, 6)
`PD_GATE_RAM1P(64, 25, 6)
`PD_GATE_RAM1P(64, 28, 6)
`PD_GATE_RAM1P(128, 64, 7)
`PD_GATE_RAM1P(256, 32, 8)
`PD_GATE_RAM1P(256, 34, 8)
`PD_GATE_RAM1P(64, 256, 6)
`PD_GATE_RAM1P(256, 256, 8)
`PD_GATE_RAM1P(2048, 39, 11)
