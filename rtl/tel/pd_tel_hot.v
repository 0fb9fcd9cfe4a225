module pd_tel_hot (
    clk,
    rst_n,
    cand_vld,
    cand_page,
    cand_est,
    op_vld,
    op_halve,
    hot_vld,
    hot_page,
    hot_est
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;

  // page whose estimate reached the threshold
  input wire cand_vld;
  input wire [PD_TEL_PAGE_W-1:0] cand_page;
  input wire [PD_TEL_CNT_W-1:0] cand_est;

  // clear or halving, applied after this cycle's candidate
  input wire op_vld;
  input wire op_halve;

  output reg [PD_TEL_HOT-1:0] hot_vld;
  output reg [PD_TEL_HOT*PD_TEL_PAGE_W-1:0] hot_page;
  output reg [PD_TEL_HOT*PD_TEL_CNT_W-1:0] hot_est;

  localparam ENTRIES = PD_TEL_HOT;
  localparam PAGE_W = PD_TEL_PAGE_W;
  localparam EST_W = PD_TEL_CNT_W;

  // page match and free entries
  wire [ENTRIES-1:0] match;
  wire [ENTRIES-1:0] free = ~hot_vld;
  wire [ENTRIES-1:0] first_free = free & ~(free - 1'b1);

  genvar i;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_match
      assign match[i] = hot_vld[i] && (hot_page[i*PAGE_W+:PAGE_W] == cand_page);
    end
  endgenerate

  // smallest recorded estimate, lower entry on a tie
  wire [EST_W-1:0] est0 = hot_est[0*EST_W+:EST_W];
  wire [EST_W-1:0] est1 = hot_est[1*EST_W+:EST_W];
  wire [EST_W-1:0] est2 = hot_est[2*EST_W+:EST_W];
  wire [EST_W-1:0] est3 = hot_est[3*EST_W+:EST_W];
  wire low_pick = est1 < est0;
  wire high_pick = est3 < est2;
  wire [EST_W-1:0] low_min = low_pick ? est1 : est0;
  wire [EST_W-1:0] high_min = high_pick ? est3 : est2;
  wire top_pick = high_min < low_min;
  wire [EST_W-1:0] min_est = top_pick ? high_min : low_min;
  wire [1:0] victim = top_pick ? {1'b1, high_pick} : {1'b0, low_pick};

  wire [ENTRIES-1:0] victim_hot = (cand_est > min_est) ? (4'b0001 << victim) : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] target = !cand_vld ? {ENTRIES{1'b0}} :
      ((|match) ? match : ((|free) ? first_free : victim_hot));

  // list update, then the operation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_vld <= {ENTRIES{1'b0}};
    end else if (op_vld && !op_halve) begin
      hot_vld <= {ENTRIES{1'b0}};
    end else begin
      hot_vld <= hot_vld | target;
    end
  end

  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire [EST_W-1:0] est_kept = target[i] ? cand_est : hot_est[i*EST_W+:EST_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hot_page[i*PAGE_W+:PAGE_W] <= {PAGE_W{1'b0}};
          hot_est[i*EST_W+:EST_W]    <= {EST_W{1'b0}};
        end else begin
          if (target[i]) begin
            hot_page[i*PAGE_W+:PAGE_W] <= cand_page;
          end
          hot_est[i*EST_W+:EST_W] <= (op_vld && op_halve) ? (est_kept >> 1) : est_kept;
        end
      end
    end
  endgenerate

endmodule
