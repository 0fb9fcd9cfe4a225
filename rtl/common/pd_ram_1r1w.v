module pd_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output reg  [        WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] mem_rd_q;

  always @(posedge clk) begin
    if (we) begin
      mem_q[waddr] <= wdata;
    end
    if (re) begin
      mem_rd_q <= mem_q[raddr];
    end
  end

  always @(posedge clk) begin
    rdata <= mem_rd_q;
  end

endmodule
