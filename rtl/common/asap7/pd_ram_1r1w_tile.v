module pd_ram_1r1w_tile #(
    parameter DEPTH = 128,
    parameter WIDTH = 64
) (
    input  wire                     clk,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] waddr,
    input  wire [        WIDTH-1:0] wdata,
    input  wire                     re,
    input  wire [$clog2(DEPTH)-1:0] raddr,
    output wire [        WIDTH-1:0] rdata
);

  generate
    if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
      fakeregfile_32x46 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeregfile_128x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({WIDTH{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata)
      );
    end else begin : g_none
      // no fakeregfile of this size: stop elaboration
      pd_ram_1r1w_tile_size_not_available u_macro ();
    end
  endgenerate

endmodule
