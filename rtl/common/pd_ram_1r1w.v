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

  localparam ADDR_W = $clog2(DEPTH);
`ifdef PD_ASAP7_MACROS
  localparam USE_MACRO = (DEPTH * WIDTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  // fakeregfile macros: 32x46, 64x64, 128x64
  localparam KINDS = 3;
  localparam MAX_ROWS = 4;

  function integer tile_depth;
    input integer kind;
    case (kind)
      0: tile_depth = 32;
      1: tile_depth = 64;
      default: tile_depth = 128;
    endcase
  endfunction

  function integer tile_width;
    input integer kind;
    tile_width = (kind == 0) ? 46 : 64;
  endfunction

  // outline plus a 2 um halo on each side, in units of 0.01 um2
  function integer tile_area;
    input integer kind;
    case (kind)
      0: tile_area = 21008;
      1: tile_area = 39680;
      default: tile_area = 46624;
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

      wire [FULL_ADDR_W-1:0] full_waddr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, waddr};
      wire [FULL_ADDR_W-1:0] full_raddr = {{(FULL_ADDR_W - ADDR_W) {1'b0}}, raddr};
      wire [ROW_W-1:0] write_row = full_waddr[FULL_ADDR_W-1:TILE_ADDR_W];
      wire [ROW_W-1:0] read_row = full_raddr[FULL_ADDR_W-1:TILE_ADDR_W];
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
          pd_ram_1r1w_tile #(
              .DEPTH(TILE_DEPTH),
              .WIDTH(TILE_WIDTH)
          ) u_tile (
              .clk  (clk),
              .we   (we && (write_row == ROW_ID)),
              .waddr(full_waddr[TILE_ADDR_W-1:0]),
              .wdata(line_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .re   (re && (read_row == ROW_ID)),
              .raddr(full_raddr[TILE_ADDR_W-1:0]),
              .rdata(tile_rdata[(r*COLS+c)*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end

      // The macro output is undefined after an idle cycle, so the output
      // register loads only in the cycle after a read.
      always @(posedge clk) begin
        read_q <= re;
        if (re) begin
          read_row_q <= read_row;
        end
      end

      assign array_rdata = tile_rdata[read_row_q*LINE_W+:WIDTH];
      assign array_rvld  = read_q;
    end else begin : g_flop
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
