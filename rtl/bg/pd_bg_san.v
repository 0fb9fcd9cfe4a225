module pd_bg_san (
    clk,
    rst_n,
    rcfg_san_vld,
    rcfg_san_block,
    rcfg_epoch,
    bg_san_busy,
    bg_san_done,
    san_want,
    san_chan,
    san_desc,
    san_go,
    mem_b_vld,
    mem_b_rid,
    mem_b_err,
    san_err_clear,
    san_block,
    san_sent,
    san_acked,
    san_err_count,
    san_err_block
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam CHANS = PD_CHANS;
  localparam LDW = PD_LD_W;
  localparam BLK_W = PD_BLK_W;
  localparam LINE_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W;
  localparam LOW_W = LINE_W - 1;
  localparam COUNT_W = LINE_W + 1;
  localparam ERR_W = PD_SAN_ERR_W;
  localparam IDX_W = 8;
  localparam LOP_W = 3;
  localparam [IDX_W-1:0] SAN_IDX = 8'h00;

  input wire clk;
  input wire rst_n;
  input wire rcfg_san_vld;
  input wire [BLK_W-1:0] rcfg_san_block;
  input wire rcfg_epoch;
  output reg bg_san_busy;
  output reg bg_san_done;
  output wire san_want;
  output wire san_chan;
  output reg [LDW-1:0] san_desc;
  input wire san_go;
  input wire [CHANS-1:0] mem_b_vld;
  input wire [CHANS*PD_RID_W-1:0] mem_b_rid;
  input wire [CHANS-1:0] mem_b_err;
  input wire san_err_clear;
  output reg [BLK_W-1:0] san_block;
  output reg [COUNT_W-1:0] san_sent;
  output reg [COUNT_W-1:0] san_acked;
  output reg [ERR_W-1:0] san_err_count;
  output reg [BLK_W-1:0] san_err_block;

  // start and finish
  wire start = rcfg_san_vld && !bg_san_busy;
  wire finish = bg_san_busy && san_acked[LINE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_san_busy <= 1'b0;
      bg_san_done <= 1'b0;
      san_block   <= {BLK_W{1'b0}};
    end else begin
      bg_san_done <= finish;
      if (start) begin
        bg_san_busy <= 1'b1;
        san_block   <= rcfg_san_block;
      end else if (finish) begin
        bg_san_busy <= 1'b0;
      end
    end
  end

  // zero-write issue
  wire issue = san_want && san_go;

  assign san_want = bg_san_busy && !san_sent[LINE_W];
  assign san_chan = san_sent[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      san_sent <= {COUNT_W{1'b0}};
    end else if (start) begin
      san_sent <= {COUNT_W{1'b0}};
    end else if (issue) begin
      san_sent <= san_sent + {{(COUNT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Lines alternate between the channels. A block holds the same channel
  // lines on both channels at every channel granularity, so the walk needs no
  // channel-bit insertion.
  always @(*) begin
    san_desc = {LDW{1'b0}};
    san_desc[PD_LD_IDX_LSB+:IDX_W] = SAN_IDX;
    san_desc[PD_LD_SRC_LSB+:PD_SRC_W] = PD_SRC_BG;
    san_desc[PD_LD_OP_LSB+:LOP_W] = PD_LOP_SAN_WR;
    san_desc[PD_LD_CLINE_LSB+:LOW_W] = san_sent[LINE_W-1:1];
    san_desc[PD_LD_CLINE_LSB+LOW_W+:BLK_W] = san_block;
    san_desc[PD_LD_EPOCH] = rcfg_epoch;
  end

  // write responses
  reg [CHANS-1:0] ack_s1;
  reg [CHANS-1:0] err_s1;
  reg [CHANS-1:0] ack_hit;

  always @(*) begin : b_match
    integer c;
    for (c = 0; c < CHANS; c = c + 1) begin
      ack_hit[c] = mem_b_vld[c] &&
          (mem_b_rid[c*PD_RID_W+PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_BG) &&
          !mem_b_rid[c*PD_RID_W+PD_LD_IDX_LSB+IDX_W-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_s1 <= {CHANS{1'b0}};
      err_s1 <= {CHANS{1'b0}};
    end else begin
      ack_s1 <= ack_hit;
      err_s1 <= ack_hit & mem_b_err;
    end
  end

  // acknowledged lines and errors
  wire [      1:0] ack_count = {1'b0, ack_s1[0]} + {1'b0, ack_s1[1]};
  wire [      1:0] err_count = {1'b0, err_s1[0]} + {1'b0, err_s1[1]};
  wire [ERR_W-1:0] err_base = san_err_clear ? {ERR_W{1'b0}} : san_err_count;
  wire [  ERR_W:0] err_sum = {1'b0, err_base} + {{(ERR_W - 1) {1'b0}}, err_count};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      san_acked     <= {COUNT_W{1'b0}};
      san_err_count <= {ERR_W{1'b0}};
      san_err_block <= {BLK_W{1'b0}};
    end else begin
      if (start) begin
        san_acked <= {COUNT_W{1'b0}};
      end else begin
        san_acked <= san_acked + {{(COUNT_W - 2) {1'b0}}, ack_count};
      end
      san_err_count <= err_sum[ERR_W] ? {ERR_W{1'b1}} : err_sum[ERR_W-1:0];
      if (err_count != 2'd0) begin
        san_err_block <= san_block;
      end
    end
  end

endmodule
