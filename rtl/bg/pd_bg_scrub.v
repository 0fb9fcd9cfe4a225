module pd_bg_scrub (
    clk,
    rst_n,
    csr_chan_gran,
    rcfg_epoch,
    scrub_ctrl_we,
    scrub_pos_we,
    scrub_wdata,
    scrub_en,
    scrub_interval,
    scrub_pos,
    scrub_active,
    scrub_in_flight,
    scrub_passes,
    scrub_reads,
    scrub_corr,
    scrub_uncorr,
    scrub_rev_req,
    scrub_rev_addr,
    scrub_rev_gnt,
    scrub_rev_state,
    scrub_want,
    scrub_chan,
    scrub_desc,
    scrub_go,
    mem_r_vld,
    mem_r_rid,
    mem_r_hidx,
    mem_r_data,
    mem_r_poison,
    mem_r_corr,
    mem_b_vld,
    mem_b_rid,
    bg_wb_vld,
    bg_wb_desc,
    bg_wb_hidx,
    haz_wb_take,
    mem_wb_rd_vld,
    mem_wb_rd_slot,
    bg_wb_rd_data
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam CHANS = PD_CHANS;
  localparam LDW = PD_LD_W;
  localparam PLINE_W = PD_PLINE_W;
  localparam CLINE_W = PD_CLINE_W;
  localparam BLK_W = PD_BLK_W;
  localparam LINE_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W;
  localparam HIDX_W = PD_HAZ_W;
  localparam DATA_W = PD_DATA_W;
  localparam RID_W = PD_RID_W;
  localparam SLOTS = PD_SCRUB_SLOTS;
  localparam SLOT_W = PD_SCRUB_SLOT_W;
  localparam FLIGHT_W = $clog2(CHANS * SLOTS + 1);
  localparam LOP_W = 3;
  localparam STATE_W = PD_BLK_STATE_W;
  localparam INT_W = PD_SCRUB_INT_W;
  localparam PASS_W = PD_SCRUB_PASS_W;
  localparam COUNT_W = PD_SCRUB_CNT_W;
  localparam GRANS = 5;
  localparam CHAN_LSB = 2;
  localparam SCRUB_IDX_BIT = PD_IDX_SCRUB;
  localparam CTRL_EN = 0;
  localparam CTRL_INT_LSB = 16;
  localparam [INT_W-1:0] INTERVAL_RESET = PD_SCRUB_INTERVAL_RST;

  // walk states
  localparam [1:0] W_REQ = 2'd0;
  localparam [1:0] W_WAIT = 2'd1;
  localparam [1:0] W_DATA = 2'd2;
  localparam [1:0] W_SCRUB = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [PD_CHAN_GRAN_W-1:0] csr_chan_gran;
  input wire rcfg_epoch;
  input wire scrub_ctrl_we;
  input wire scrub_pos_we;
  input wire [PD_APB_DATA_W-1:0] scrub_wdata;
  output reg scrub_en;
  output reg [INT_W-1:0] scrub_interval;
  output reg [PLINE_W-1:0] scrub_pos;
  output wire scrub_active;
  output reg [FLIGHT_W-1:0] scrub_in_flight;
  output reg [PASS_W-1:0] scrub_passes;
  output reg [COUNT_W-1:0] scrub_reads;
  output reg [COUNT_W-1:0] scrub_corr;
  output reg [COUNT_W-1:0] scrub_uncorr;
  output wire scrub_rev_req;
  output wire [BLK_W-1:0] scrub_rev_addr;
  input wire scrub_rev_gnt;
  input wire [STATE_W-1:0] scrub_rev_state;
  output wire scrub_want;
  output wire scrub_chan;
  output reg [LDW-1:0] scrub_desc;
  input wire scrub_go;
  input wire [CHANS-1:0] mem_r_vld;
  input wire [CHANS*RID_W-1:0] mem_r_rid;
  input wire [CHANS*HIDX_W-1:0] mem_r_hidx;
  input wire [CHANS*DATA_W-1:0] mem_r_data;
  input wire [CHANS-1:0] mem_r_poison;
  input wire [CHANS-1:0] mem_r_corr;
  input wire [CHANS-1:0] mem_b_vld;
  input wire [CHANS*RID_W-1:0] mem_b_rid;
  output reg [CHANS-1:0] bg_wb_vld;
  output reg [CHANS*LDW-1:0] bg_wb_desc;
  output reg [CHANS*HIDX_W-1:0] bg_wb_hidx;
  input wire [CHANS-1:0] haz_wb_take;
  input wire [CHANS-1:0] mem_wb_rd_vld;
  input wire [CHANS*SLOT_W-1:0] mem_wb_rd_slot;
  output wire [CHANS*DATA_W-1:0] bg_wb_rd_data;

  reg [1:0] walk_q;
  reg [INT_W-1:0] pace_q;
  reg cand_fresh_q;
  reg cand_chan_q;
  reg [CLINE_W-1:0] cand_cline_q;
  reg [CHANS*SLOTS-1:0] busy_q;
  wire [CHANS-1:0] room;
  wire [CHANS*SLOT_W-1:0] first_free;

  // walk
  wire pace_open = (pace_q == {INT_W{1'b0}});
  wire [SLOT_W-1:0] pick_slot = first_free[cand_chan_q*SLOT_W+:SLOT_W];
  wire issue = scrub_want && scrub_go;
  wire line_last = &scrub_pos[LINE_W-1:0];
  wire block_last = &scrub_pos[PLINE_W-1:LINE_W];
  wire rev_ok = (scrub_rev_state == PD_BLK_OWNED) || (scrub_rev_state == PD_BLK_SHARED);
  wire skip = (walk_q == W_DATA) && scrub_en && !rev_ok;
  wire wrap = (issue && line_last || skip) && block_last;
  wire [BLK_W-1:0] next_block = scrub_pos[PLINE_W-1:LINE_W] + {{(BLK_W - 1) {1'b0}}, 1'b1};

  assign scrub_want = (walk_q == W_SCRUB) && scrub_en && cand_fresh_q && pace_open &&
      room[cand_chan_q];
  assign scrub_chan = cand_chan_q;
  assign scrub_rev_req = (walk_q == W_REQ) && scrub_en;
  assign scrub_rev_addr = scrub_pos[PLINE_W-1:LINE_W];

  // Dropping EN abandons a reverse read in flight, so every enable starts
  // with a fresh read of the block it resumes in.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_q <= W_REQ;
    end else if (!scrub_en || scrub_pos_we) begin
      walk_q <= W_REQ;
    end else begin
      case (walk_q)
        W_REQ: begin
          if (scrub_rev_gnt) begin
            walk_q <= W_WAIT;
          end
        end
        W_WAIT: begin
          walk_q <= W_DATA;
        end
        W_DATA: begin
          walk_q <= rev_ok ? W_SCRUB : W_REQ;
        end
        default: begin
          if (issue && line_last) begin
            walk_q <= W_REQ;
          end
        end
      endcase
    end
  end

  // control, position, passes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_en       <= 1'b0;
      scrub_interval <= INTERVAL_RESET;
      scrub_pos      <= {PLINE_W{1'b0}};
      scrub_passes   <= {PASS_W{1'b0}};
    end else begin
      if (scrub_ctrl_we) begin
        scrub_en       <= scrub_wdata[CTRL_EN];
        scrub_interval <= scrub_wdata[CTRL_INT_LSB+:INT_W];
      end
      if (scrub_pos_we) begin
        scrub_pos <= scrub_wdata;
      end else if (issue) begin
        scrub_pos <= scrub_pos + {{(PLINE_W - 1) {1'b0}}, 1'b1};
      end else if (skip) begin
        scrub_pos <= {next_block, {LINE_W{1'b0}}};
      end
      if (wrap && !(&scrub_passes)) begin
        scrub_passes <= scrub_passes + {{(PASS_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // pacing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pace_q <= {INT_W{1'b0}};
    end else if (issue) begin
      pace_q <= (scrub_interval == {INT_W{1'b0}}) ? {INT_W{1'b0}} :
          scrub_interval - {{(INT_W - 1) {1'b0}}, 1'b1};
    end else if (!pace_open) begin
      pace_q <= pace_q - {{(INT_W - 1) {1'b0}}, 1'b1};
    end
  end

  // Channel and channel line of the position, a cycle late. The candidate is
  // stale for one cycle after the position moves, so at most every second
  // cycle sends.
  reg chan_next;
  reg [CLINE_W-1:0] low_mask;
  wire [CLINE_W-1:0] cline_next = (scrub_pos[PLINE_W-1:1] & ~low_mask) |
      (scrub_pos[CLINE_W-1:0] & low_mask);

  always @(*) begin : b_cand
    integer g;
    chan_next = scrub_pos[CHAN_LSB];
    low_mask  = (31'd1 << CHAN_LSB) - 31'd1;
    for (g = 1; g < GRANS; g = g + 1) begin
      if (csr_chan_gran == g[2:0]) begin
        chan_next = scrub_pos[CHAN_LSB+g];
        low_mask  = (31'd1 << (CHAN_LSB + g)) - 31'd1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_fresh_q <= 1'b0;
    end else begin
      cand_fresh_q <= !(issue || skip || scrub_pos_we);
    end
  end

  always @(posedge clk) begin
    cand_chan_q  <= chan_next;
    cand_cline_q <= cline_next;
  end

  // scrub read descriptor
  always @(*) begin
    scrub_desc = {LDW{1'b0}};
    scrub_desc[PD_LD_IDX_LSB+:SLOT_W] = pick_slot;
    scrub_desc[PD_LD_IDX_LSB+SCRUB_IDX_BIT] = 1'b1;
    scrub_desc[PD_LD_SRC_LSB+:PD_SRC_W] = PD_SRC_BG;
    scrub_desc[PD_LD_OP_LSB+:LOP_W] = PD_LOP_SCRUB_RD;
    scrub_desc[PD_LD_CLINE_LSB+:CLINE_W] = cand_cline_q;
    scrub_desc[PD_LD_EPOCH] = rcfg_epoch;
  end

  // per channel: slots, data buffer, write-back queue
  reg [CHANS-1:0] ret_s1;
  reg [CHANS-1:0] corr_s1;
  reg [CHANS-1:0] uncorr_s1;

  genvar c;
  generate
    for (c = 0; c < CHANS; c = c + 1) begin : g_chan
      wire [RID_W-1:0] r_rid = mem_r_rid[c*RID_W+:RID_W];
      wire [RID_W-1:0] b_rid = mem_b_rid[c*RID_W+:RID_W];
      wire r_mine = mem_r_vld[c] && (r_rid[PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_BG) &&
          r_rid[PD_LD_IDX_LSB+SCRUB_IDX_BIT];
      wire b_mine = mem_b_vld[c] && (b_rid[PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_BG) &&
          b_rid[PD_LD_IDX_LSB+SCRUB_IDX_BIT];
      wire r_keep = r_mine && mem_r_corr[c] && !mem_r_poison[c];
      wire [SLOT_W-1:0] r_slot = r_rid[PD_LD_IDX_LSB+:SLOT_W];
      wire [SLOT_W-1:0] b_slot = b_rid[PD_LD_IDX_LSB+:SLOT_W];
      wire take = issue && (cand_chan_q == c);
      wire [SLOTS-1:0] busy = busy_q[c*SLOTS+:SLOTS];
      wire [SLOTS-1:0] take_mask = {{(SLOTS - 1) {1'b0}}, take} << pick_slot;
      wire [SLOTS-1:0] r_mask = {{(SLOTS - 1) {1'b0}}, r_mine && !r_keep} << r_slot;
      wire [SLOTS-1:0] b_mask = {{(SLOTS - 1) {1'b0}}, b_mine} << b_slot;
      reg [SLOT_W-1:0] free_slot;
      reg [CLINE_W-1:0] line_tbl[0:SLOTS-1];
      reg epoch_tbl[0:SLOTS-1];
      reg [HIDX_W-1:0] hidx_tbl[0:SLOTS-1];
      wire [SLOT_W-1:0] wb_slot;
      wire wb_empty;
      /* verilator lint_off UNUSEDSIGNAL */
      // the queue holds each slot at most once, so it never fills
      wire wb_full;
      wire [SLOT_W:0] wb_count;
      /* verilator lint_on UNUSEDSIGNAL */
      wire wb_load = !bg_wb_vld[c] || haz_wb_take[c];

      // lowest free slot
      always @(*) begin : b_free
        integer s;
        free_slot = {SLOT_W{1'b0}};
        for (s = SLOTS - 1; s >= 0; s = s - 1) begin
          if (!busy[s]) begin
            free_slot = s[SLOT_W-1:0];
          end
        end
      end

      assign room[c] = !(&busy);
      assign first_free[c*SLOT_W+:SLOT_W] = free_slot;

      // A slot is held from the send until its return, or until the B of
      // its write-back when the return is corrected.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q[c*SLOTS+:SLOTS] <= {SLOTS{1'b0}};
        end else begin
          busy_q[c*SLOTS+:SLOTS] <= (busy | take_mask) & ~r_mask & ~b_mask;
        end
      end

      always @(posedge clk) begin
        if (take) begin
          line_tbl[pick_slot]  <= cand_cline_q;
          epoch_tbl[pick_slot] <= rcfg_epoch;
        end
        if (r_keep) begin
          hidx_tbl[r_slot] <= mem_r_hidx[c*HIDX_W+:HIDX_W];
        end
      end

      // corrected data, read by pd_mem for the write-back
      pd_ram_1r1w #(
          .DEPTH(SLOTS),
          .WIDTH(DATA_W)
      ) u_data (
          .clk  (clk),
          .we   (r_keep),
          .waddr(r_slot),
          .wdata(mem_r_data[c*DATA_W+:DATA_W]),
          .re   (mem_wb_rd_vld[c]),
          .raddr(mem_wb_rd_slot[c*SLOT_W+:SLOT_W]),
          .rdata(bg_wb_rd_data[c*DATA_W+:DATA_W])
      );

      // write-back queue
      pd_fifo #(
          .DEPTH(SLOTS),
          .WIDTH(SLOT_W)
      ) u_wbq (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (r_keep),
          .push_data(r_slot),
          .pop      (wb_load && !wb_empty),
          .pop_data (wb_slot),
          .empty    (wb_empty),
          .full     (wb_full),
          .count    (wb_count)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bg_wb_vld[c] <= 1'b0;
        end else if (wb_load) begin
          bg_wb_vld[c] <= !wb_empty;
        end
      end

      always @(posedge clk) begin
        if (wb_load && !wb_empty) begin
          bg_wb_desc[c*LDW+:LDW] <= {LDW{1'b0}};
          bg_wb_desc[c*LDW+PD_LD_IDX_LSB+:SLOT_W] <= wb_slot;
          bg_wb_desc[c*LDW+PD_LD_IDX_LSB+SCRUB_IDX_BIT] <= 1'b1;
          bg_wb_desc[c*LDW+PD_LD_SRC_LSB+:PD_SRC_W] <= PD_SRC_BG;
          bg_wb_desc[c*LDW+PD_LD_OP_LSB+:LOP_W] <= PD_LOP_SCRUB_WB;
          bg_wb_desc[c*LDW+PD_LD_CLINE_LSB+:CLINE_W] <= line_tbl[wb_slot];
          bg_wb_desc[c*LDW+PD_LD_EPOCH] <= epoch_tbl[wb_slot];
          bg_wb_hidx[c*HIDX_W+:HIDX_W] <= hidx_tbl[wb_slot];
        end
      end

      // return events
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ret_s1[c]    <= 1'b0;
          corr_s1[c]   <= 1'b0;
          uncorr_s1[c] <= 1'b0;
        end else begin
          ret_s1[c]    <= r_mine;
          corr_s1[c]   <= r_keep;
          uncorr_s1[c] <= r_mine && mem_r_poison[c];
        end
      end
    end
  endgenerate

  // counters
  wire [1:0] ret_count = {1'b0, ret_s1[0]} + {1'b0, ret_s1[1]};
  wire [1:0] corr_count = {1'b0, corr_s1[0]} + {1'b0, corr_s1[1]};
  wire [1:0] uncorr_count = {1'b0, uncorr_s1[0]} + {1'b0, uncorr_s1[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scrub_reads  <= {COUNT_W{1'b0}};
      scrub_corr   <= {COUNT_W{1'b0}};
      scrub_uncorr <= {COUNT_W{1'b0}};
    end else begin
      scrub_reads  <= scrub_reads + {{(COUNT_W - 2) {1'b0}}, ret_count};
      scrub_corr   <= scrub_corr + {{(COUNT_W - 2) {1'b0}}, corr_count};
      scrub_uncorr <= scrub_uncorr + {{(COUNT_W - 2) {1'b0}}, uncorr_count};
    end
  end

  // status
  always @(*) begin : b_flight
    integer s;
    scrub_in_flight = {FLIGHT_W{1'b0}};
    for (s = 0; s < CHANS * SLOTS; s = s + 1) begin
      scrub_in_flight = scrub_in_flight + {{(FLIGHT_W - 1) {1'b0}}, busy_q[s]};
    end
  end

  assign scrub_active = scrub_en || (|busy_q);

endmodule
