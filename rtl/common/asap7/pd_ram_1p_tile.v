module pd_ram_1p_tile #(
    parameter DEPTH = 2048,
    parameter WIDTH = 39
) (
    input  wire                     clk,
    input  wire                     ce,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

  generate
    if (DEPTH == 64 && WIDTH == 21) begin : g_64x21
      fakeram7_64x21 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 25) begin : g_64x25
      fakeram7_64x25 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 28) begin : g_64x28
      fakeram7_64x28 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64
      fakeram7_128x64 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32
      fakeram7_256x32 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 34) begin : g_256x34
      fakeram7_256x34 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 64 && WIDTH == 256) begin : g_64x256
      fakeram7_64x256 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 256 && WIDTH == 256) begin : g_256x256
      fakeram7_256x256 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else if (DEPTH == 2048 && WIDTH == 39) begin : g_2048x39
      fakeram7_2048x39 u_macro (
          .clk   (clk),
          .ce_in (ce),
          .we_in (we),
          .addr_in(addr),
          .wd_in (wdata),
          .rd_out(rdata)
      );
    end else begin : g_none
      // no fakeram7 of this size: stop elaboration
      pd_ram_1p_tile_size_not_available u_macro ();
    end
  endgenerate

endmodule
