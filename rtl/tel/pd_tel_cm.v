module pd_tel_cm (
    clk,
    rst_n,
    iss_vld,
    iss_desc,
    walk_start,
    walk_halve,
    busy,
    thresh,
    qry_vld,
    qry_page,
    qry_done,
    qry_est,
    hot_vld,
    hot_page,
    hot_est
);

  // shared sizes and encodings, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // requests leaving the filter on this channel
  input wire iss_vld;
  input wire [PD_LD_W-1:0] iss_desc;

  // clear or halving of every counter, one pulse
  input wire walk_start;
  input wire walk_halve;
  output wire busy;

  input wire [PD_TEL_CNT_W-1:0] thresh;

  // estimate query
  input wire qry_vld;
  input wire [PD_TEL_PAGE_W-1:0] qry_page;
  output reg qry_done;
  output reg [PD_TEL_CNT_W-1:0] qry_est;

  // hot-page list
  output wire [PD_TEL_HOT-1:0] hot_vld;
  output wire [PD_TEL_HOT*PD_TEL_PAGE_W-1:0] hot_page;
  output wire [PD_TEL_HOT*PD_TEL_CNT_W-1:0] hot_est;

  localparam ROWS = PD_TEL_ROWS;
  localparam IDX_W = PD_TEL_IDX_W;
  localparam PAGE_W = PD_TEL_PAGE_W;
  localparam PAGE_LSB = PD_LD_CLINE_LSB + 6;
  localparam CNT_W = PD_TEL_CNT_W;
  localparam LANE_W = PD_TEL_LANE_W;
  localparam ADDR_W = PD_TEL_ADDR_W;
  localparam HASH_ROWS = 4;
  localparam HASH_W = 10;

  // Hash constants, bit j of the page at [j*HASH_W +: HASH_W]. They are drawn
  // for the release sketch, and a smaller one takes the first rows and the
  // low index bits.
  localparam [PAGE_W*HASH_W-1:0] HASH_ROW0 = {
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
  localparam [PAGE_W*HASH_W-1:0] HASH_ROW1 = {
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
  localparam [PAGE_W*HASH_W-1:0] HASH_ROW2 = {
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
  localparam [PAGE_W*HASH_W-1:0] HASH_ROW3 = {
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
  localparam [HASH_ROWS*PAGE_W*HASH_W-1:0] HASH_Q = {HASH_ROW3, HASH_ROW2, HASH_ROW1, HASH_ROW0};

  function [IDX_W-1:0] hash;
    input integer row;
    input [PAGE_W-1:0] page;
    integer j;
    begin
      hash = {IDX_W{1'b0}};
      for (j = 0; j < PAGE_W; j = j + 1) begin
        if (page[j]) begin
          hash = hash ^ HASH_Q[(row*PAGE_W+j)*HASH_W+:IDX_W];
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

  // a query reads the copies in the cycle after it arrives
  reg qry_s1;
  reg [PAGE_W-1:0] qry_page_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qry_s1 <= 1'b0;
    end else begin
      qry_s1 <= qry_vld;
    end
  end

  always @(posedge clk) begin
    if (qry_vld) begin
      qry_page_q <= qry_page;
    end
  end

  // walk state
  reg walk_q;
  reg halve_q;
  reg phase_q;
  reg [ADDR_W:0] ptr_q;
  reg walk_s2;
  reg walk_s3;

  // the walk gives its cycle to a query
  wire walk_s1 = walk_q && !ptr_q[ADDR_W] && !qry_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_s2 <= 1'b0;
      walk_s3 <= 1'b0;
    end else begin
      walk_s2 <= walk_s1;
      walk_s3 <= walk_s2;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q  <= 1'b0;
      halve_q <= 1'b0;
      phase_q <= 1'b0;
      ptr_q   <= {(ADDR_W + 1) {1'b0}};
    end else if (walk_start) begin
      walk_q  <= 1'b1;
      halve_q <= walk_halve;
      phase_q <= !phase_q;
      ptr_q   <= {(ADDR_W + 1) {1'b0}};
    end else if (walk_s1) begin
      ptr_q <= ptr_q + 1'b1;
    end else if (walk_q && ptr_q[ADDR_W] && !walk_s2 && !walk_s3) begin
      walk_q <= 1'b0;
    end
  end

  assign busy = walk_q;

  // counter rows
  wire [ROWS*CNT_W-1:0] upd_count_s4;
  wire [ROWS*CNT_W-1:0] qry_val_s4;

  genvar g;
  generate
    for (g = 0; g < ROWS; g = g + 1) begin : g_row
      wire [IDX_W-1:0] upd_idx = hash(g, upd_page_s1);
      wire [IDX_W-1:0] qry_idx = hash(g, qry_page_q);
      wire [IDX_W-1:0] copy_idx = qry_s1 ? qry_idx : {ptr_q[ADDR_W-1:0], {LANE_W{1'b0}}};

      pd_tel_row u_row (
          .clk         (clk),
          .rst_n       (rst_n),
          .phase       (phase_q),
          .halve       (halve_q),
          .upd_s1      (upd_s1),
          .upd_idx_s1  (upd_idx),
          .upd_count_s4(upd_count_s4[g*CNT_W+:CNT_W]),
          .copy_s1     (qry_s1 || walk_s1),
          .copy_walk_s1(!qry_s1),
          .copy_idx_s1 (copy_idx),
          .copy_val_s4 (qry_val_s4[g*CNT_W+:CNT_W])
      );
    end
  endgenerate

  // kinds at s4
  reg upd_s2;
  reg upd_s3;
  reg upd_s4;
  reg qry_s2;
  reg qry_s3;
  reg qry_s4;
  reg [PAGE_W-1:0] page_s2;
  reg [PAGE_W-1:0] page_s3;
  reg [PAGE_W-1:0] page_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s2 <= 1'b0;
      upd_s3 <= 1'b0;
      upd_s4 <= 1'b0;
      qry_s2 <= 1'b0;
      qry_s3 <= 1'b0;
      qry_s4 <= 1'b0;
    end else begin
      upd_s2 <= upd_s1;
      upd_s3 <= upd_s2;
      upd_s4 <= upd_s3;
      qry_s2 <= qry_s1;
      qry_s3 <= qry_s2;
      qry_s4 <= qry_s3;
    end
  end

  always @(posedge clk) begin
    page_s2 <= upd_page_s1;
    page_s3 <= page_s2;
    page_s4 <= page_s3;
  end

  // smallest of the rows, as a tree of pairs
  function [CNT_W-1:0] least;
    input [ROWS*CNT_W-1:0] values;
    reg [ROWS*CNT_W-1:0] level;
    reg [CNT_W-1:0] low;
    reg [CNT_W-1:0] high;
    integer n;
    integer k;
    begin
      level = values;
      for (n = ROWS; n > 1; n = n / 2) begin
        for (k = 0; k < n / 2; k = k + 1) begin
          low = level[2*k*CNT_W+:CNT_W];
          high = level[(2*k+1)*CNT_W+:CNT_W];
          level[k*CNT_W+:CNT_W] = (high < low) ? high : low;
        end
      end
      least = level[0+:CNT_W];
    end
  endfunction

  wire [ CNT_W-1:0] est_s4 = least(upd_count_s4);
  wire [ CNT_W-1:0] qry_est_s4 = least(qry_val_s4);

  // hot-page candidate
  reg               cand_vld_s5;
  reg  [PAGE_W-1:0] cand_page_s5;
  reg  [ CNT_W-1:0] cand_est_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_vld_s5 <= 1'b0;
      qry_done    <= 1'b0;
    end else begin
      cand_vld_s5 <= upd_s4 && (thresh != {CNT_W{1'b0}}) && (est_s4 >= thresh);
      qry_done    <= qry_s4;
    end
  end

  always @(posedge clk) begin
    cand_page_s5 <= page_s4;
    cand_est_s5  <= est_s4;
    if (qry_s4) begin
      qry_est <= qry_est_s4;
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

endmodule
