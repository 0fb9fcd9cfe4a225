module pd_tel_host (
    clk,
    rst_n,
    now,
    req_vld,
    req_idx,
    req_op,
    dc_idx,
    dc_vld,
    dc_poison,
    ndc_vld,
    ndc_status,
    port_rst,
    held,
    snap,
    snap_words
);

  // shared sizes and encodings, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // cycle count shared by every host
  input wire [PD_TEL_TIME_W-1:0] now;

  // launch from pd_hin
  input wire req_vld;
  input wire [PD_TRK_W-1:0] req_idx;
  input wire [PD_OP_W-1:0] req_op;

  // completions at the port, the index one cycle ahead
  input wire [PD_TRK_W-1:0] dc_idx;
  input wire dc_vld;
  input wire dc_poison;
  input wire ndc_vld;
  input wire [PD_STATUS_W-1:0] ndc_status;
  input wire port_rst;

  // regulator holds: peak in bit 0, sustained in bit 1
  input wire [PD_QOS_HELD_W-1:0] held;

  // snapshot and clear, and the snapshot words in register order
  input wire snap;
  output wire [PD_TEL_SNAP_WORDS*PD_APB_DATA_W-1:0] snap_words;

  localparam CNT_W = 32;
  localparam TIME_W = PD_TEL_TIME_W;
  localparam SUM_HI_W = 16;
  localparam EVENTS = 8;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // event order, also the register order
  localparam EV_RD = 0;
  localparam EV_WR = 1;
  localparam EV_PWR = 2;
  localparam EV_ERR = 3;
  localparam EV_POISON = 4;
  localparam EV_LINES = 5;
  localparam EV_PEAK = 6;
  localparam EV_SUST = 7;

  // tap registers
  reg  [PD_TRK_W-1:0] dc_idx_q;
  reg  [  EVENTS-1:0] ev_s1;
  reg                 stamp_we_s1;
  reg  [PD_TRK_W-1:0] stamp_idx_s1;
  reg                 done_s1;
  reg  [PD_TRK_W-1:0] done_idx_s1;

  // a completion in the first cycle of a port reset does not reach the host
  wire                dc_seen = dc_vld && !port_rst;
  wire                ndc_seen = ndc_vld && !port_rst;

  wire [  EVENTS-1:0] ev_raw;
  assign ev_raw[EV_RD] = req_vld && (req_op == PD_OP_RD);
  assign ev_raw[EV_WR] = req_vld && (req_op == PD_OP_WR);
  assign ev_raw[EV_PWR] = req_vld && (req_op == PD_OP_PWR);
  assign ev_raw[EV_ERR] = ndc_seen && (ndc_status != PD_ST_OK);
  assign ev_raw[EV_POISON] = dc_seen && dc_poison;
  assign ev_raw[EV_LINES] = dc_seen;
  assign ev_raw[EV_PEAK] = held[0];
  assign ev_raw[EV_SUST] = held[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s1       <= {EVENTS{1'b0}};
      stamp_we_s1 <= 1'b0;
      done_s1     <= 1'b0;
    end else begin
      ev_s1       <= ev_raw;
      stamp_we_s1 <= ev_raw[EV_RD];
      done_s1     <= dc_seen;
    end
  end

  always @(posedge clk) begin
    dc_idx_q     <= dc_idx;
    stamp_idx_s1 <= req_idx;
    done_idx_s1  <= dc_idx_q;
  end

  // Launch timestamps by tracker index. The table covers every index the
  // field can name, so it stays on its macro when a port has fewer trackers.
  wire [TIME_W-1:0] stamp_rdata;

  pd_ram_1r1w #(
      .DEPTH(1 << PD_TRK_W),
      .WIDTH(TIME_W)
  ) u_stamp_ram (
      .clk  (clk),
      .we   (stamp_we_s1),
      .waddr(stamp_idx_s1),
      .wdata(now),
      .re   (done_s1),
      .raddr(done_idx_s1),
      .rdata(stamp_rdata)
  );

  // events wait for the timestamp read
  reg [EVENTS-1:0] ev_s2;
  reg [EVENTS-1:0] ev_s3;
  reg [EVENTS-1:0] ev_s4;
  reg [TIME_W-1:0] done_time_s2;
  reg [TIME_W-1:0] done_time_s3;
  reg [TIME_W-1:0] lat_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_s2 <= {EVENTS{1'b0}};
      ev_s3 <= {EVENTS{1'b0}};
      ev_s4 <= {EVENTS{1'b0}};
    end else begin
      ev_s2 <= ev_s1;
      ev_s3 <= ev_s2;
      ev_s4 <= ev_s3;
    end
  end

  always @(posedge clk) begin
    done_time_s2 <= now;
    done_time_s3 <= done_time_s2;
    lat_s4       <= done_time_s3 - stamp_rdata;
  end

  // event counters
  genvar e;
  generate
    for (e = 0; e < EVENTS; e = e + 1) begin : g_event
      reg  [CNT_W-1:0] live_q;
      reg  [CNT_W-1:0] snap_q;
      wire [CNT_W-1:0] live_inc = (live_q == CNT_MAX) ? CNT_MAX : live_q + 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          live_q <= {CNT_W{1'b0}};
          snap_q <= {CNT_W{1'b0}};
        end else if (snap) begin
          live_q <= {{(CNT_W - 1) {1'b0}}, ev_s4[e]};
          snap_q <= live_q;
        end else if (ev_s4[e]) begin
          live_q <= live_inc;
        end
      end

      assign snap_words[e*CNT_W+:CNT_W] = snap_q;
    end
  endgenerate

  // latency sum, the carry of the low half lands one cycle later
  reg  [   CNT_W-1:0] sum_lo_q;
  reg                 sum_carry_q;
  reg  [SUM_HI_W-1:0] sum_hi_q;
  reg  [  TIME_W-1:0] max_q;
  reg  [   CNT_W-1:0] snap_sum_lo_q;
  reg  [SUM_HI_W-1:0] snap_sum_hi_q;
  reg  [  TIME_W-1:0] snap_max_q;

  wire                lat_vld = ev_s4[EV_LINES];
  wire [     CNT_W:0] sum_lo_add = {1'b0, sum_lo_q} + {{(CNT_W + 1 - TIME_W) {1'b0}}, lat_s4};
  wire [SUM_HI_W-1:0] sum_hi_next = sum_hi_q + {{(SUM_HI_W - 1) {1'b0}}, sum_carry_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_lo_q      <= {CNT_W{1'b0}};
      sum_carry_q   <= 1'b0;
      sum_hi_q      <= {SUM_HI_W{1'b0}};
      max_q         <= {TIME_W{1'b0}};
      snap_sum_lo_q <= {CNT_W{1'b0}};
      snap_sum_hi_q <= {SUM_HI_W{1'b0}};
      snap_max_q    <= {TIME_W{1'b0}};
    end else if (snap) begin
      sum_lo_q      <= lat_vld ? {{(CNT_W - TIME_W) {1'b0}}, lat_s4} : {CNT_W{1'b0}};
      sum_carry_q   <= 1'b0;
      sum_hi_q      <= {SUM_HI_W{1'b0}};
      max_q         <= lat_vld ? lat_s4 : {TIME_W{1'b0}};
      snap_sum_lo_q <= sum_lo_q;
      snap_sum_hi_q <= sum_hi_next;
      snap_max_q    <= max_q;
    end else begin
      if (lat_vld) begin
        sum_lo_q <= sum_lo_add[CNT_W-1:0];
      end
      sum_carry_q <= lat_vld && sum_lo_add[CNT_W];
      sum_hi_q    <= sum_hi_next;
      if (lat_vld && (lat_s4 > max_q)) begin
        max_q <= lat_s4;
      end
    end
  end

  assign snap_words[8*CNT_W+:CNT_W]  = snap_sum_lo_q;
  assign snap_words[9*CNT_W+:CNT_W]  = {{(CNT_W - SUM_HI_W) {1'b0}}, snap_sum_hi_q};
  assign snap_words[10*CNT_W+:CNT_W] = {{(CNT_W - TIME_W) {1'b0}}, snap_max_q};

endmodule
