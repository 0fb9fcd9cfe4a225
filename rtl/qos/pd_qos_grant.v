module pd_qos_grant (
    clk,
    rst_n,
    head_rdy,
    head_desc,
    peak_one,
    peak_two,
    sust_one,
    sust_two,
    behind,
    restart,
    gnt,
    gnt_cnt,
    qos_bg_pop,
    qos_gnt_vld,
    qos_gnt_desc,
    haz_stop,
    sf_pass_vld,
    sf_pass_src,
    mem_b_vld,
    mem_b_rid,
    rsp_rd_retire_vld,
    rsp_rd_retire_src,
    qos_buf_pop,
    qos_load,
    qos_reg_held,
    csr_qos_weight,
    csr_qos_cap,
    csr_qos_park,
    csr_qos_load_thr
);

  /* verilator lint_off UNUSEDPARAM */
  // shared tables, of which this unit reads a few entries
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REQS = PD_REQS;
  localparam HOSTS = PD_HOSTS;
  localparam CHANS = PD_CHANS;
  localparam LDW = PD_LD_W;
  localparam SRC_W = PD_SRC_W;
  localparam CAP_W = PD_CAP_W;
  localparam PARK_W = PD_QOS_PARK_CNT_W;
  localparam CNT_W = PD_CHAN_CNT_W;
  localparam HELD_W = PD_QOS_HELD_W;
  localparam THRS = PD_LOAD_THRS;
  localparam LOAD_SUM_W = CAP_W + 1;
  localparam THR_W = PD_CAP_W;

  input wire clk;
  input wire rst_n;
  input wire [REQS*CHANS-1:0] head_rdy;
  input wire [REQS*CHANS*LDW-1:0] head_desc;
  input wire [REQS-1:0] peak_one;
  input wire [REQS-1:0] peak_two;
  input wire [REQS-1:0] sust_one;
  input wire [REQS-1:0] sust_two;
  input wire [REQS-1:0] behind;
  input wire [REQS-1:0] restart;
  output wire [CHANS*REQS-1:0] gnt;
  output wire [REQS*CNT_W-1:0] gnt_cnt;
  output reg qos_bg_pop;
  output reg [CHANS-1:0] qos_gnt_vld;
  output reg [CHANS*LDW-1:0] qos_gnt_desc;
  input wire [CHANS-1:0] haz_stop;
  input wire [CHANS-1:0] sf_pass_vld;
  input wire [CHANS*SRC_W-1:0] sf_pass_src;
  input wire [CHANS-1:0] mem_b_vld;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the source field of a write response releases a cap count
  input wire [CHANS*PD_RID_W-1:0] mem_b_rid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CHANS-1:0] rsp_rd_retire_vld;
  input wire [CHANS*SRC_W-1:0] rsp_rd_retire_src;
  output reg [HOSTS*CNT_W-1:0] qos_buf_pop;
  output reg [HOSTS*PD_LOAD_W-1:0] qos_load;
  output reg [HOSTS*HELD_W-1:0] qos_reg_held;
  input wire [REQS*PD_QOS_WEIGHT_W-1:0] csr_qos_weight;
  input wire [REQS*CHANS*CAP_W-1:0] csr_qos_cap;
  input wire [REQS*CHANS*PD_QOS_PARK_CNT_W-1:0] csr_qos_park;
  input wire [HOSTS*THRS*THR_W-1:0] csr_qos_load_thr;

  wire [       REQS*CHANS-1:0] cap_below;
  /* verilator lint_off UNUSEDSIGNAL */
  // the background requester has no load indicator
  wire [ REQS*CHANS*CAP_W-1:0] cap_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       REQS*CHANS-1:0] park_below;
  /* verilator lint_off UNUSEDSIGNAL */
  // park counts are read only by the bound checker
  wire [REQS*CHANS*PARK_W-1:0] park_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             REQS-1:0] credit;
  wire [             REQS-1:0] credit_next;
  wire [             REQS-1:0] borrow_next;
  wire [       REQS*CHANS-1:0] base;
  wire [       REQS*CHANS-1:0] elig;
  wire [             REQS-1:0] conf_one = peak_one & sust_one;
  wire [             REQS-1:0] conf_two = peak_two & sust_two & {1'b0, {HOSTS{1'b1}}};
  reg                          parity_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parity_q <= 1'b0;
    end else begin
      parity_q <= !parity_q;
    end
  end

  genvar r;
  genvar c;
  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_req
      assign gnt_cnt[r*CNT_W+:CNT_W] = {1'b0, gnt[r]} + {1'b0, gnt[REQS+r]};

      for (c = 0; c < CHANS; c = c + 1) begin : g_chan
        localparam RC = r * CHANS + c;
        localparam OTHER = r * CHANS + 1 - c;
        wire rd_retire = rsp_rd_retire_vld[c] && (rsp_rd_retire_src[c*SRC_W+:SRC_W] == r);
        wire wr_retire = mem_b_vld[c] && (mem_b_rid[c*PD_RID_W+PD_LD_SRC_LSB+:SRC_W] == r);
        wire passed = sf_pass_vld[c] && (sf_pass_src[c*SRC_W+:SRC_W] == r);

        pd_qos_cnt #(
            .WIDTH(CAP_W)
        ) u_cap (
            .clk  (clk),
            .rst_n(rst_n),
            .inc  (gnt[c*REQS+r]),
            .dec  ({1'b0, rd_retire} + {1'b0, wr_retire}),
            .limit(csr_qos_cap[RC*CAP_W+:CAP_W]),
            .count(cap_count[RC*CAP_W+:CAP_W]),
            .below(cap_below[RC])
        );

        pd_qos_cnt #(
            .WIDTH(PARK_W)
        ) u_park (
            .clk  (clk),
            .rst_n(rst_n),
            .inc  (gnt[c*REQS+r]),
            .dec  ({1'b0, passed}),
            .limit(csr_qos_park[RC*PARK_W+:PARK_W]),
            .count(park_count[RC*PARK_W+:PARK_W]),
            .below(park_below[RC])
        );

        // a requester that may take only one more grant this cycle is offered to one
        // channel, alternating by cycle when it waits on both
        assign base[RC] = head_rdy[RC] && cap_below[RC] && park_below[RC] && !haz_stop[c];
        assign elig[RC] = base[RC] &&
            (conf_two[r] || (conf_one[r] && (!base[OTHER] || (parity_q == c))));
      end
    end

    for (c = 0; c < CHANS; c = c + 1) begin : g_lane
      wire    [REQS-1:0] lane_elig;
      reg     [ LDW-1:0] lane_desc;
      integer            i;

      for (r = 0; r < REQS; r = r + 1) begin : g_pick
        assign lane_elig[r] = elig[r*CHANS+c];
      end

      pd_qos_arb #(
          .REQS(REQS)
      ) u_arb (
          .clk        (clk),
          .rst_n      (rst_n),
          .elig       (lane_elig),
          .behind     (behind),
          .credit     (credit),
          .credit_next(credit_next),
          .borrow_next(borrow_next),
          .gnt        (gnt[c*REQS+:REQS])
      );

      always @(*) begin
        lane_desc = {LDW{1'b0}};
        for (i = 0; i < REQS; i = i + 1) begin
          lane_desc = lane_desc | ({LDW{gnt[c*REQS+i]}} & head_desc[(i*CHANS+c)*LDW+:LDW]);
        end
      end

      always @(posedge clk) begin
        qos_gnt_desc[c*LDW+:LDW] <= lane_desc;
      end
    end
  endgenerate

  // deficit-weighted shares over both channels
  wire [REQS-1:0] elig_any;

  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_any
      assign elig_any[r] = elig[r*CHANS] || elig[r*CHANS+1];
    end
  endgenerate

  pd_qos_dwrr #(
      .REQS(REQS)
  ) u_dwrr (
      .clk        (clk),
      .rst_n      (rst_n),
      .elig_any   (elig_any),
      .weight     (csr_qos_weight),
      .gnt_cnt    (gnt_cnt),
      .restart    (restart),
      .credit     (credit),
      .credit_next(credit_next),
      .borrow_next(borrow_next)
  );

  // grant outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qos_gnt_vld <= {CHANS{1'b0}};
      qos_buf_pop <= {HOSTS * CNT_W{1'b0}};
      qos_bg_pop  <= 1'b0;
    end else begin
      qos_gnt_vld <= {|gnt[REQS+:REQS], |gnt[0+:REQS]};
      qos_buf_pop <= gnt_cnt[0+:HOSTS*CNT_W];
      qos_bg_pop  <= gnt_cnt[HOSTS*CNT_W+:CNT_W] != {CNT_W{1'b0}};
    end
  end

  // load indicator
  reg [LOAD_SUM_W-1:0] load_sum_q[0:HOSTS-1];
  reg [     HOSTS-1:0] held_q;

  generate
    for (r = 0; r < HOSTS; r = r + 1) begin : g_load
      wire [LOAD_SUM_W-1:0] sum = {1'b0, cap_count[(r*CHANS)*CAP_W+:CAP_W]} +
                                  {1'b0, cap_count[(r*CHANS+1)*CAP_W+:CAP_W]};
      wire [THR_W-1:0] thr1 = csr_qos_load_thr[(r*THRS)*THR_W+:THR_W];
      wire [THR_W-1:0] thr2 = csr_qos_load_thr[(r*THRS+1)*THR_W+:THR_W];
      wire [THR_W-1:0] thr3 = csr_qos_load_thr[(r*THRS+2)*THR_W+:THR_W];
      wire reach1 = load_sum_q[r] >= {1'b0, thr1};
      wire reach2 = load_sum_q[r] >= {1'b0, thr2};
      wire reach3 = load_sum_q[r] >= {1'b0, thr3};
      wire [PD_LOAD_W-1:0] level = {1'b0, reach1} + {1'b0, reach2} + {1'b0, reach3};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          load_sum_q[r] <= {LOAD_SUM_W{1'b0}};
          held_q[r] <= 1'b0;
          qos_load[r*PD_LOAD_W+:PD_LOAD_W] <= {PD_LOAD_W{1'b0}};
        end else begin
          load_sum_q[r] <= sum;
          held_q[r] <= (head_rdy[r*CHANS] || head_rdy[r*CHANS+1]) && !conf_one[r];
          qos_load[r*PD_LOAD_W+:PD_LOAD_W] <= (held_q[r] && !level[1]) ? 2'd2 : level;
        end
      end
    end
  endgenerate

  // regulator holds for telemetry
  generate
    for (r = 0; r < HOSTS; r = r + 1) begin : g_held
      wire open_head = base[r*CHANS] || base[r*CHANS+1];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          qos_reg_held[r*HELD_W+:HELD_W] <= {HELD_W{1'b0}};
        end else begin
          qos_reg_held[r*HELD_W]   <= open_head && !peak_one[r];
          qos_reg_held[r*HELD_W+1] <= open_head && !sust_one[r];
        end
      end
    end
  endgenerate

endmodule
