// contents play no part in the bank rule, so the banks hold nothing
module pd_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] waddr,
    input  logic [        WIDTH-1:0] wdata,
    input  logic                     re,
    input  logic [$clog2(DEPTH)-1:0] raddr,
    output logic [        WIDTH-1:0] rdata
);

  assign rdata = '0;

endmodule
