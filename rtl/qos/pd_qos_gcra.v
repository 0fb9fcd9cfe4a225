module pd_qos_gcra (
    clk,
    rst_n,
    cfg_int,
    cfg_tol,
    restart,
    gnt_cnt,
    conf_one,
    conf_two
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [PD_QOS_INT_W-1:0] cfg_int;
  input wire [PD_QOS_TOL_W-1:0] cfg_tol;
  input wire restart;
  input wire [PD_CHAN_CNT_W-1:0] gnt_cnt;
  output reg conf_one;
  output reg conf_two;

  localparam SLACK_W = 26;
  localparam SUM_W = 28;
  localparam [SUM_W-1:0] ONE_CYCLE = 256;
  localparam [SUM_W-1:0] TOL_BIAS = 257;

  reg [     25:0] slack_q;

  // configuration, first stage
  reg [SUM_W-1:0] int1_a;
  reg [SUM_W-1:0] int2_a;
  reg [SUM_W-1:0] int3_a;
  reg [SUM_W-1:0] tol_a;
  reg             two_ok_a;
  reg             off_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int1_a   <= {SUM_W{1'b0}};
      int2_a   <= {SUM_W{1'b0}};
      int3_a   <= {SUM_W{1'b0}};
      tol_a    <= TOL_BIAS;
      two_ok_a <= 1'b1;
      off_a    <= 1'b1;
    end else begin
      int1_a   <= {{(SUM_W - 16) {1'b0}}, cfg_int};
      int2_a   <= {{(SUM_W - 17) {1'b0}}, cfg_int, 1'b0};
      int3_a   <= {{(SUM_W - 16) {1'b0}}, cfg_int} + {{(SUM_W - 17) {1'b0}}, cfg_int, 1'b0};
      tol_a    <= {{(SUM_W - 24) {1'b0}}, cfg_tol} + TOL_BIAS;
      two_ok_a <= {8'd0, cfg_int} <= cfg_tol;
      off_a    <= cfg_int == 16'd0;
    end
  end

  // offsets for zero, one and two grants, second stage
  // the slack after k grants is D + step_b[k], and it conforms when D + lim_b[k] is negative
  reg [SUM_W-1:0] step_b   [0:2];
  reg [SUM_W-1:0] lim_b    [0:3];
  reg             two_ok_b;
  reg             off_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_b[0] <= {SUM_W{1'b0}};
      step_b[1] <= {SUM_W{1'b0}};
      step_b[2] <= {SUM_W{1'b0}};
      lim_b[0]  <= {SUM_W{1'b0}};
      lim_b[1]  <= {SUM_W{1'b0}};
      lim_b[2]  <= {SUM_W{1'b0}};
      lim_b[3]  <= {SUM_W{1'b0}};
      two_ok_b  <= 1'b1;
      off_b     <= 1'b1;
    end else begin
      step_b[0] <= -ONE_CYCLE;
      step_b[1] <= int1_a - ONE_CYCLE;
      step_b[2] <= int2_a - ONE_CYCLE;
      lim_b[0]  <= -tol_a;
      lim_b[1]  <= int1_a - tol_a;
      lim_b[2]  <= int2_a - tol_a;
      lim_b[3]  <= int3_a - tol_a;
      two_ok_b  <= two_ok_a;
      off_b     <= off_a;
    end
  end

  // slack and conformance after zero, one or two grants
  wire [SUM_W-1:0] slack_ext = {{(SUM_W - SLACK_W) {1'b0}}, slack_q};
  wire [SUM_W-1:0] step_sum                                          [0:2];
  wire [SUM_W-1:0] lim_sum                                           [0:3];
  wire [      2:0] conf_one_next;
  wire [      2:0] conf_two_next;

  genvar k;
  generate
    for (k = 0; k < 4; k = k + 1) begin : g_lim
      assign lim_sum[k] = slack_ext + lim_b[k];
    end
    for (k = 0; k < 3; k = k + 1) begin : g_step
      assign step_sum[k] = slack_ext + step_b[k];
      assign conf_one_next[k] = lim_sum[k][SUM_W-1];
      assign conf_two_next[k] = lim_sum[k+1][SUM_W-1] && two_ok_b;
    end
  endgenerate

  wire [SUM_W-1:0] step_pick = gnt_cnt[1] ? step_sum[2] : gnt_cnt[0] ? step_sum[1] : step_sum[0];
  wire one_pick = gnt_cnt[1] ? conf_one_next[2] : gnt_cnt[0] ? conf_one_next[1] : conf_one_next[0];
  wire two_pick = gnt_cnt[1] ? conf_two_next[2] : gnt_cnt[0] ? conf_two_next[1] : conf_two_next[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_q  <= {SLACK_W{1'b0}};
      conf_one <= 1'b1;
      conf_two <= 1'b1;
    end else if (restart || off_b) begin
      slack_q  <= {SLACK_W{1'b0}};
      conf_one <= 1'b1;
      conf_two <= two_ok_b;
    end else begin
      slack_q  <= step_pick[SUM_W-1] ? {SLACK_W{1'b0}} : step_pick[SLACK_W-1:0];
      conf_one <= one_pick;
      conf_two <= two_pick;
    end
  end

endmodule
