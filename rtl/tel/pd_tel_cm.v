module pd_tel_cm (
    input wire clk,
    input wire rst_n,

    // requests leaving the filter on this channel
    input wire        iss_vld,
    input wire [69:0] iss_desc,

    // clear or halving of every counter, one pulse
    input  wire walk_start,
    input  wire walk_halve,
    output wire busy,

    input wire [15:0] thresh,

    // estimate query
    input  wire        qry_vld,
    input  wire [24:0] qry_page,
    output reg         qry_done,
    output reg  [15:0] qry_est,

    // hot-page list
    output wire [4-1:0] hot_vld,
    output wire [4*25-1:0] hot_page,
    output wire [4*16-1:0] hot_est
);

  // shared sizes and encodings, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ROWS = 4;
  localparam COUNTERS = 1024;
  localparam IDX_W = 10;
  localparam PAGE_W = 25;
  localparam PAGE_LSB = PD_LD_CLINE_LSB + 6;
  localparam CNT_W = 16;
  localparam WORD_W = CNT_W + 1;
  localparam PHASE = CNT_W;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // operation kinds in the pipeline
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_NONE = 2'd0;
  localparam [KIND_W-1:0] KIND_UPD = 2'd1;
  localparam [KIND_W-1:0] KIND_QRY = 2'd2;
  localparam [KIND_W-1:0] KIND_WALK = 2'd3;

  // hash constants, bit j of the page at [j*IDX_W +: IDX_W]
  localparam [PAGE_W*IDX_W-1:0] HASH_ROW0 = {
    10'h271,
    10'h0a0,
    10'h3eb,
    10'h2c7,
    10'h146,
    10'h018,
    10'h375,
    10'h380,
    10'h369,
    10'h13c,
    10'h20e,
    10'h0cb,
    10'h385,
    10'h12b,
    10'h3fa,
    10'h310,
    10'h27a,
    10'h25b,
    10'h21c,
    10'h0f9,
    10'h0ff,
    10'h3fb,
    10'h1ea,
    10'h3b9,
    10'h2a6
  };
  localparam [PAGE_W*IDX_W-1:0] HASH_ROW1 = {
    10'h1e8,
    10'h0d8,
    10'h081,
    10'h069,
    10'h29d,
    10'h116,
    10'h2af,
    10'h1d4,
    10'h233,
    10'h0b5,
    10'h0d2,
    10'h118,
    10'h11d,
    10'h08f,
    10'h2f6,
    10'h04e,
    10'h0ab,
    10'h2d8,
    10'h3b7,
    10'h2ae,
    10'h277,
    10'h095,
    10'h165,
    10'h309,
    10'h221
  };
  localparam [PAGE_W*IDX_W-1:0] HASH_ROW2 = {
    10'h0f5,
    10'h12a,
    10'h146,
    10'h112,
    10'h151,
    10'h1ce,
    10'h371,
    10'h361,
    10'h2f6,
    10'h0ed,
    10'h037,
    10'h296,
    10'h19a,
    10'h26d,
    10'h091,
    10'h323,
    10'h3cd,
    10'h1ca,
    10'h104,
    10'h139,
    10'h313,
    10'h156,
    10'h390,
    10'h031,
    10'h250
  };
  localparam [PAGE_W*IDX_W-1:0] HASH_ROW3 = {
    10'h149,
    10'h019,
    10'h225,
    10'h0b8,
    10'h3a1,
    10'h32b,
    10'h2bb,
    10'h1ea,
    10'h2c8,
    10'h2f4,
    10'h29a,
    10'h10a,
    10'h243,
    10'h2df,
    10'h1d8,
    10'h3ec,
    10'h03b,
    10'h066,
    10'h139,
    10'h209,
    10'h34b,
    10'h075,
    10'h187,
    10'h08a,
    10'h3c6
  };
  localparam [ROWS*PAGE_W*IDX_W-1:0] HASH_Q = {HASH_ROW3, HASH_ROW2, HASH_ROW1, HASH_ROW0};

  function [IDX_W-1:0] hash;
    input integer row;
    input [PAGE_W-1:0] page;
    integer j;
    begin
      hash = {IDX_W{1'b0}};
      for (j = 0; j < PAGE_W; j = j + 1) begin
        if (page[j]) begin
          hash = hash ^ HASH_Q[(row*PAGE_W+j)*IDX_W+:IDX_W];
        end
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // only the source and the page of the descriptor are counted
  wire [PD_LD_W-1:0] unused_desc = iss_desc;
  /* verilator lint_on UNUSEDSIGNAL */

  // input register, host requests only
  reg                upd_s1;
  reg  [ PAGE_W-1:0] upd_page_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s1 <= 1'b0;
    end else begin
      upd_s1 <= iss_vld && (iss_desc[PD_LD_SRC_LSB+:PD_SRC_W] < PD_SRC_BG);
    end
  end

  always @(posedge clk) begin
    upd_page_s1 <= iss_desc[PAGE_LSB+:PAGE_W];
  end

  // walk and query state
  reg walk_q;
  reg init_q;
  reg halve_q;
  reg phase_q;
  reg [IDX_W:0] ptr_q;
  reg qry_pend_q;
  reg [PAGE_W-1:0] qry_page_q;

  // slot of this cycle: request, then query, then walk
  // A query during the clear after reset reads zero, because every word
  // counts as stale until that clear ends.
  wire qry_go = !upd_s1 && qry_pend_q;
  wire walk_go = !upd_s1 && !qry_go && walk_q && !ptr_q[IDX_W];
  wire [KIND_W-1:0] kind_s1 = upd_s1 ? KIND_UPD : (qry_go ? KIND_QRY : (walk_go ? KIND_WALK :
      KIND_NONE));
  wire [PAGE_W-1:0] page_s1 = upd_s1 ? upd_page_s1 : qry_page_q;

  wire [ROWS*IDX_W-1:0] idx_s1;

  // pipeline registers
  reg [KIND_W-1:0] kind_s2;
  reg [KIND_W-1:0] kind_s3;
  reg [KIND_W-1:0] kind_s4;
  reg [ROWS*IDX_W-1:0] idx_s2;
  reg [ROWS*IDX_W-1:0] idx_s3;
  reg [PAGE_W-1:0] page_s2;
  reg [PAGE_W-1:0] page_s3;
  reg [PAGE_W-1:0] page_s4;
  reg [ROWS-1:0] near_s3;
  reg [ROWS-1:0] far_s3;
  reg [ROWS*CNT_W-1:0] val_s4;

  // writes a read of s1 misses, s3 now (near) and the one before (far)
  reg wr1_vld_q;
  reg [ROWS*IDX_W-1:0] wr1_idx_q;
  reg [ROWS*WORD_W-1:0] wr1_word_q;
  reg [ROWS*WORD_W-1:0] wr2_word_q;

  wire s3_writes = (kind_s3 == KIND_UPD) || (kind_s3 == KIND_WALK);
  wire walk_in_flight = (kind_s2 == KIND_WALK) || (kind_s3 == KIND_WALK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_s2   <= KIND_NONE;
      kind_s3   <= KIND_NONE;
      kind_s4   <= KIND_NONE;
      wr1_vld_q <= 1'b0;
    end else begin
      kind_s2   <= kind_s1;
      kind_s3   <= kind_s2;
      kind_s4   <= kind_s3;
      wr1_vld_q <= s3_writes;
    end
  end

  // counter rows
  wire [ROWS*WORD_W-1:0] wdata_s3;

  genvar g;
  generate
    for (g = 0; g < ROWS; g = g + 1) begin : g_row
      wire [WORD_W-1:0] ram_rdata;
      wire [WORD_W-1:0] word_s3;
      reg  [ CNT_W-1:0] val_s3;
      reg  [ CNT_W-1:0] count_s3;

      assign idx_s1[g*IDX_W+:IDX_W] = walk_go ? ptr_q[IDX_W-1:0] : hash(g, page_s1);

      wire near_s2 = s3_writes && (idx_s3[g*IDX_W+:IDX_W] == idx_s2[g*IDX_W+:IDX_W]);
      wire far_s2 = wr1_vld_q && (wr1_idx_q[g*IDX_W+:IDX_W] == idx_s2[g*IDX_W+:IDX_W]);

      always @(posedge clk) begin
        near_s3[g] <= near_s2;
        far_s3[g]  <= far_s2;
      end

      pd_ram_1r1w #(
          .DEPTH(COUNTERS),
          .WIDTH(WORD_W)
      ) u_row_ram (
          .clk  (clk),
          .we   (s3_writes),
          .waddr(idx_s3[g*IDX_W+:IDX_W]),
          .wdata(wdata_s3[g*WORD_W+:WORD_W]),
          .re   (kind_s1 != KIND_NONE),
          .raddr(idx_s1[g*IDX_W+:IDX_W]),
          .rdata(ram_rdata)
      );

      // newest word, pending operation, increment
      assign word_s3 = near_s3[g] ? wr1_word_q[g*WORD_W+:WORD_W] :
          (far_s3[g] ? wr2_word_q[g*WORD_W+:WORD_W] : ram_rdata);

      always @(*) begin
        val_s3 = word_s3[CNT_W-1:0];
        if (init_q || (word_s3[PHASE] != phase_q)) begin
          val_s3 = (halve_q && !init_q) ? (val_s3 >> 1) : {CNT_W{1'b0}};
        end
        count_s3 = val_s3;
        if ((kind_s3 == KIND_UPD) && (val_s3 != CNT_MAX)) begin
          count_s3 = val_s3 + 1'b1;
        end
      end

      assign wdata_s3[g*WORD_W+:WORD_W] = {phase_q, count_s3};

      // estimate input: the new counter of a request, the current one of a query
      always @(posedge clk) begin
        val_s4[g*CNT_W+:CNT_W] <= (kind_s3 == KIND_UPD) ? count_s3 : val_s3;
      end
    end
  endgenerate

  always @(posedge clk) begin
    idx_s2     <= idx_s1;
    idx_s3     <= idx_s2;
    page_s2    <= page_s1;
    page_s3    <= page_s2;
    page_s4    <= page_s3;
    wr1_idx_q  <= idx_s3;
    wr1_word_q <= wdata_s3;
    wr2_word_q <= wr1_word_q;
  end

  wire [ CNT_W-1:0] val0 = val_s4[0*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] val1 = val_s4[1*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] val2 = val_s4[2*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] val3 = val_s4[3*CNT_W+:CNT_W];
  wire [ CNT_W-1:0] low_min = (val1 < val0) ? val1 : val0;
  wire [ CNT_W-1:0] high_min = (val3 < val2) ? val3 : val2;
  wire [ CNT_W-1:0] est_s4 = (high_min < low_min) ? high_min : low_min;

  // hot-page candidate
  reg               cand_vld_s5;
  reg  [PAGE_W-1:0] cand_page_s5;
  reg  [ CNT_W-1:0] cand_est_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_vld_s5 <= 1'b0;
      qry_done    <= 1'b0;
    end else begin
      cand_vld_s5 <= (kind_s4 == KIND_UPD) && (thresh != {CNT_W{1'b0}}) && (est_s4 >= thresh);
      qry_done    <= (kind_s4 == KIND_QRY);
    end
  end

  always @(posedge clk) begin
    cand_page_s5 <= page_s4;
    cand_est_s5  <= est_s4;
    if (kind_s4 == KIND_QRY) begin
      qry_est <= est_s4;
    end
  end

  // the list takes the operation when the last request before it reaches s5
  reg op_s4;
  reg op_s5;
  reg op_halve_s4;
  reg op_halve_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s4       <= 1'b0;
      op_s5       <= 1'b0;
      op_halve_s4 <= 1'b0;
      op_halve_s5 <= 1'b0;
    end else begin
      op_s4       <= walk_start;
      op_s5       <= op_s4;
      op_halve_s4 <= walk_halve;
      op_halve_s5 <= op_halve_s4;
    end
  end

  pd_tel_hot u_hot (
      .clk      (clk),
      .rst_n    (rst_n),
      .cand_vld (cand_vld_s5),
      .cand_page(cand_page_s5),
      .cand_est (cand_est_s5),
      .op_vld   (op_s5),
      .op_halve (op_halve_s5),
      .hot_vld  (hot_vld),
      .hot_page (hot_page),
      .hot_est  (hot_est)
  );

  // walk: a clear of every word after reset, then one per start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q  <= 1'b1;
      init_q  <= 1'b1;
      halve_q <= 1'b0;
      phase_q <= 1'b0;
      ptr_q   <= {(IDX_W + 1) {1'b0}};
    end else if (walk_start) begin
      walk_q  <= 1'b1;
      halve_q <= walk_halve;
      phase_q <= !phase_q;
      ptr_q   <= {(IDX_W + 1) {1'b0}};
    end else if (walk_go) begin
      ptr_q <= ptr_q + 1'b1;
    end else if (walk_q && ptr_q[IDX_W] && !walk_in_flight) begin
      walk_q <= 1'b0;
      init_q <= 1'b0;
    end
  end

  assign busy = walk_q;

  // one query at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qry_pend_q <= 1'b0;
    end else if (qry_vld) begin
      qry_pend_q <= 1'b1;
    end else if (qry_go) begin
      qry_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (qry_vld) begin
      qry_page_q <= qry_page;
    end
  end

endmodule
