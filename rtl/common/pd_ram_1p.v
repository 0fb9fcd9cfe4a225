module pd_ram_1p #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output reg  [        WIDTH-1:0] rdata
);

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] mem_rd_q;

  // array and its read register
  always @(posedge clk) begin
    if (en && we) begin
      mem_q[addr] <= wdata;
    end
    if (en && !we) begin
      mem_rd_q <= mem_q[addr];
    end
  end

  // output register
  always @(posedge clk) begin
    rdata <= mem_rd_q;
  end

endmodule
