module pd_hin (
    clk,
    rst_n,
    port_rst_n,
    rcfg_init_done,
    host_req_vld,
    host_req_op,
    host_req_tag,
    host_req_addr,
    host_req_data,
    host_req_mask,
    host_snp_rsp_vld,
    host_snp_rsp_id,
    host_cdt_ndc,
    host_cdt_dc,
    host_cdt_snp,
    host_ready,
    pd_cdt_req,
    pd_cdt_wd,
    pd_cdt_snp_rsp,
    hin_req_vld,
    hin_req_idx,
    hin_req_op,
    hin_req_line,
    hin_req_slot,
    hin_req_perr,
    rcfg_hold,
    qos_buf_pop,
    map_drop,
    hin_wd_vld,
    hin_wd_slot,
    hin_wd_data,
    hin_wd_mask,
    slot_free_vld,
    slot_free,
    rsp_dc_idx,
    rsp_ndc_idx,
    hin_dc_tag,
    hin_ndc_tag,
    rsp_dc_free,
    rsp_ndc_free,
    hin_dc_cdt_ok,
    hin_ndc_cdt_ok,
    hin_snp_cdt_ok,
    rsp_dc_take,
    rsp_ndc_take,
    snp_take,
    hin_port_rst,
    hin_srsp_vld,
    hin_srsp_id,
    sf_srsp_bad,
    sf_srsp_bad_id,
    hin_perr_vld,
    hin_perr_kind,
    hin_perr_tag,
    hin_perr_lost
);

  /* verilator lint_off UNUSEDPARAM */
  // shared tables, only partly used here
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  /* verilator lint_off UNUSEDPARAM */
  // the port number only names the instance
  parameter HOST = 0;
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOT_FREES = PD_SLOT_FREES;
  localparam TRK_FREES = 2;
  localparam PERR_KIND_W = PD_PERR_KIND_W;
  localparam HDR_CDT_W = PD_IQ_W + 1;
  localparam WD_CDT_W = PD_SLOT_W + 1;
  localparam SNP_CDT_W = 7;
  localparam RESV_W = PD_QBUF_W + 1;
  localparam TRK_CNT_W = PD_TRK_W + 1;
  localparam SLOT_CNT_W = PD_SLOT_W + 1;
  localparam OUT_SUM_W = PD_OUT_CDT_W + 1;

  localparam [HDR_CDT_W-1:0] HDR_CDT_MAX = PD_IQ_DEPTH;
  localparam [SNP_CDT_W-1:0] SNP_CDT_MAX = PD_SNP_RSP_CDT;
  localparam [RESV_W-1:0] RESV_MAX = PD_QBUF_DEPTH;
  localparam [TRK_CNT_W-1:0] TRK_ALL = PD_TRK_DEPTH;
  localparam [SLOT_CNT_W-1:0] SLOTS_ALL = PD_SLOTS;
  localparam [OUT_SUM_W-1:0] OUT_CDT_MAX = PD_OUT_CDT_MAX;

  // ingress queue entry
  localparam IQE_PERR = 0;
  localparam IQE_SLOT_LSB = 1;
  localparam IQE_LINE_LSB = IQE_SLOT_LSB + PD_SLOT_W;
  localparam IQE_OP_LSB = IQE_LINE_LSB + PD_HLINE_W;
  localparam IQE_IDX_LSB = IQE_OP_LSB + PD_OP_W;
  localparam IQE_W = IQE_IDX_LSB + PD_TRK_W;

  input wire clk;
  input wire rst_n;
  input wire port_rst_n;
  input wire rcfg_init_done;

  input wire host_req_vld;
  input wire [PD_OP_W-1:0] host_req_op;
  input wire [PD_TAG_W-1:0] host_req_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  // the byte offset within the line is ignored
  input wire [PD_HPA_W-1:0] host_req_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PD_DATA_W-1:0] host_req_data;
  input wire [PD_MASK_W-1:0] host_req_mask;
  input wire host_snp_rsp_vld;
  input wire [PD_SNP_ID_W-1:0] host_snp_rsp_id;
  input wire [PD_CDT_W-1:0] host_cdt_ndc;
  input wire [PD_CDT_W-1:0] host_cdt_dc;
  input wire [PD_CDT_W-1:0] host_cdt_snp;

  output wire host_ready;
  output wire [PD_CDT_W-1:0] pd_cdt_req;
  output wire [PD_CDT_W-1:0] pd_cdt_wd;
  output wire [PD_CDT_W-1:0] pd_cdt_snp_rsp;

  output wire hin_req_vld;
  output wire [PD_TRK_W-1:0] hin_req_idx;
  output wire [PD_OP_W-1:0] hin_req_op;
  output wire [PD_HLINE_W-1:0] hin_req_line;
  output wire [PD_SLOT_W-1:0] hin_req_slot;
  output wire hin_req_perr;
  input wire rcfg_hold;
  input wire [PD_CHAN_CNT_W-1:0] qos_buf_pop;
  input wire map_drop;

  output wire hin_wd_vld;
  output wire [PD_SLOT_W-1:0] hin_wd_slot;
  output wire [PD_DATA_W-1:0] hin_wd_data;
  output wire [PD_MASK_W-1:0] hin_wd_mask;
  input wire [SLOT_FREES-1:0] slot_free_vld;
  input wire [SLOT_FREES*PD_SLOT_W-1:0] slot_free;

  input wire [PD_TRK_W-1:0] rsp_dc_idx;
  input wire [PD_TRK_W-1:0] rsp_ndc_idx;
  output wire [PD_TAG_W-1:0] hin_dc_tag;
  output wire [PD_TAG_W-1:0] hin_ndc_tag;
  input wire rsp_dc_free;
  input wire rsp_ndc_free;

  output wire hin_dc_cdt_ok;
  output wire hin_ndc_cdt_ok;
  output wire hin_snp_cdt_ok;
  input wire rsp_dc_take;
  input wire rsp_ndc_take;
  input wire snp_take;

  output wire hin_port_rst;
  output reg hin_srsp_vld;
  output reg [PD_SNP_ID_W-1:0] hin_srsp_id;
  input wire sf_srsp_bad;
  input wire [PD_SNP_ID_W-1:0] sf_srsp_bad_id;

  output wire hin_perr_vld;
  output reg [PERR_KIND_W-1:0] hin_perr_kind;
  output reg [PD_TAG_W-1:0] hin_perr_tag;
  output reg hin_perr_lost;

  function [PD_CDT_W-1:0] clip3;
    input [9:0] room;
    begin
      clip3 = (room > 10'd3) ? 2'd3 : room[PD_CDT_W-1:0];
    end
  endfunction

  function [PD_CDT_W-1:0] min2;
    input [PD_CDT_W-1:0] a;
    input [PD_CDT_W-1:0] b;
    begin
      min2 = (a < b) ? a : b;
    end
  endfunction

  // port state
  reg  port_rst_q;
  wire port_rst_d;
  assign host_ready   = port_rst_n && !port_rst_q;
  assign hin_port_rst = port_rst_q;

  // inbound credits held by the host
  reg [HDR_CDT_W-1:0] hdr_cdt_q;
  reg [WD_CDT_W-1:0] wd_cdt_q;
  reg [SNP_CDT_W-1:0] snp_cdt_q;

  // request acceptance and credit check
  wire req_seen = host_req_vld && host_ready;
  wire req_is_write = (host_req_op == PD_OP_WR) || (host_req_op == PD_OP_PWR);
  wire req_hdr_ok = (hdr_cdt_q != {HDR_CDT_W{1'b0}});
  wire req_wd_ok = (wd_cdt_q != {WD_CDT_W{1'b0}});
  wire req_take = req_seen && req_hdr_ok;
  wire req_wd_take = req_take && req_is_write && req_wd_ok;
  wire err_no_hdr = req_seen && !req_hdr_ok;
  wire err_no_wd = req_take && req_is_write && !req_wd_ok;
  wire err_bad_op = req_take && (host_req_op == PD_OP_RSVD);

  // snoop responses
  // every credited response goes to the snoop filter, which checks its ID and
  // reports a response that matches no outstanding snoop on sf_srsp_bad.
  wire srsp_seen = host_snp_rsp_vld && host_ready;
  wire srsp_ok = (snp_cdt_q != {SNP_CDT_W{1'b0}});
  wire srsp_take = srsp_seen && srsp_ok;
  wire srsp_no_cdt = srsp_seen && !srsp_ok;
  wire err_srsp = srsp_no_cdt || sf_srsp_bad;

  // port register
  reg req_vld_s1;
  reg req_slot_s1;
  reg req_perr_s1;
  reg [PD_OP_W-1:0] req_op_s1;
  reg [PD_TAG_W-1:0] req_tag_s1;
  reg [PD_HLINE_W-1:0] req_line_s1;
  reg [PD_DATA_W-1:0] req_data_s1;
  reg [PD_MASK_W-1:0] req_mask_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_vld_s1   <= 1'b0;
      req_slot_s1  <= 1'b0;
      req_perr_s1  <= 1'b0;
      hin_srsp_vld <= 1'b0;
    end else begin
      req_vld_s1   <= req_take;
      req_slot_s1  <= req_wd_take;
      req_perr_s1  <= err_no_wd || err_bad_op;
      hin_srsp_vld <= srsp_take;
    end
  end

  always @(posedge clk) begin
    if (req_take) begin
      req_op_s1   <= host_req_op;
      req_tag_s1  <= host_req_tag;
      req_line_s1 <= host_req_addr[PD_HPA_W-1:PD_LINE_OFF_W];
      req_data_s1 <= host_req_data;
      req_mask_s1 <= (host_req_op == PD_OP_WR) ? {PD_MASK_W{1'b1}} : host_req_mask;
    end
    if (srsp_take) begin
      hin_srsp_id <= host_snp_rsp_id;
    end
  end

  // tag tracker
  wire [ PD_TRK_W-1:0] trk_idx;
  wire [TRK_CNT_W-1:0] trk_free_count;

  pd_hin_free_list #(
      .DEPTH (PD_TRK_DEPTH),
      .IDX_W (PD_TRK_W),
      .ADDR_W(PD_TRK_ADDR_W),
      .FREES (TRK_FREES)
  ) u_trk_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (req_vld_s1),
      .alloc_idx (trk_idx),
      .free_vld  ({rsp_ndc_free, rsp_dc_free}),
      .free_idx  ({rsp_ndc_idx, rsp_dc_idx}),
      .free_count(trk_free_count)
  );

  reg [PD_TAG_W-1:0] tag_q[0:PD_TRK_DEPTH-1];

  always @(posedge clk) begin
    if (req_vld_s1) begin
      tag_q[trk_idx[PD_TRK_ADDR_W-1:0]] <= req_tag_s1;
    end
  end

  assign hin_dc_tag  = tag_q[rsp_dc_idx[PD_TRK_ADDR_W-1:0]];
  assign hin_ndc_tag = tag_q[rsp_ndc_idx[PD_TRK_ADDR_W-1:0]];

  // write slot list of bank HOST
  wire [ PD_SLOT_W-1:0] slot_idx;
  wire [SLOT_CNT_W-1:0] slot_free_count;

  pd_hin_free_list #(
      .DEPTH(PD_SLOTS),
      .IDX_W(PD_SLOT_W),
      .FREES(SLOT_FREES)
  ) u_slot_list (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (req_slot_s1),
      .alloc_idx (slot_idx),
      .free_vld  (slot_free_vld),
      .free_idx  (slot_free),
      .free_count(slot_free_count)
  );

  assign hin_wd_vld  = req_slot_s1;
  assign hin_wd_slot = slot_idx;
  assign hin_wd_data = req_data_s1;
  assign hin_wd_mask = req_mask_s1;

  // ingress queue
  wire [IQE_W-1:0] iq_push_data;
  wire [IQE_W-1:0] iq_head;
  wire iq_empty;
  wire iq_full;
  wire [PD_IQ_W:0] iq_count;
  reg [RESV_W-1:0] resv_q;
  wire launch;

  assign iq_push_data[IQE_PERR] = req_perr_s1;
  assign iq_push_data[IQE_SLOT_LSB+:PD_SLOT_W] = req_slot_s1 ? slot_idx : {PD_SLOT_W{1'b0}};
  assign iq_push_data[IQE_LINE_LSB+:PD_HLINE_W] = req_line_s1;
  assign iq_push_data[IQE_OP_LSB+:PD_OP_W] = req_op_s1;
  assign iq_push_data[IQE_IDX_LSB+:PD_TRK_W] = trk_idx;

  pd_fifo #(
      .DEPTH(PD_IQ_DEPTH),
      .WIDTH(IQE_W)
  ) u_iq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (req_vld_s1),
      .push_data(iq_push_data),
      .pop      (launch),
      .pop_data (iq_head),
      .empty    (iq_empty),
      .full     (iq_full),
      .count    (iq_count)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // full is watched by the bound checker only
  wire unused_iq = iq_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // launch to pd_dec against the pd_qos buffer reservation
  assign launch       = !iq_empty && !rcfg_hold && (resv_q != RESV_MAX);
  assign hin_req_vld  = launch;
  assign hin_req_perr = iq_head[IQE_PERR];
  assign hin_req_slot = iq_head[IQE_SLOT_LSB+:PD_SLOT_W];
  assign hin_req_line = iq_head[IQE_LINE_LSB+:PD_HLINE_W];
  assign hin_req_op   = iq_head[IQE_OP_LSB+:PD_OP_W];
  assign hin_req_idx  = iq_head[IQE_IDX_LSB+:PD_TRK_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q <= {RESV_W{1'b0}};
    end else begin
      resv_q <= resv_q + {{(RESV_W - 1) {1'b0}}, launch} - {{(RESV_W - 2) {1'b0}}, qos_buf_pop}
          - {{(RESV_W - 1) {1'b0}}, map_drop};
    end
  end

  // credit room
  wire [9:0] hdr_used = {4'd0, iq_count} + {9'd0, req_vld_s1} + {4'd0, hdr_cdt_q};
  wire [9:0] hdr_room = {4'd0, HDR_CDT_MAX} - hdr_used;
  wire [9:0] trk_room = {1'b0, trk_free_count} - {9'd0, req_vld_s1} - {4'd0, hdr_cdt_q};
  wire [9:0] wd_room = {2'd0, slot_free_count} - {9'd0, req_slot_s1} - {2'd0, wd_cdt_q};
  wire [9:0] snp_room = {3'd0, SNP_CDT_MAX} - {3'd0, snp_cdt_q} + {9'd0, srsp_take};

  wire [PD_CDT_W-1:0] hdr_ret = min2(clip3(hdr_room), clip3(trk_room));
  wire [PD_CDT_W-1:0] wd_ret = clip3(wd_room);
  wire [PD_CDT_W-1:0] snp_ret = clip3(snp_room);

  // credit outputs
  // the synchronized reset falls with host_rst_n, so the outputs close in the
  // first cycle of a port reset, one cycle before port_rst_q rises
  reg [PD_CDT_W-1:0] cdt_req_q;
  reg [PD_CDT_W-1:0] cdt_wd_q;
  reg [PD_CDT_W-1:0] cdt_snp_rsp_q;

  assign pd_cdt_req     = host_ready ? cdt_req_q : {PD_CDT_W{1'b0}};
  assign pd_cdt_wd      = host_ready ? cdt_wd_q : {PD_CDT_W{1'b0}};
  assign pd_cdt_snp_rsp = host_ready ? cdt_snp_rsp_q : {PD_CDT_W{1'b0}};

  // port reset entry and exit
  wire port_idle = (trk_free_count == TRK_ALL) && (slot_free_count == SLOTS_ALL) && iq_empty &&
      !req_vld_s1;
  assign port_rst_d = !port_rst_n || (port_rst_q && !(rcfg_init_done && port_idle));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rst_q    <= 1'b1;
      hdr_cdt_q     <= {HDR_CDT_W{1'b0}};
      wd_cdt_q      <= {WD_CDT_W{1'b0}};
      snp_cdt_q     <= {SNP_CDT_W{1'b0}};
      cdt_req_q     <= {PD_CDT_W{1'b0}};
      cdt_wd_q      <= {PD_CDT_W{1'b0}};
      cdt_snp_rsp_q <= {PD_CDT_W{1'b0}};
    end else begin
      port_rst_q <= port_rst_d;
      if (port_rst_d) begin
        hdr_cdt_q     <= {HDR_CDT_W{1'b0}};
        wd_cdt_q      <= {WD_CDT_W{1'b0}};
        snp_cdt_q     <= {SNP_CDT_W{1'b0}};
        cdt_req_q     <= {PD_CDT_W{1'b0}};
        cdt_wd_q      <= {PD_CDT_W{1'b0}};
        cdt_snp_rsp_q <= {PD_CDT_W{1'b0}};
      end else begin
        hdr_cdt_q <= hdr_cdt_q + {{(HDR_CDT_W - PD_CDT_W) {1'b0}}, hdr_ret}
            - {{(HDR_CDT_W - 1) {1'b0}}, req_take};
        wd_cdt_q <= wd_cdt_q + {{(WD_CDT_W - PD_CDT_W) {1'b0}}, wd_ret}
            - {{(WD_CDT_W - 1) {1'b0}}, req_wd_take};
        snp_cdt_q <= snp_cdt_q + {{(SNP_CDT_W - PD_CDT_W) {1'b0}}, snp_ret}
            - {{(SNP_CDT_W - 1) {1'b0}}, srsp_take};
        cdt_req_q <= hdr_ret;
        cdt_wd_q <= wd_ret;
        cdt_snp_rsp_q <= snp_ret;
      end
    end
  end

  // outbound credits given by the host
  reg [PD_OUT_CDT_W-1:0] dc_cdt_q;
  reg [PD_OUT_CDT_W-1:0] ndc_cdt_q;
  reg [PD_OUT_CDT_W-1:0] snp_out_cdt_q;

  assign hin_dc_cdt_ok  = (dc_cdt_q != {PD_OUT_CDT_W{1'b0}});
  assign hin_ndc_cdt_ok = (ndc_cdt_q != {PD_OUT_CDT_W{1'b0}});
  assign hin_snp_cdt_ok = (snp_out_cdt_q != {PD_OUT_CDT_W{1'b0}});
  wire snp_sent = snp_take && hin_snp_cdt_ok;

  wire [PD_CDT_W-1:0] dc_add = host_ready ? host_cdt_dc : {PD_CDT_W{1'b0}};
  wire [PD_CDT_W-1:0] ndc_add = host_ready ? host_cdt_ndc : {PD_CDT_W{1'b0}};
  wire [PD_CDT_W-1:0] snp_add = host_ready ? host_cdt_snp : {PD_CDT_W{1'b0}};

  // a take without a credit is ignored here and flagged by the checker
  wire [OUT_SUM_W-1:0] dc_sum = {1'b0, dc_cdt_q} + {{(OUT_SUM_W - PD_CDT_W) {1'b0}}, dc_add}
      - {{(OUT_SUM_W - 1) {1'b0}}, rsp_dc_take && hin_dc_cdt_ok};
  wire [OUT_SUM_W-1:0] ndc_sum = {1'b0, ndc_cdt_q} + {{(OUT_SUM_W - PD_CDT_W) {1'b0}}, ndc_add}
      - {{(OUT_SUM_W - 1) {1'b0}}, rsp_ndc_take && hin_ndc_cdt_ok};
  wire [OUT_SUM_W-1:0] snp_sum = {1'b0, snp_out_cdt_q}
      + {{(OUT_SUM_W - PD_CDT_W) {1'b0}}, snp_add}
      - {{(OUT_SUM_W - 1) {1'b0}}, snp_sent};

  wire dc_ovf = (dc_sum > OUT_CDT_MAX);
  wire ndc_ovf = (ndc_sum > OUT_CDT_MAX);
  wire snp_ovf = (snp_sum > OUT_CDT_MAX);
  wire err_cdt_ovf = !port_rst_d && (dc_ovf || ndc_ovf || snp_ovf);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_cdt_q      <= {PD_OUT_CDT_W{1'b0}};
      ndc_cdt_q     <= {PD_OUT_CDT_W{1'b0}};
      snp_out_cdt_q <= {PD_OUT_CDT_W{1'b0}};
    end else if (port_rst_d) begin
      dc_cdt_q      <= {PD_OUT_CDT_W{1'b0}};
      ndc_cdt_q     <= {PD_OUT_CDT_W{1'b0}};
      snp_out_cdt_q <= {PD_OUT_CDT_W{1'b0}};
    end else begin
      dc_cdt_q      <= dc_ovf ? OUT_CDT_MAX[PD_OUT_CDT_W-1:0] : dc_sum[PD_OUT_CDT_W-1:0];
      ndc_cdt_q     <= ndc_ovf ? OUT_CDT_MAX[PD_OUT_CDT_W-1:0] : ndc_sum[PD_OUT_CDT_W-1:0];
      snp_out_cdt_q <= snp_ovf ? OUT_CDT_MAX[PD_OUT_CDT_W-1:0] : snp_sum[PD_OUT_CDT_W-1:0];
    end
  end

  // protocol error events
  // three sources can fire in one cycle and the log takes one event a cycle, so each source
  // holds one pending event and they are served in turn. An event that finds its source still
  // pending is reported on hin_perr_lost instead.
  localparam [1:0] PERR_REQ = 2'd0;
  localparam [1:0] PERR_SRSP = 2'd1;
  localparam [1:0] PERR_CDT = 2'd2;

  reg perr_req_q;
  reg perr_srsp_q;
  reg perr_cdt_q;
  reg [PERR_KIND_W-1:0] perr_req_kind_q;
  reg [PD_TAG_W-1:0] perr_req_tag_q;
  reg [PD_SNP_ID_W-1:0] perr_srsp_id_q;
  reg [1:0] perr_turn_q;

  wire new_req_err = err_no_hdr || err_no_wd || err_bad_op;
  wire [PERR_KIND_W-1:0] new_req_kind = err_no_hdr ? PD_PERR_NO_HDR_CDT :
      err_no_wd ? PD_PERR_NO_WD_CDT : PD_PERR_BAD_OP;

  reg pick_req;
  reg pick_srsp;
  reg pick_cdt;

  always @(*) begin
    pick_req  = 1'b0;
    pick_srsp = 1'b0;
    pick_cdt  = 1'b0;
    case (perr_turn_q)
      PERR_SRSP: begin
        pick_srsp = perr_srsp_q;
        pick_cdt  = perr_cdt_q && !perr_srsp_q;
        pick_req  = perr_req_q && !perr_srsp_q && !perr_cdt_q;
      end
      PERR_CDT: begin
        pick_cdt  = perr_cdt_q;
        pick_req  = perr_req_q && !perr_cdt_q;
        pick_srsp = perr_srsp_q && !perr_cdt_q && !perr_req_q;
      end
      default: begin
        pick_req  = perr_req_q;
        pick_srsp = perr_srsp_q && !perr_req_q;
        pick_cdt  = perr_cdt_q && !perr_req_q && !perr_srsp_q;
      end
    endcase
  end

  assign hin_perr_vld = perr_req_q || perr_srsp_q || perr_cdt_q;

  always @(*) begin
    hin_perr_kind = PD_PERR_CDT_OVF;
    hin_perr_tag  = {PD_TAG_W{1'b0}};
    if (pick_req) begin
      hin_perr_kind = perr_req_kind_q;
      hin_perr_tag  = perr_req_tag_q;
    end else if (pick_srsp) begin
      hin_perr_kind = PD_PERR_SNP_RSP;
      hin_perr_tag  = {{(PD_TAG_W - PD_SNP_ID_W) {1'b0}}, perr_srsp_id_q};
    end
  end

  wire lost_req = new_req_err && perr_req_q && !pick_req;
  // two snoop-response errors in one cycle keep the filter's and lose the other
  wire lost_srsp = (err_srsp && perr_srsp_q && !pick_srsp) || (srsp_no_cdt && sf_srsp_bad);
  wire lost_cdt = err_cdt_ovf && perr_cdt_q && !pick_cdt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perr_req_q    <= 1'b0;
      perr_srsp_q   <= 1'b0;
      perr_cdt_q    <= 1'b0;
      perr_turn_q   <= PERR_REQ;
      hin_perr_lost <= 1'b0;
    end else begin
      perr_req_q    <= (perr_req_q && !pick_req) || new_req_err;
      perr_srsp_q   <= (perr_srsp_q && !pick_srsp) || err_srsp;
      perr_cdt_q    <= (perr_cdt_q && !pick_cdt) || err_cdt_ovf;
      hin_perr_lost <= lost_req || lost_srsp || lost_cdt;
      if (pick_req) begin
        perr_turn_q <= PERR_SRSP;
      end else if (pick_srsp) begin
        perr_turn_q <= PERR_CDT;
      end else if (pick_cdt) begin
        perr_turn_q <= PERR_REQ;
      end
    end
  end

  always @(posedge clk) begin
    if (new_req_err && !lost_req) begin
      perr_req_kind_q <= new_req_kind;
      perr_req_tag_q  <= host_req_tag;
    end
    if (err_srsp && !(perr_srsp_q && !pick_srsp)) begin
      perr_srsp_id_q <= sf_srsp_bad ? sf_srsp_bad_id : host_snp_rsp_id;
    end
  end

endmodule
