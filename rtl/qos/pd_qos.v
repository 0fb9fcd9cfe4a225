module pd_qos (
    clk,
    rst_n,
    map_req_vld,
    map_req_chan,
    map_req_desc,
    bg_req_vld,
    bg_req_chan,
    bg_req_desc,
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
    hin_port_rst,
    csr_qos_weight,
    csr_qos_peak_int,
    csr_qos_peak_tol,
    csr_qos_sust_int,
    csr_qos_sust_tol,
    csr_qos_guar_int,
    csr_qos_guar_lim,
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
  localparam CNT_W = PD_CHAN_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire [HOSTS-1:0] map_req_vld;
  input wire [HOSTS-1:0] map_req_chan;
  input wire [HOSTS*LDW-1:0] map_req_desc;
  input wire bg_req_vld;
  input wire bg_req_chan;
  input wire [LDW-1:0] bg_req_desc;
  output wire qos_bg_pop;
  output wire [CHANS-1:0] qos_gnt_vld;
  output wire [CHANS*LDW-1:0] qos_gnt_desc;
  input wire [CHANS-1:0] haz_stop;
  input wire [CHANS-1:0] sf_pass_vld;
  input wire [CHANS*SRC_W-1:0] sf_pass_src;
  input wire [CHANS-1:0] mem_b_vld;
  input wire [CHANS*PD_RID_W-1:0] mem_b_rid;
  input wire [CHANS-1:0] rsp_rd_retire_vld;
  input wire [CHANS*SRC_W-1:0] rsp_rd_retire_src;
  output wire [HOSTS*CNT_W-1:0] qos_buf_pop;
  output wire [HOSTS*PD_LOAD_W-1:0] qos_load;
  output wire [HOSTS*PD_QOS_HELD_W-1:0] qos_reg_held;
  input wire [HOSTS-1:0] hin_port_rst;
  input wire [REQS*PD_QOS_WEIGHT_W-1:0] csr_qos_weight;
  input wire [REQS*PD_QOS_INT_W-1:0] csr_qos_peak_int;
  input wire [REQS*PD_QOS_TOL_W-1:0] csr_qos_peak_tol;
  input wire [REQS*PD_QOS_INT_W-1:0] csr_qos_sust_int;
  input wire [REQS*PD_QOS_TOL_W-1:0] csr_qos_sust_tol;
  input wire [REQS*PD_QOS_INT_W-1:0] csr_qos_guar_int;
  input wire [REQS*PD_QOS_TOL_W-1:0] csr_qos_guar_lim;
  input wire [REQS*CHANS*CAP_W-1:0] csr_qos_cap;
  input wire [REQS*CHANS*PD_QOS_PARK_CNT_W-1:0] csr_qos_park;
  input wire [HOSTS*PD_LOAD_THRS*PD_CAP_W-1:0] csr_qos_load_thr;

  wire [    REQS*CHANS-1:0] head_rdy;
  wire [REQS*CHANS*LDW-1:0] head_desc;
  wire [          REQS-1:0] backlog;
  wire [          REQS-1:0] peak_one;
  wire [          REQS-1:0] peak_two;
  wire [          REQS-1:0] sust_one;
  wire [          REQS-1:0] sust_two;
  wire [          REQS-1:0] behind;
  wire [    CHANS*REQS-1:0] gnt;
  wire [    REQS*CNT_W-1:0] gnt_cnt;
  wire [          REQS-1:0] restart;
  reg  [         HOSTS-1:0] port_rst_q;

  // port leaving reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rst_q <= {HOSTS{1'b0}};
    end else begin
      port_rst_q <= hin_port_rst;
    end
  end

  assign restart = {1'b0, port_rst_q & ~hin_port_rst};

  // request buffers
  genvar r;
  generate
    for (r = 0; r < HOSTS; r = r + 1) begin : g_req

      pd_qos_buf #(
          .DEPTH(PD_QBUF_DEPTH)
      ) u_buf (
          .clk      (clk),
          .rst_n    (rst_n),
          .arr_vld  (map_req_vld[r]),
          .arr_chan (map_req_chan[r]),
          .arr_desc (map_req_desc[r*LDW+:LDW]),
          .pop      ({gnt[REQS+r], gnt[r]}),
          .head_rdy (head_rdy[r*CHANS+:CHANS]),
          .head_desc(head_desc[r*CHANS*LDW+:CHANS*LDW]),
          .backlog  (backlog[r])
      );
    end
  endgenerate

  // The background requester takes at most one grant a cycle, and its buffer
  // is small enough for flops, so its list heads are read directly.
  pd_qos_bg_buf u_bg_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .arr_vld  (bg_req_vld),
      .arr_chan (bg_req_chan),
      .arr_desc (bg_req_desc),
      .pop      ({gnt[REQS+HOSTS], gnt[HOSTS]}),
      .head_rdy (head_rdy[HOSTS*CHANS+:CHANS]),
      .head_desc(head_desc[HOSTS*CHANS*LDW+:CHANS*LDW]),
      .backlog  (backlog[HOSTS])
  );

  pd_qos_regulators u_regulators (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_qos_peak_int(csr_qos_peak_int),
      .csr_qos_peak_tol(csr_qos_peak_tol),
      .csr_qos_sust_int(csr_qos_sust_int),
      .csr_qos_sust_tol(csr_qos_sust_tol),
      .csr_qos_guar_int(csr_qos_guar_int),
      .csr_qos_guar_lim(csr_qos_guar_lim),
      .restart         (restart),
      .backlog         (backlog),
      .gnt_cnt         (gnt_cnt),
      .peak_one        (peak_one),
      .peak_two        (peak_two),
      .sust_one        (sust_one),
      .sust_two        (sust_two),
      .behind          (behind)
  );

  pd_qos_grant u_grant (
      .clk              (clk),
      .rst_n            (rst_n),
      .head_rdy         (head_rdy),
      .head_desc        (head_desc),
      .peak_one         (peak_one),
      .peak_two         (peak_two),
      .sust_one         (sust_one),
      .sust_two         (sust_two),
      .behind           (behind),
      .restart          (restart),
      .gnt              (gnt),
      .gnt_cnt          (gnt_cnt),
      .qos_bg_pop       (qos_bg_pop),
      .qos_gnt_vld      (qos_gnt_vld),
      .qos_gnt_desc     (qos_gnt_desc),
      .haz_stop         (haz_stop),
      .sf_pass_vld      (sf_pass_vld),
      .sf_pass_src      (sf_pass_src),
      .mem_b_vld        (mem_b_vld),
      .mem_b_rid        (mem_b_rid),
      .rsp_rd_retire_vld(rsp_rd_retire_vld),
      .rsp_rd_retire_src(rsp_rd_retire_src),
      .qos_buf_pop      (qos_buf_pop),
      .qos_load         (qos_load),
      .qos_reg_held     (qos_reg_held),
      .csr_qos_weight   (csr_qos_weight),
      .csr_qos_cap      (csr_qos_cap),
      .csr_qos_park     (csr_qos_park),
      .csr_qos_load_thr (csr_qos_load_thr)
  );

endmodule
