module pd_tel (
    clk,
    rst_n,
    hin_req_vld,
    hin_req_idx,
    hin_req_op,
    rsp_dc_idx,
    host_dc_vld,
    host_dc_poison,
    host_ndc_vld,
    host_ndc_status,
    qos_reg_held,
    hin_port_rst,
    sf_iss_vld,
    sf_iss_desc,
    csr_tel_req,
    csr_tel_we,
    csr_tel_addr,
    csr_tel_wdata,
    csr_tel_strb,
    tel_csr_done,
    tel_csr_rdata,
    tel_csr_err
);

  // shared sizes and encodings, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // launches and completions per host
  input wire [PD_HOSTS-1:0] hin_req_vld;
  input wire [PD_HOSTS*PD_TRK_W-1:0] hin_req_idx;
  input wire [PD_HOSTS*PD_OP_W-1:0] hin_req_op;
  input wire [PD_HOSTS*PD_TRK_W-1:0] rsp_dc_idx;
  input wire [PD_HOSTS-1:0] host_dc_vld;
  input wire [PD_HOSTS-1:0] host_dc_poison;
  input wire [PD_HOSTS-1:0] host_ndc_vld;
  input wire [PD_HOSTS*PD_STATUS_W-1:0] host_ndc_status;
  input wire [PD_HOSTS*PD_QOS_HELD_W-1:0] qos_reg_held;
  input wire [PD_HOSTS-1:0] hin_port_rst;

  // requests leaving the filter per channel
  input wire [PD_CHANS-1:0] sf_iss_vld;
  input wire [PD_CHANS*PD_LD_W-1:0] sf_iss_desc;

  // register access from pd_csr
  input wire csr_tel_req;
  input wire csr_tel_we;
  input wire [PD_TEL_REG_ADDR_W-1:0] csr_tel_addr;
  input wire [PD_APB_DATA_W-1:0] csr_tel_wdata;
  input wire [PD_APB_STRB_W-1:0] csr_tel_strb;
  output reg tel_csr_done;
  output reg [PD_APB_DATA_W-1:0] tel_csr_rdata;
  output reg tel_csr_err;

  localparam H = PD_HOSTS;
  localparam C = PD_CHANS;
  localparam LDW = PD_LD_W;
  localparam TIME_W = PD_TEL_TIME_W;
  localparam WORDS = PD_TEL_SNAP_WORDS;
  localparam HOT = PD_TEL_HOT;
  localparam PAGE_W = PD_TEL_PAGE_W;
  localparam EST_W = PD_TEL_CNT_W;

  // register offsets in the telemetry region
  localparam [9:0] A_CMD = 10'h000;
  localparam [9:0] A_STATUS = 10'h004;
  localparam [9:0] A_THRESH = 10'h008;
  localparam [9:0] A_DECAY = 10'h00C;
  localparam [9:0] A_QUERY = 10'h010;
  localparam [9:0] A_EST = 10'h014;
  localparam [1:0] BLOCK_HOST = 2'd1;
  localparam [1:0] BLOCK_HOT = 2'd2;

  // command bits
  localparam CMD_SNAP = 0;
  localparam CMD_CLEAR = 1;
  localparam CMD_HALVE = 2;

  // query register fields
  localparam QUERY_CHAN = 28;

  // cycle count for latency
  reg [TIME_W-1:0] now_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= {TIME_W{1'b0}};
    end else begin
      now_q <= now_q + 1'b1;
    end
  end

  // access register
  reg        acc_q;
  reg        acc_we_q;
  reg [ 9:0] acc_addr_q;
  reg [31:0] acc_wdata_q;
  reg [ 3:0] acc_strb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= 1'b0;
    end else begin
      acc_q <= csr_tel_req;
    end
  end

  always @(posedge clk) begin
    if (csr_tel_req) begin
      acc_we_q    <= csr_tel_we;
      acc_addr_q  <= csr_tel_addr;
      acc_wdata_q <= csr_tel_wdata;
      acc_strb_q  <= csr_tel_strb;
    end
  end

  // address decode
  wire [1:0] block_sel = acc_addr_q[9:8];
  wire at_cmd = (acc_addr_q == A_CMD);
  wire at_status = (acc_addr_q == A_STATUS);
  wire at_thresh = (acc_addr_q == A_THRESH);
  wire at_decay = (acc_addr_q == A_DECAY);
  wire at_query = (acc_addr_q == A_QUERY);
  wire at_est = (acc_addr_q == A_EST);
  wire [3:0] host_word = acc_addr_q[5:2];
  wire at_host = (block_sel == BLOCK_HOST) && (host_word < WORDS) && (acc_addr_q[1:0] == 2'd0);
  wire at_hot = (block_sel == BLOCK_HOT) && (acc_addr_q[7:6] == 2'd0) && (acc_addr_q[1:0] == 2'd0);
  wire at_rw = at_thresh || at_decay || at_query;
  wire read_ok = at_status || at_rw || at_est || at_host || at_hot;
  wire write_ok = at_cmd || at_rw;

  // commands
  wire cm_busy;
  wire cmd_take = acc_q && acc_we_q && at_cmd && acc_strb_q[0];
  wire cmd_walk = acc_wdata_q[CMD_CLEAR] || acc_wdata_q[CMD_HALVE];
  wire cmd_refused = cmd_take && cmd_walk && cm_busy;
  wire cmd_snap = cmd_take && acc_wdata_q[CMD_SNAP] && !cmd_refused;
  wire cmd_start = cmd_take && cmd_walk && !cm_busy;

  // commands act in the cycle of the answer
  reg snap;
  reg sw_start;
  reg sw_halve;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap     <= 1'b0;
      sw_start <= 1'b0;
      sw_halve <= 1'b0;
    end else begin
      snap     <= cmd_snap;
      sw_start <= cmd_start;
      sw_halve <= !acc_wdata_q[CMD_CLEAR];
    end
  end

  // read-write registers
  reg [EST_W-1:0] thresh_q;
  reg [31:0] decay_q;
  reg [31:0] query_q;
  wire wr_rw = acc_q && acc_we_q;

  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      merge = old;
      for (b = 0; b < 4; b = b + 1) begin
        merge[b*8+:8] = strb[b] ? data[b*8+:8] : old[b*8+:8];
      end
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // the threshold register has no upper half
  wire [31:0] thresh_next = merge({16'd0, thresh_q}, acc_wdata_q, acc_strb_q);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] decay_next = merge(decay_q, acc_wdata_q, acc_strb_q);
  wire [31:0] query_next = merge(query_q, acc_wdata_q, acc_strb_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      thresh_q <= {EST_W{1'b0}};
      decay_q  <= 32'd0;
      query_q  <= 32'd0;
    end else begin
      if (wr_rw && at_thresh) begin
        thresh_q <= thresh_next[EST_W-1:0];
      end
      if (wr_rw && at_decay) begin
        decay_q <= decay_next;
      end
      if (wr_rw && at_query) begin
        query_q <= query_next & {3'd0, 1'b1, 3'd0, {PAGE_W{1'b1}}};
      end
    end
  end

  // decay timer, counting cycles with no walk running
  // The timer yields to a command from the command's check to its start, so
  // two walks never overlap.
  reg [31:0] decay_left_q;
  wire timer_fire = !cm_busy && (decay_left_q == 32'd1) && !cmd_start && !sw_start;
  wire walk_start = sw_start || timer_fire;
  wire walk_halve = sw_start ? sw_halve : 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decay_left_q <= 32'd0;
    end else if (wr_rw && at_decay) begin
      decay_left_q <= decay_next;
    end else if (walk_start) begin
      decay_left_q <= decay_q;
    end else if (!cm_busy && (decay_left_q != 32'd0)) begin
      decay_left_q <= decay_left_q - 1'b1;
    end
  end

  // per-host counters
  wire [H*WORDS*32-1:0] snap_words;

  genvar h;
  generate
    for (h = 0; h < H; h = h + 1) begin : g_host
      pd_tel_host u_host (
          .clk       (clk),
          .rst_n     (rst_n),
          .now       (now_q),
          .req_vld   (hin_req_vld[h]),
          .req_idx   (hin_req_idx[h*PD_TRK_W+:PD_TRK_W]),
          .req_op    (hin_req_op[h*PD_OP_W+:PD_OP_W]),
          .dc_idx    (rsp_dc_idx[h*PD_TRK_W+:PD_TRK_W]),
          .dc_vld    (host_dc_vld[h]),
          .dc_poison (host_dc_poison[h]),
          .ndc_vld   (host_ndc_vld[h]),
          .ndc_status(host_ndc_status[h*PD_STATUS_W+:PD_STATUS_W]),
          .port_rst  (hin_port_rst[h]),
          .held      (qos_reg_held[h*2+:2]),
          .snap      (snap),
          .snap_words(snap_words[h*WORDS*32+:WORDS*32])
      );
    end
  endgenerate

  // sketches, one per channel
  wire [C-1:0] busy;
  wire [C-1:0] qry_done;
  wire [C*EST_W-1:0] qry_est;
  wire [C*HOT-1:0] hot_vld;
  wire [C*HOT*PAGE_W-1:0] hot_page;
  wire [C*HOT*EST_W-1:0] hot_est;
  wire qry_issue = acc_q && !acc_we_q && at_est;

  genvar c;
  generate
    for (c = 0; c < C; c = c + 1) begin : g_chan
      pd_tel_cm u_cm (
          .clk       (clk),
          .rst_n     (rst_n),
          .iss_vld   (sf_iss_vld[c]),
          .iss_desc  (sf_iss_desc[c*LDW+:LDW]),
          .walk_start(walk_start),
          .walk_halve(walk_halve),
          .busy      (busy[c]),
          .thresh    (thresh_q),
          .qry_vld   (qry_issue && (query_q[QUERY_CHAN] == c)),
          .qry_page  (query_q[PAGE_W-1:0]),
          .qry_done  (qry_done[c]),
          .qry_est   (qry_est[c*EST_W+:EST_W]),
          .hot_vld   (hot_vld[c*HOT+:HOT]),
          .hot_page  (hot_page[c*HOT*PAGE_W+:HOT*PAGE_W]),
          .hot_est   (hot_est[c*HOT*EST_W+:HOT*EST_W])
      );
    end
  endgenerate

  assign cm_busy = |busy;

  // read data
  wire [1:0] host_sel = acc_addr_q[7:6];
  wire [2:0] hot_sel = acc_addr_q[5:3];
  wire hot_entry_vld = hot_vld[hot_sel];
  wire [WORDS*32-1:0] host_words = snap_words[host_sel*WORDS*32+:WORDS*32];
  reg [31:0] rdata;

  always @(*) begin
    rdata = 32'd0;
    if (at_status) begin
      rdata = {31'd0, cm_busy};
    end else if (at_thresh) begin
      rdata = {16'd0, thresh_q};
    end else if (at_decay) begin
      rdata = decay_q;
    end else if (at_query) begin
      rdata = query_q;
    end else if (at_host) begin
      rdata = host_words[host_word*32+:32];
    end else if (at_hot && hot_entry_vld) begin
      rdata = acc_addr_q[2] ? {16'd0, hot_est[hot_sel*EST_W+:EST_W]} :
          {1'b1, 6'd0, hot_page[hot_sel*PAGE_W+:PAGE_W]};
    end
  end

  // answer: two cycles after the request, or when the query returns
  reg  qry_wait_q;
  wire qry_back = |qry_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qry_wait_q   <= 1'b0;
      tel_csr_done <= 1'b0;
      tel_csr_err  <= 1'b0;
    end else begin
      if (qry_issue) begin
        qry_wait_q <= 1'b1;
      end else if (qry_back) begin
        qry_wait_q <= 1'b0;
      end
      tel_csr_done <= (acc_q && !qry_issue) || (qry_wait_q && qry_back);
      tel_csr_err  <= acc_q && !qry_issue && (acc_we_q ? (!write_ok || cmd_refused) : !read_ok);
    end
  end

  always @(posedge clk) begin
    if (qry_wait_q && qry_back) begin
      tel_csr_rdata <= {16'd0, qry_est[query_q[QUERY_CHAN]*EST_W+:EST_W]};
    end else if (acc_q) begin
      tel_csr_rdata <= acc_we_q ? 32'd0 : rdata;
    end
  end

endmodule
