module pd_bg_log (
    clk,
    rst_n,
    csr_chan_gran,
    mem_r_vld,
    mem_r_rid,
    mem_r_line,
    mem_r_poison,
    mem_r_corr,
    mem_r_drop,
    mem_r_drop_id,
    mem_r_drop_last,
    mem_b_vld,
    mem_b_rid,
    mem_b_line,
    mem_b_err,
    mem_b_drop,
    sf_to_vld,
    sf_to_hosts,
    log_rev_req,
    log_rev_addr,
    log_rev_gnt,
    map_rev_rdata,
    bg_xlt_vld,
    bg_xlt_host,
    bg_xlt_dpa_line,
    dec_bg_xlt_vld,
    dec_bg_xlt_hit,
    dec_bg_xlt_line,
    bg_err_event,
    bg_fm_event,
    log_reg_req,
    log_reg_we,
    log_reg_addr,
    log_reg_wdata,
    log_reg_strb,
    log_reg_done,
    log_reg_rdata,
    log_reg_err
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam CHANS = PD_CHANS;
  localparam HOSTS = PD_HOSTS;
  localparam HOST_W = PD_HOST_W;
  localparam RID_W = PD_RID_W;
  localparam SRC_W = PD_SRC_W;
  localparam CLINE_W = PD_CLINE_W;
  localparam PLINE_W = PD_PLINE_W;
  localparam HLINE_W = PD_HLINE_W;
  localparam BLK_W = PD_BLK_W;
  localparam REV_W = PD_REV_W;
  localparam BLK_LINE_W = PLINE_W - BLK_W;
  localparam OFF_W = PD_LINE_OFF_W;
  localparam ADDR_W = 8;
  localparam GRAN_W = PD_CHAN_GRAN_W;
  localparam POS_W = 4;
  localparam [POS_W-1:0] CHAN_POS_MIN = 4'd2;

  // log entry fields
  localparam KIND_W = 3;
  localparam INFO_W = 4;

  // capture sources: read returns of each channel, write responses of each
  // channel, then snoop time-outs
  localparam LINE_SRCS = 2 * CHANS;
  localparam SRCS = LINE_SRCS + 1;
  localparam SRC_TO = LINE_SRCS;
  localparam [SRCS-1:0] SRC_ONE = 1;
  localparam CAP_DEPTH = PD_ERRLOG_CAPQ_DEPTH;
  localparam CAP_CNT_W = $clog2(CAP_DEPTH + 1);
  localparam CAP_INFO_LSB = CLINE_W;
  localparam CAP_KIND_LSB = CLINE_W + INFO_W;
  localparam CAP_W = CLINE_W + INFO_W + KIND_W;

  // logs: one per host, then the fabric manager's
  localparam LOGS = HOSTS + 1;
  localparam LOG_FM = HOSTS;
  localparam LOG_DEPTH = PD_ERRLOG_DEPTH;
  localparam LOG_CNT_W = $clog2(LOG_DEPTH + 1);
  localparam OVF_W = 16;
  localparam INC_W = 3;

  // register offsets and fields
  localparam [3:0] REG_LOG_FIRST = 4'h4;
  localparam [1:0] REG_HEAD = 2'd0;
  localparam [1:0] REG_ADDR_LO = 2'd1;
  localparam [1:0] REG_ADDR_HI = 2'd2;
  localparam [1:0] REG_CTRL = 2'd3;
  localparam HEAD_KIND_LSB = 1;
  localparam HEAD_INFO_LSB = 4;
  localparam HEAD_AVALID = 8;
  localparam HEAD_COUNT_LSB = 12;
  localparam HEAD_OVF_LSB = 16;
  localparam CTRL_POP = 0;
  localparam CTRL_CLEAR_OVF = 1;
  localparam LO_LINE_W = 32 - OFF_W;

  // routing states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_LINE = 3'd1;
  localparam [ST_W-1:0] ST_FM = 3'd2;
  localparam [ST_W-1:0] ST_REV = 3'd3;
  localparam [ST_W-1:0] ST_REV_WAIT = 3'd4;
  localparam [ST_W-1:0] ST_CHECK = 3'd5;
  localparam [ST_W-1:0] ST_XLT = 3'd6;
  localparam [ST_W-1:0] ST_DRAIN = 3'd7;

  input wire clk;
  input wire rst_n;
  input wire [GRAN_W-1:0] csr_chan_gran;
  input wire [CHANS-1:0] mem_r_vld;
  input wire [CHANS*RID_W-1:0] mem_r_rid;
  input wire [CHANS*CLINE_W-1:0] mem_r_line;
  input wire [CHANS-1:0] mem_r_poison;
  input wire [CHANS-1:0] mem_r_corr;
  input wire [CHANS-1:0] mem_r_drop;
  input wire [CHANS-1:0] mem_r_drop_id;
  input wire [CHANS-1:0] mem_r_drop_last;
  input wire [CHANS-1:0] mem_b_vld;
  input wire [CHANS*RID_W-1:0] mem_b_rid;
  input wire [CHANS*CLINE_W-1:0] mem_b_line;
  input wire [CHANS-1:0] mem_b_err;
  input wire [CHANS-1:0] mem_b_drop;
  input wire sf_to_vld;
  input wire [HOSTS-1:0] sf_to_hosts;
  output reg log_rev_req;
  output wire [BLK_W-1:0] log_rev_addr;
  input wire log_rev_gnt;
  input wire [REV_W-1:0] map_rev_rdata;
  output reg bg_xlt_vld;
  output reg [HOST_W-1:0] bg_xlt_host;
  output reg [PLINE_W-1:0] bg_xlt_dpa_line;
  input wire dec_bg_xlt_vld;
  input wire dec_bg_xlt_hit;
  input wire [HLINE_W-1:0] dec_bg_xlt_line;
  output reg [HOSTS-1:0] bg_err_event;
  output reg bg_fm_event;
  input wire log_reg_req;
  input wire log_reg_we;
  input wire [ADDR_W-1:0] log_reg_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the two action bits of ERRLOG_CTRL and their byte strobe are used
  input wire [PD_APB_DATA_W-1:0] log_reg_wdata;
  input wire [PD_APB_STRB_W-1:0] log_reg_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg log_reg_done;
  output reg [PD_APB_DATA_W-1:0] log_reg_rdata;
  output reg log_reg_err;

  genvar g;

  // event classification
  reg [SRCS-1:0] cap_vld_s1;
  reg [LINE_SRCS*CAP_W-1:0] cap_data_s1;
  reg [HOSTS-1:0] to_hosts_s1;
  reg [SRCS-1:0] cap_vld;
  reg [LINE_SRCS*CAP_W-1:0] cap_data;

  always @(*) begin : b_classify
    integer c;
    reg [RID_W-1:0] read_rid;
    reg scrub;
    reg [KIND_W-1:0] kind;
    for (c = 0; c < CHANS; c = c + 1) begin
      read_rid = mem_r_rid[c*RID_W+:RID_W];
      scrub = (read_rid[PD_LD_SRC_LSB+:SRC_W] == PD_SRC_BG) && read_rid[PD_LD_IDX_LSB+PD_IDX_SCRUB];
      if (!scrub) begin
        kind = PD_ERR_READ_POISON;
      end else if (mem_r_poison[c]) begin
        kind = PD_ERR_SCRUB_UNCORR;
      end else begin
        kind = PD_ERR_SCRUB_CORR;
      end
      cap_vld[c] = mem_r_vld[c] && (mem_r_poison[c] || (scrub && mem_r_corr[c]));
      cap_vld[CHANS+c] = mem_b_vld[c] && mem_b_err[c];
      cap_data[c*CAP_W+:CAP_W] = {
        kind, 1'b0, read_rid[PD_LD_SRC_LSB+:SRC_W], mem_r_line[c*CLINE_W+:CLINE_W]
      };
      cap_data[(CHANS+c)*CAP_W+:CAP_W] = {
        PD_ERR_WRITE, 1'b0, mem_b_rid[c*RID_W+PD_LD_SRC_LSB+:SRC_W], mem_b_line[c*CLINE_W+:CLINE_W]
      };

      // a dropped beat comes in place of its return, so it never meets one
      if (mem_r_drop[c]) begin
        cap_vld[c] = 1'b1;
        cap_data[c*CAP_W+:CAP_W] = {
          PD_ERR_MEM_PROTO, mem_r_drop_last[c], mem_r_drop_id[c], 1'b0, c[0], {CLINE_W{1'b0}}
        };
      end
      if (mem_b_drop[c]) begin
        cap_vld[CHANS+c] = 1'b1;
        cap_data[(CHANS+c)*CAP_W+:CAP_W] = {PD_ERR_MEM_PROTO, 2'b01, 1'b1, c[0], {CLINE_W{1'b0}}};
      end
    end
    cap_vld[SRC_TO] = sf_to_vld;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_vld_s1 <= {SRCS{1'b0}};
    end else begin
      cap_vld_s1 <= cap_vld;
    end
  end

  always @(posedge clk) begin
    cap_data_s1 <= cap_data;
    to_hosts_s1 <= sf_to_hosts;
  end

  // capture queues
  wire [SRCS-1:0] cap_empty;
  wire [SRCS-1:0] cap_full;
  wire [SRCS-1:0] cap_pop;
  wire [LINE_SRCS*CAP_W-1:0] cap_head;
  wire [HOSTS-1:0] to_head;
  wire [SRCS-1:0] cap_lost = cap_vld_s1 & cap_full & ~cap_pop;

  generate
    for (g = 0; g < LINE_SRCS; g = g + 1) begin : g_cap
      wire [CAP_CNT_W-1:0] count;

      pd_fifo #(
          .DEPTH(CAP_DEPTH),
          .WIDTH(CAP_W)
      ) u_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (cap_vld_s1[g]),
          .push_data(cap_data_s1[g*CAP_W+:CAP_W]),
          .pop      (cap_pop[g]),
          .pop_data (cap_head[g*CAP_W+:CAP_W]),
          .empty    (cap_empty[g]),
          .full     (cap_full[g]),
          .count    (count)
      );
    end
  endgenerate

  wire [CAP_CNT_W-1:0] to_count;

  pd_fifo #(
      .DEPTH(CAP_DEPTH),
      .WIDTH(HOSTS)
  ) u_to_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (cap_vld_s1[SRC_TO]),
      .push_data(to_hosts_s1),
      .pop      (cap_pop[SRC_TO]),
      .pop_data (to_head),
      .empty    (cap_empty[SRC_TO]),
      .full     (cap_full[SRC_TO]),
      .count    (to_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // occupancy is read from empty and full
  wire [SRCS*CAP_CNT_W-1:0] unused_cap_count;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (g = 0; g < LINE_SRCS; g = g + 1) begin : g_cap_count
      assign unused_cap_count[g*CAP_CNT_W+:CAP_CNT_W] = g_cap[g].count;
    end
  endgenerate
  assign unused_cap_count[SRC_TO*CAP_CNT_W+:CAP_CNT_W] = to_count;

  // round-robin pick of the next event
  reg  [ST_W-1:0] route_state;
  reg  [SRCS-1:0] rr_mask;
  reg  [SRCS-1:0] pick;
  wire [SRCS-1:0] ready = ~cap_empty;
  wire [SRCS-1:0] ready_high = ready & rr_mask;
  wire [SRCS-1:0] pick_from = (ready_high != {SRCS{1'b0}}) ? ready_high : ready;

  always @(*) begin : b_pick
    integer s;
    pick = {SRCS{1'b0}};
    for (s = SRCS - 1; s >= 0; s = s - 1) begin
      if (pick_from[s]) begin
        pick = {SRCS{1'b0}};
        pick[s] = 1'b1;
      end
    end
  end

  wire take = (route_state == ST_IDLE) && (ready != {SRCS{1'b0}});
  wire [SRCS-1:0] pick_at_or_below = pick | (pick - SRC_ONE);
  assign cap_pop = take ? pick : {SRCS{1'b0}};

  reg [CAP_W-1:0] pick_data;
  reg pick_chan;

  always @(*) begin : b_pick_data
    integer s;
    pick_data = {CAP_W{1'b0}};
    pick_chan = 1'b0;
    for (s = 0; s < LINE_SRCS; s = s + 1) begin
      if (pick[s]) begin
        pick_data = cap_head[s*CAP_W+:CAP_W];
        pick_chan = (s % CHANS) != 0;
      end
    end
  end

  // event under routing
  reg [KIND_W-1:0] ev_kind;
  reg [INFO_W-1:0] ev_info;
  reg [CLINE_W-1:0] ev_cline;
  reg ev_chan;
  reg ev_timeout;
  reg [PLINE_W-1:0] ev_pool;
  reg [REV_W-1:0] rev_q;
  reg [HOSTS-1:0] pend_hosts;
  reg rev_gnt_s1;
  reg rev_gnt_s2;
  reg [HOSTS-1:0] xlt_pick;
  reg [HOST_W-1:0] xlt_pick_host;
  reg [BLK_W-1:0] xlt_pick_block;

  // a memory protocol event has no line, so it is routed as a time-out is
  wire pick_proto = (pick_data[CAP_KIND_LSB+:KIND_W] == PD_ERR_MEM_PROTO);

  always @(posedge clk) begin
    if (take) begin
      ev_timeout <= pick[SRC_TO] || pick_proto;
      ev_chan <= pick_chan;
      ev_cline <= pick_data[CLINE_W-1:0];
      if (pick[SRC_TO]) begin
        ev_kind <= PD_ERR_SNP_TIMEOUT;
        ev_info <= to_head;
      end else begin
        ev_kind <= pick_data[CAP_KIND_LSB+:KIND_W];
        ev_info <= pick_data[CAP_INFO_LSB+:INFO_W];
      end
    end
  end

  // channel bit at pool line bit 2 + csr_chan_gran
  wire [POS_W-1:0] chan_pos = CHAN_POS_MIN + {1'b0, csr_chan_gran};
  wire [PLINE_W-1:0] pos_high = {{(PLINE_W - 1) {1'b1}}, 1'b0} << chan_pos;
  wire [PLINE_W-1:0] pos_low = ~({PLINE_W{1'b1}} << chan_pos);
  wire [PLINE_W-1:0] pos_chan = {{(PLINE_W - 1) {1'b0}}, ev_chan} << chan_pos;
  wire [PLINE_W-1:0] pool_line = ({ev_cline, 1'b0} & pos_high) |
      ({1'b0, ev_cline} & pos_low) | pos_chan;

  always @(posedge clk) begin
    if (route_state == ST_LINE) begin
      ev_pool <= pool_line;
    end
    if (rev_gnt_s2) begin
      rev_q <= map_rev_rdata;
    end
  end

  assign log_rev_addr = ev_pool[PLINE_W-1-:BLK_W];

  // hosts reported: valid bits of an owned or shared block
  wire [2:0] rev_state = rev_q[PD_REV_STATE_LSB+:3];
  wire rev_mapped = (rev_state == PD_BLK_OWNED) || (rev_state == PD_BLK_SHARED);
  wire [HOSTS-1:0] rev_hosts = rev_mapped ? rev_q[PD_REV_HVALID_LSB+:HOSTS] : {HOSTS{1'b0}};

  always @(*) begin : b_xlt_pick
    integer h;
    xlt_pick = {HOSTS{1'b0}};
    xlt_pick_host = {HOST_W{1'b0}};
    xlt_pick_block = {BLK_W{1'b0}};
    for (h = HOSTS - 1; h >= 0; h = h - 1) begin
      if (pend_hosts[h]) begin
        xlt_pick = {HOSTS{1'b0}};
        xlt_pick[h] = 1'b1;
        xlt_pick_host = h[HOST_W-1:0];
        xlt_pick_block = rev_q[PD_REV_HBLK_LSB+h*BLK_W+:BLK_W];
      end
    end
  end

  // translations in flight, results three cycles after the request
  reg [2:0] xlt_vld_pipe;
  reg [3*HOST_W-1:0] xlt_host_pipe;
  wire xlt_busy = bg_xlt_vld || (xlt_vld_pipe != 3'd0);
  wire xlt_ret = xlt_vld_pipe[2] && dec_bg_xlt_vld;
  wire [HOST_W-1:0] xlt_ret_host = xlt_host_pipe[2*HOST_W+:HOST_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_vld_pipe <= 3'd0;
    end else begin
      xlt_vld_pipe <= {xlt_vld_pipe[1:0], bg_xlt_vld};
    end
  end

  always @(posedge clk) begin
    xlt_host_pipe <= {xlt_host_pipe[0+:2*HOST_W], bg_xlt_host};
  end

  // routing, one event at a time
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_state <= ST_IDLE;
      rr_mask <= {SRCS{1'b1}};
      log_rev_req <= 1'b0;
      rev_gnt_s1 <= 1'b0;
      rev_gnt_s2 <= 1'b0;
      pend_hosts <= {HOSTS{1'b0}};
      bg_xlt_vld <= 1'b0;
    end else begin
      rev_gnt_s1 <= log_rev_req && log_rev_gnt;
      rev_gnt_s2 <= rev_gnt_s1;
      bg_xlt_vld <= 1'b0;
      case (route_state)
        ST_IDLE: begin
          if (take) begin
            route_state <= ST_LINE;
            rr_mask <= ~pick_at_or_below;
          end
        end
        ST_LINE: begin
          route_state <= ST_FM;
        end
        ST_FM: begin
          if (ev_timeout) begin
            route_state <= ST_IDLE;
          end else begin
            route_state <= ST_REV;
            log_rev_req <= 1'b1;
          end
        end
        ST_REV: begin
          if (log_rev_gnt) begin
            route_state <= ST_REV_WAIT;
            log_rev_req <= 1'b0;
          end
        end
        ST_REV_WAIT: begin
          if (rev_gnt_s2) begin
            route_state <= ST_CHECK;
          end
        end
        ST_CHECK: begin
          route_state <= ST_XLT;
          pend_hosts  <= rev_hosts;
        end
        ST_XLT: begin
          if (pend_hosts == {HOSTS{1'b0}}) begin
            route_state <= ST_DRAIN;
          end else begin
            bg_xlt_vld <= 1'b1;
            pend_hosts <= pend_hosts & ~xlt_pick;
          end
        end
        default: begin
          if (!xlt_busy) begin
            route_state <= ST_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (route_state == ST_XLT) begin
      bg_xlt_host <= xlt_pick_host;
      bg_xlt_dpa_line <= {xlt_pick_block, ev_pool[BLK_LINE_W-1:0]};
    end
  end

  // reports: the fabric manager's from the event, a host's from its translation
  reg res_vld;
  reg [HOST_W-1:0] res_host;
  reg res_hit;
  reg [HLINE_W-1:0] res_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_vld <= 1'b0;
    end else begin
      res_vld <= xlt_ret;
    end
  end

  always @(posedge clk) begin
    if (xlt_ret) begin
      res_host <= xlt_ret_host;
      res_hit  <= dec_bg_xlt_hit;
      res_line <= dec_bg_xlt_hit ? dec_bg_xlt_line : {HLINE_W{1'b0}};
    end
  end

  wire fm_push = (route_state == ST_FM);
  wire [PLINE_W-1:0] fm_line = ev_timeout ? {PLINE_W{1'b0}} : ev_pool;
  reg [LOGS-1:0] log_push;

  always @(*) begin : b_log_push
    integer h;
    for (h = 0; h < HOSTS; h = h + 1) begin
      log_push[h] = res_vld && (res_host == h[HOST_W-1:0]);
    end
    log_push[LOG_FM] = fm_push;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_err_event <= {HOSTS{1'b0}};
      bg_fm_event  <= 1'b0;
    end else begin
      bg_err_event <= log_push[HOSTS-1:0];
      bg_fm_event  <= log_push[LOG_FM];
    end
  end

  // register decode
  wire [3:0] reg_log_sel = log_reg_addr[7:4] - REG_LOG_FIRST;
  wire [1:0] reg_index = log_reg_addr[3:2];
  wire reg_log_ok = (log_reg_addr[7:4] >= REG_LOG_FIRST) &&
      (reg_log_sel <= LOG_FM[3:0]) && (log_reg_addr[1:0] == 2'b00);
  wire reg_ctrl = reg_log_ok && (reg_index == REG_CTRL);
  wire reg_write_act = log_reg_req && log_reg_we && reg_ctrl && log_reg_strb[0];
  reg [LOGS-1:0] log_pop;
  reg [LOGS-1:0] log_clear;

  always @(*) begin : b_ctrl
    integer l;
    for (l = 0; l < LOGS; l = l + 1) begin
      log_pop[l]   = reg_write_act && (reg_log_sel == l[3:0]) && log_reg_wdata[CTRL_POP];
      log_clear[l] = reg_write_act && (reg_log_sel == l[3:0]) && log_reg_wdata[CTRL_CLEAR_OVF];
    end
  end

  // the lost captures of one cycle count in the fabric manager's log a cycle later
  reg [ SRCS-1:0] cap_lost_q;
  reg [INC_W-1:0] lost_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_lost_q <= {SRCS{1'b0}};
    end else begin
      cap_lost_q <= cap_lost;
    end
  end

  always @(*) begin : b_lost_count
    integer s;
    lost_count = {INC_W{1'b0}};
    for (s = 0; s < SRCS; s = s + 1) begin
      lost_count = lost_count + {{(INC_W - 1) {1'b0}}, cap_lost_q[s]};
    end
  end

  // logs and their register words
  wire [LOGS*32-1:0] word_head;
  wire [LOGS*32-1:0] word_lo;
  wire [LOGS*32-1:0] word_hi;
  wire [LOGS-1:0] log_full;
  wire [LOGS-1:0] log_empty;

  generate
    for (g = 0; g < LOGS; g = g + 1) begin : g_log
      localparam LINE_W = (g == LOG_FM) ? PLINE_W : HLINE_W;
      localparam ENT_W = KIND_W + INFO_W + 1 + LINE_W;
      localparam HI_W = LINE_W - LO_LINE_W;

      wire [ENT_W-1:0] push_data;
      wire [ENT_W-1:0] head;
      wire [LOG_CNT_W-1:0] count;
      reg [OVF_W-1:0] overflow;

      if (g == LOG_FM) begin : g_fm_data
        assign push_data = {ev_kind, ev_info, !ev_timeout, fm_line};
      end else begin : g_host_data
        assign push_data = {ev_kind, ev_info, res_hit, res_line};
      end

      pd_fifo #(
          .DEPTH(LOG_DEPTH),
          .WIDTH(ENT_W)
      ) u_log (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (log_push[g]),
          .push_data(push_data),
          .pop      (log_pop[g]),
          .pop_data (head),
          .empty    (log_empty[g]),
          .full     (log_full[g]),
          .count    (count)
      );

      // saturating overflow count, a drop in the cycle of a clear counts after it
      wire drop = log_push[g] && log_full[g] && !log_pop[g];
      wire [INC_W-1:0] inc = (g == LOG_FM) ? lost_count + {{(INC_W - 1) {1'b0}}, drop} :
          {{(INC_W - 1) {1'b0}}, drop};
      wire [OVF_W-1:0] base = log_clear[g] ? {OVF_W{1'b0}} : overflow;
      wire [OVF_W:0] sum = {1'b0, base} + {{(OVF_W + 1 - INC_W) {1'b0}}, inc};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          overflow <= {OVF_W{1'b0}};
        end else begin
          overflow <= sum[OVF_W] ? {OVF_W{1'b1}} : sum[OVF_W-1:0];
        end
      end

      wire held = !log_empty[g];
      wire [LINE_W-1:0] line = held ? head[LINE_W-1:0] : {LINE_W{1'b0}};
      reg [31:0] head_word;

      always @(*) begin
        head_word = 32'd0;
        head_word[0] = held;
        if (held) begin
          head_word[HEAD_KIND_LSB+:KIND_W] = head[ENT_W-1-:KIND_W];
          head_word[HEAD_INFO_LSB+:INFO_W] = head[LINE_W+1+:INFO_W];
          head_word[HEAD_AVALID] = head[LINE_W];
        end
        head_word[HEAD_COUNT_LSB+:LOG_CNT_W] = count;
        head_word[HEAD_OVF_LSB+:OVF_W] = overflow;
      end

      assign word_head[g*32+:32] = head_word;
      assign word_lo[g*32+:32]   = {line[LO_LINE_W-1:0], {OFF_W{1'b0}}};
      assign word_hi[g*32+:32]   = {{(32 - HI_W) {1'b0}}, line[LINE_W-1-:HI_W]};
    end
  endgenerate

  // register answer, one cycle after the request
  reg [31:0] read_data;

  always @(*) begin : b_read
    integer l;
    read_data = 32'd0;
    for (l = 0; l < LOGS; l = l + 1) begin
      if (reg_log_sel == l[3:0]) begin
        case (reg_index)
          REG_HEAD: read_data = word_head[l*32+:32];
          REG_ADDR_LO: read_data = word_lo[l*32+:32];
          REG_ADDR_HI: read_data = word_hi[l*32+:32];
          default: read_data = 32'd0;
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      log_reg_done  <= 1'b0;
      log_reg_err   <= 1'b0;
      log_reg_rdata <= 32'd0;
    end else begin
      log_reg_done <= log_reg_req;
      log_reg_err  <= log_reg_req && (log_reg_we ? !reg_ctrl : (!reg_log_ok || reg_ctrl));
      if (log_reg_req) begin
        log_reg_rdata <= (log_reg_we || !reg_log_ok) ? 32'd0 : read_data;
      end
    end
  end

endmodule
