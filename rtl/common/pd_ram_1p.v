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

  localparam ADDR_W = $clog2(DEPTH);
`ifdef PD_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  // fakeram7 macros: 64x21, 64x25, 64x28, 128x64, 256x32, 256x34, 64x256, 256x256, 2048x39
  localparam KINDS = 9;
  localparam MAX_ROWS = 4;

  function integer tile_depth;
    input integer kind;
    case (kind)
      3: tile_depth = 128;
      4, 5, 7: tile_depth = 256;
      8: tile_depth = 2048;
      default: tile_depth = 64;
    endcase
  endfunction

  function integer tile_width;
    input integer kind;
    case (kind)
      0: tile_width = 21;
      1: tile_width = 25;
      2: tile_width = 28;
      3: tile_width = 64;
      4: tile_width = 32;
      5: tile_width = 34;
      8: tile_width = 39;
      default: tile_width = 256;
    endcase
  endfunction

  // outline plus a 2 um halo on each side, in units of 0.01 um2
  function integer tile_area;
    input integer kind;
    case (kind)
      0: tile_area = 14440;
      1: tile_area = 17100;
      2: tile_area = 18600;
      3: tile_area = 52992;
      4: tile_area = 57040;
      5: tile_area = 59340;
      6: tile_area = 189484;
      7: tile_area = 328240;
      default: tile_area = 414558;
    endcase
  endfunction

  // Pick the smallest tiling. More than MAX_ROWS rows is penalized so the
  // read mux in front of the output register stays within four to one.
  function integer best_kind;
    input integer depth;
    input integer width;
    integer kind;
    integer rows;
    integer cost;
    integer best_cost;
    begin
      best_kind = 0;
      best_cost = 0;
      for (kind = 0; kind < KINDS; kind = kind + 1) begin
        rows = (depth + tile_depth(kind) - 1) / tile_depth(kind);
        cost = rows * ((width + tile_width(kind) - 1) / tile_width(kind)) * tile_area(kind);
        if (rows > MAX_ROWS) begin
          cost = cost + (1 << 30);
        end
        if (kind == 0 || cost < best_cost) begin
          best_kind = kind;
          best_cost = cost;
        end
      end
    end
  endfunction

  wire [WIDTH-1:0] array_rdata;
  wire             array_rvld;

  generate
    if (USE_MACRO) begin : g_macro
      localparam KIND = best_kind(DEPTH, WIDTH);
      localparam TILE_DEPTH = tile_depth(KIND);
      localparam TILE_WIDTH = tile_width(KIND);
      localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
      localparam ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
      localparam COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
      localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
      localparam FULL_ADDR_W = TILE_ADDR_W + ROW_W;
      localparam LINE_W = COLS * TILE_WIDTH;

      wire [FULL_ADDR_W-1:0] full_addr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, addr};
      wire [ROW_W-1:0] row = full_addr[FULL_ADDR_W-1:TILE_ADDR_W];
      wire [LINE_W-1:0] line_wdata = {{(LINE_W - WIDTH) {1'b0}}, wdata};
      // pad columns of the last tile are written as zero and never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ROWS*LINE_W-1:0] tile_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      reg read_q;
      reg [ROW_W-1:0] read_row_q;

      genvar r;
      genvar c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        localparam [ROW_W-1:0] ROW_ID = r;

        for (c = 0; c < COLS; c = c + 1) begin : g_col
          pd_ram_1p_tile #(
              .DEPTH(TILE_DEPTH),
              .WIDTH(TILE_WIDTH)
          ) u_tile (
              .clk  (clk),
              .ce   (en && (row == ROW_ID)),
              .we   (we),
              .addr (full_addr[TILE_ADDR_W-1:0]),
              .wdata(line_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .rdata(tile_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // The macro output is undefined after a write or an idle cycle, so
      // the output register loads only in the cycle after a read.
      always @(posedge clk) begin
        read_q <= en && !we;
        if (en) begin
          read_row_q <= row;
        end
      end

      assign array_rdata = tile_rdata[read_row_q*LINE_W+:WIDTH];
      assign array_rvld  = read_q;
    end else begin : g_flop
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] mem_rd_q;

      always @(posedge clk) begin
        if (en && we) begin
          mem_q[addr] <= wdata;
        end
        if (en && !we) begin
          mem_rd_q <= mem_q[addr];
        end
      end

      assign array_rdata = mem_rd_q;
      assign array_rvld  = 1'b1;
    end
  endgenerate

  // output register
  always @(posedge clk) begin
    if (array_rvld) begin
      rdata <= array_rdata;
    end
  end

endmodule
