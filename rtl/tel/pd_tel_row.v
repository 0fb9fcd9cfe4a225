module pd_tel_row (
    clk,
    rst_n,
    phase,
    halve,
    upd_s1,
    upd_idx_s1,
    upd_count_s4,
    copy_s1,
    copy_walk_s1,
    copy_idx_s1,
    copy_val_s4
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = PD_TEL_CNT_W;
  localparam LANES = PD_TEL_LANES;
  localparam LANE_W = PD_TEL_LANE_W;
  localparam ADDR_W = PD_TEL_ADDR_W;
  localparam IDX_W = PD_TEL_IDX_W;
  localparam WORDS = PD_TEL_WORDS;
  localparam DATA_W = LANES * CNT_W;
  localparam WORD_W = DATA_W + 2;
  localparam PHASE = DATA_W;
  localparam MARK = DATA_W + 1;

  input wire clk;
  input wire rst_n;

  // operation that a stale word still owes
  input wire phase;
  input wire halve;

  // counted request
  input wire upd_s1;
  input wire [IDX_W-1:0] upd_idx_s1;
  output reg [CNT_W-1:0] upd_count_s4;

  // query or walk step on the copies
  input wire copy_s1;
  input wire copy_walk_s1;
  input wire [IDX_W-1:0] copy_idx_s1;
  output reg [CNT_W-1:0] copy_val_s4;

  // counter value in the current phase
  function [CNT_W-1:0] settle;
    input [CNT_W-1:0] value;
    input stale;
    input halving;
    begin
      settle = value;
      if (stale) begin
        settle = halving ? (value >> 1) : {CNT_W{1'b0}};
      end
    end
  endfunction

  function [DATA_W-1:0] settle_word;
    input [DATA_W-1:0] data;
    input stale;
    input halving;
    integer l;
    begin
      settle_word = data;
      for (l = 0; l < LANES; l = l + 1) begin
        settle_word[l*CNT_W+:CNT_W] = settle(data[l*CNT_W+:CNT_W], stale, halving);
      end
    end
  endfunction

  // pipeline
  reg upd_s2;
  reg upd_s3;
  reg upd_s4;
  reg walk_s2;
  reg walk_s3;
  reg walk_s4;
  reg [ADDR_W-1:0] upd_addr_s2;
  reg [ADDR_W-1:0] upd_addr_s3;
  reg [ADDR_W-1:0] upd_addr_s4;
  reg [LANE_W-1:0] upd_lane_s2;
  reg [LANE_W-1:0] upd_lane_s3;
  reg [ADDR_W-1:0] copy_addr_s2;
  reg [ADDR_W-1:0] copy_addr_s3;
  reg [ADDR_W-1:0] walk_addr_s4;
  reg [LANE_W-1:0] copy_lane_s2;
  reg [LANE_W-1:0] copy_lane_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_s2  <= 1'b0;
      upd_s3  <= 1'b0;
      upd_s4  <= 1'b0;
      walk_s2 <= 1'b0;
      walk_s3 <= 1'b0;
      walk_s4 <= 1'b0;
    end else begin
      upd_s2  <= upd_s1;
      upd_s3  <= upd_s2;
      upd_s4  <= upd_s3;
      walk_s2 <= copy_s1 && copy_walk_s1;
      walk_s3 <= walk_s2;
      walk_s4 <= walk_s3;
    end
  end

  always @(posedge clk) begin
    upd_addr_s2  <= upd_idx_s1[LANE_W+:ADDR_W];
    upd_addr_s3  <= upd_addr_s2;
    upd_addr_s4  <= upd_addr_s3;
    upd_lane_s2  <= upd_idx_s1[LANE_W-1:0];
    upd_lane_s3  <= upd_lane_s2;
    copy_addr_s2 <= copy_idx_s1[LANE_W+:ADDR_W];
    copy_addr_s3 <= copy_addr_s2;
    walk_addr_s4 <= copy_addr_s3;
    copy_lane_s2 <= copy_idx_s1[LANE_W-1:0];
    copy_lane_s3 <= copy_lane_s2;
  end

  // Requests write the update RAM and the walk writes the walk RAM, so both
  // can write in every cycle. The mark bits tell which of the two holds a
  // word: the update RAM does when its mark equals the walk RAM's.
  wire [WORD_W-1:0] upd_wdata_s3;
  wire [WORD_W-1:0] walk_wdata_s3;
  wire [WORD_W-1:0] upd_ram_u;
  wire [WORD_W-1:0] upd_ram_w;
  wire [WORD_W-1:0] copy_ram_u;
  wire [WORD_W-1:0] copy_ram_w;

  pd_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_upd_ram (
      .clk  (clk),
      .we   (upd_s3),
      .waddr(upd_addr_s3),
      .wdata(upd_wdata_s3),
      .re   (upd_s1),
      .raddr(upd_idx_s1[LANE_W+:ADDR_W]),
      .rdata(upd_ram_u)
  );

  pd_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_walk_ram (
      .clk  (clk),
      .we   (walk_s3),
      .waddr(copy_addr_s3),
      .wdata(walk_wdata_s3),
      .re   (upd_s1),
      .raddr(upd_idx_s1[LANE_W+:ADDR_W]),
      .rdata(upd_ram_w)
  );

  // copies read only by queries and the walk
  pd_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_upd_copy (
      .clk  (clk),
      .we   (upd_s3),
      .waddr(upd_addr_s3),
      .wdata(upd_wdata_s3),
      .re   (copy_s1),
      .raddr(copy_idx_s1[LANE_W+:ADDR_W]),
      .rdata(copy_ram_u)
  );

  pd_ram_1r1w #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_walk_copy (
      .clk  (clk),
      .we   (walk_s3),
      .waddr(copy_addr_s3),
      .wdata(walk_wdata_s3),
      .re   (copy_s1),
      .raddr(copy_idx_s1[LANE_W+:ADDR_W]),
      .rdata(copy_ram_w)
  );

  // A RAM word is garbage until its first write after reset, and the two
  // copies of a RAM hold different garbage. These bits say which RAM of a
  // word has been written, so rst_n clears the sketch without a walk.
  reg [WORDS-1:0] upd_written_q;
  reg [WORDS-1:0] walk_written_q;
  wire [WORDS-1:0] upd_hit = upd_s3 ? ({{(WORDS - 1) {1'b0}}, 1'b1} << upd_addr_s3) : {WORDS{1'b0}};
  wire [WORDS-1:0] walk_hit = walk_s3 ? ({{(WORDS - 1) {1'b0}}, 1'b1} << copy_addr_s3) :
      {WORDS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_written_q  <= {WORDS{1'b0}};
      walk_written_q <= {WORDS{1'b0}};
    end else begin
      upd_written_q  <= upd_written_q | upd_hit;
      walk_written_q <= walk_written_q | walk_hit;
    end
  end

  // writes the s1 reads missed: s3 now (near) and the one before (far)
  reg [WORD_W-1:0] upd_wr1_q;
  reg [WORD_W-1:0] upd_wr2_q;
  reg [WORD_W-1:0] walk_wr1_q;
  reg [WORD_W-1:0] walk_wr2_q;

  always @(posedge clk) begin
    upd_wr1_q  <= upd_wdata_s3;
    upd_wr2_q  <= upd_wr1_q;
    walk_wr1_q <= walk_wdata_s3;
    walk_wr2_q <= walk_wr1_q;
  end

  // s2: address compares and the written bits
  wire upd_near_u = upd_s3 && (upd_addr_s3 == upd_addr_s2);
  wire upd_near_w = walk_s3 && (copy_addr_s3 == upd_addr_s2);
  wire copy_near_u = upd_s3 && (upd_addr_s3 == copy_addr_s2);
  wire copy_near_w = walk_s3 && (copy_addr_s3 == copy_addr_s2);
  reg  upd_near_u_s3;
  reg  upd_far_u_s3;
  reg  upd_near_w_s3;
  reg  upd_far_w_s3;
  reg  upd_has_u_s3;
  reg  upd_has_w_s3;
  reg  copy_near_u_s3;
  reg  copy_far_u_s3;
  reg  copy_near_w_s3;
  reg  copy_far_w_s3;
  reg  copy_has_u_s3;
  reg  copy_has_w_s3;
  reg  collide_s3;

  always @(posedge clk) begin
    upd_near_u_s3  <= upd_near_u;
    upd_far_u_s3   <= upd_s4 && (upd_addr_s4 == upd_addr_s2);
    upd_near_w_s3  <= upd_near_w;
    upd_far_w_s3   <= walk_s4 && (walk_addr_s4 == upd_addr_s2);
    upd_has_u_s3   <= upd_written_q[upd_addr_s2] || upd_near_u;
    upd_has_w_s3   <= walk_written_q[upd_addr_s2] || upd_near_w;
    copy_near_u_s3 <= copy_near_u;
    copy_far_u_s3  <= upd_s4 && (upd_addr_s4 == copy_addr_s2);
    copy_near_w_s3 <= copy_near_w;
    copy_far_w_s3  <= walk_s4 && (walk_addr_s4 == copy_addr_s2);
    copy_has_u_s3  <= upd_written_q[copy_addr_s2] || copy_near_u;
    copy_has_w_s3  <= walk_written_q[copy_addr_s2] || copy_near_w;
    collide_s3     <= upd_s2 && walk_s2 && (upd_addr_s2 == copy_addr_s2);
  end

  // s3: newest copy of each RAM's word
  wire [WORD_W-1:0] upd_u = upd_near_u_s3 ? upd_wr1_q : (upd_far_u_s3 ? upd_wr2_q : upd_ram_u);
  wire [WORD_W-1:0] upd_w = upd_near_w_s3 ? walk_wr1_q : (upd_far_w_s3 ? walk_wr2_q : upd_ram_w);
  wire [WORD_W-1:0] copy_u = copy_near_u_s3 ? upd_wr1_q : (copy_far_u_s3 ? upd_wr2_q : copy_ram_u);
  wire [WORD_W-1:0] copy_w = copy_near_w_s3 ? walk_wr1_q :
      (copy_far_w_s3 ? walk_wr2_q : copy_ram_w);

  // s3: the word that holds the counters, settled into the current phase
  wire upd_pick_u = upd_has_u_s3 && (!upd_has_w_s3 || (upd_u[MARK] == upd_w[MARK]));
  wire [WORD_W-1:0] upd_word = upd_pick_u ? upd_u : upd_w;
  wire upd_stale = (upd_word[PHASE] != phase);
  wire [DATA_W-1:0] upd_data = (upd_has_u_s3 || upd_has_w_s3) ? settle_word(
      upd_word[DATA_W-1:0], upd_stale, halve
  ) : {DATA_W{1'b0}};

  wire copy_pick_u = copy_has_u_s3 && (!copy_has_w_s3 || (copy_u[MARK] == copy_w[MARK]));
  wire [WORD_W-1:0] copy_word = copy_pick_u ? copy_u : copy_w;
  wire copy_stale = (copy_word[PHASE] != phase);
  wire [DATA_W-1:0] copy_data = (copy_has_u_s3 || copy_has_w_s3) ? settle_word(
      copy_word[DATA_W-1:0], copy_stale, halve
  ) : {DATA_W{1'b0}};

  // s3: increment with saturation, on the lane taken before the word is settled
  wire [CNT_W-1:0] upd_lane_u = upd_u[upd_lane_s3*CNT_W+:CNT_W];
  wire [CNT_W-1:0] upd_lane_w = upd_w[upd_lane_s3*CNT_W+:CNT_W];
  wire [CNT_W-1:0] upd_old = (upd_has_u_s3 || upd_has_w_s3) ? settle(
      upd_pick_u ? upd_lane_u : upd_lane_w, upd_stale, halve
  ) : {CNT_W{1'b0}};
  wire [CNT_W:0] upd_sum = {1'b0, upd_old} + 1'b1;
  wire [CNT_W-1:0] upd_count = upd_sum[CNT_W-1:0] | {CNT_W{upd_sum[CNT_W]}};
  reg [DATA_W-1:0] upd_new;

  always @(*) begin
    upd_new = upd_data;
    upd_new[upd_lane_s3*CNT_W+:CNT_W] = upd_count;
  end

  // The update takes the walk RAM's mark, so it holds the word after this
  // write. The walk takes the opposite of the update RAM's mark, except when
  // a request writes the same word in the same cycle, where it takes the
  // request's mark. A RAM never written has no mark to match.
  wire upd_mark = upd_has_w_s3 && upd_w[MARK];
  wire walk_mark = collide_s3 ? upd_mark : !(copy_has_u_s3 && copy_u[MARK]);

  assign upd_wdata_s3  = {upd_mark, phase, upd_new};
  assign walk_wdata_s3 = {walk_mark, phase, copy_data};

  // s4: new count of a request, current count of a query
  always @(posedge clk) begin
    upd_count_s4 <= upd_count;
    copy_val_s4  <= copy_data[copy_lane_s3*CNT_W+:CNT_W];
  end

endmodule
