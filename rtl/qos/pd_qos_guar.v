module pd_qos_guar (
    clk,
    rst_n,
    cfg_int,
    cfg_lim,
    restart,
    backlog,
    gnt_cnt,
    behind
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [PD_QOS_INT_W-1:0] cfg_int;
  input wire [PD_QOS_TOL_W-1:0] cfg_lim;
  input wire restart;
  input wire backlog;
  input wire [PD_CHAN_CNT_W-1:0] gnt_cnt;
  output reg behind;

  localparam SLACK_W = 27;
  localparam SUM_W = 28;
  localparam [SUM_W-1:0] ONE_CYCLE = 256;
  localparam [SUM_W-1:0] BEHIND_BIAS = 257;
  localparam [SLACK_W-1:0] SLACK_MAX = {2'b00, {(SLACK_W - 2) {1'b1}}};

  reg [       26:0] slack_q;

  // configuration, first stage
  reg [  SUM_W-1:0] int1_a;
  reg [  SUM_W-1:0] int2_a;
  reg [  SUM_W-1:0] lim_step_a;
  reg [SLACK_W-1:0] floor_a;
  reg               on_a;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int1_a     <= {SUM_W{1'b0}};
      int2_a     <= {SUM_W{1'b0}};
      lim_step_a <= {SUM_W{1'b0}};
      floor_a    <= {SLACK_W{1'b0}};
      on_a       <= 1'b0;
    end else begin
      int1_a     <= {{(SUM_W - 16) {1'b0}}, cfg_int};
      int2_a     <= {{(SUM_W - 17) {1'b0}}, cfg_int, 1'b0};
      lim_step_a <= {{(SUM_W - 24) {1'b0}}, cfg_lim} - ONE_CYCLE;
      floor_a    <= -{{(SLACK_W - 24) {1'b0}}, cfg_lim};
      on_a       <= cfg_int != 16'd0;
    end
  end

  // offsets for zero, one and two grants, second stage
  // after k grants the slack is D + step_b[k], below the floor when D + low_b[k] is
  // negative and at or below zero when D + behind_b[k] is negative
  reg [  SUM_W-1:0] step_b  [0:2];
  reg [  SUM_W-1:0] low_b   [0:2];
  reg [  SUM_W-1:0] behind_b[0:2];
  reg [SLACK_W-1:0] floor_b;
  reg               on_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_b[0]   <= {SUM_W{1'b0}};
      step_b[1]   <= {SUM_W{1'b0}};
      step_b[2]   <= {SUM_W{1'b0}};
      low_b[0]    <= {SUM_W{1'b0}};
      low_b[1]    <= {SUM_W{1'b0}};
      low_b[2]    <= {SUM_W{1'b0}};
      behind_b[0] <= {SUM_W{1'b0}};
      behind_b[1] <= {SUM_W{1'b0}};
      behind_b[2] <= {SUM_W{1'b0}};
      floor_b     <= {SLACK_W{1'b0}};
      on_b        <= 1'b0;
    end else begin
      step_b[0]   <= -ONE_CYCLE;
      step_b[1]   <= int1_a - ONE_CYCLE;
      step_b[2]   <= int2_a - ONE_CYCLE;
      low_b[0]    <= lim_step_a;
      low_b[1]    <= int1_a + lim_step_a;
      low_b[2]    <= int2_a + lim_step_a;
      behind_b[0] <= -BEHIND_BIAS;
      behind_b[1] <= int1_a - BEHIND_BIAS;
      behind_b[2] <= int2_a - BEHIND_BIAS;
      floor_b     <= floor_a;
      on_b        <= on_a;
    end
  end

  // meter after zero, one or two grants
  wire [  SUM_W-1:0] slack_ext = {slack_q[SLACK_W-1], slack_q};
  wire [SLACK_W-1:0] slack_next                                [0:2];
  wire [        2:0] behind_next;

  genvar k;
  generate
    for (k = 0; k < 3; k = k + 1) begin : g_grants
      wire [SUM_W-1:0] step_sum = slack_ext + step_b[k];
      wire [SUM_W-1:0] low_sum = slack_ext + low_b[k];
      wire [SUM_W-1:0] behind_sum = slack_ext + behind_b[k];
      wire below_floor = backlog ? low_sum[SUM_W-1] : step_sum[SUM_W-1];
      wire over = !step_sum[SUM_W-1] && (step_sum[SUM_W-2:SLACK_W-2] != 2'b00);

      assign slack_next[k] = over ? SLACK_MAX :
                             below_floor ? (backlog ? floor_b : {SLACK_W{1'b0}}) :
                             step_sum[SLACK_W-1:0];
      assign behind_next[k] = behind_sum[SUM_W-1];
    end
  endgenerate

  wire [SLACK_W-1:0] slack_pick = gnt_cnt[1] ? slack_next[2] :
                                  gnt_cnt[0] ? slack_next[1] : slack_next[0];
  wire behind_pick = gnt_cnt[1] ? behind_next[2] : gnt_cnt[0] ? behind_next[1] : behind_next[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slack_q <= {SLACK_W{1'b0}};
      behind  <= 1'b0;
    end else if (restart || !on_b) begin
      slack_q <= {SLACK_W{1'b0}};
      behind  <= on_b;
    end else begin
      slack_q <= slack_pick;
      behind  <= behind_pick;
    end
  end

endmodule
