module pd_hin_sva #(
    parameter int RESV_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              port_rst_n,
    input logic              rcfg_init_done,
    input logic              port_rst_q,
    input logic              port_idle,
    input logic [       1:0] pd_cdt_req,
    input logic [       1:0] pd_cdt_wd,
    input logic [       1:0] pd_cdt_snp_rsp,
    input logic [       5:0] hdr_cdt_q,
    input logic [       7:0] wd_cdt_q,
    input logic [       6:0] snp_cdt_q,
    input logic [       5:0] iq_count,
    input logic              iq_full,
    input logic              iq_empty,
    input logic              launch,
    input logic              rcfg_hold,
    input logic [RESV_W-1:0] resv_q,
    input logic [       1:0] qos_buf_pop,
    input logic              map_drop,
    input logic              req_vld_s1,
    input logic              req_slot_s1,
    input logic [       7:0] trk_idx,
    input logic [       8:0] trk_free_count,
    input logic [       6:0] slot_idx,
    input logic [       7:0] slot_free_count,
    input logic              rsp_dc_free,
    input logic              rsp_ndc_free,
    input logic [       7:0] rsp_dc_idx,
    input logic [       7:0] rsp_ndc_idx,
    input logic [       2:0] slot_free_vld,
    input logic [      20:0] slot_free,
    input logic              rsp_dc_take,
    input logic              rsp_ndc_take,
    input logic              snp_take,
    input logic              hin_dc_cdt_ok,
    input logic              hin_ndc_cdt_ok,
    input logic              hin_snp_cdt_ok,
    input logic              host_snp_rsp_vld,
    input logic              hin_srsp_vld,
    input logic              sf_srsp_bad,
    input logic              perr_srsp_q,
    input logic              hin_perr_lost
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // shadow of allocated tracker entries and slots
  logic [PD_TRK_DEPTH-1:0] trk_busy_q;
  logic [PD_TRK_DEPTH-1:0] trk_busy_d;
  logic [    PD_SLOTS-1:0] slot_busy_q;
  logic [    PD_SLOTS-1:0] slot_busy_d;

  always_comb begin
    trk_busy_d = trk_busy_q;
    if (rsp_dc_free) trk_busy_d[rsp_dc_idx] = 1'b0;
    if (rsp_ndc_free) trk_busy_d[rsp_ndc_idx] = 1'b0;
    if (req_vld_s1) trk_busy_d[trk_idx] = 1'b1;
    slot_busy_d = slot_busy_q;
    for (int i = 0; i < 3; i++) begin
      if (slot_free_vld[i]) slot_busy_d[slot_free[i*7+:7]] = 1'b0;
    end
    if (req_slot_s1) slot_busy_d[slot_idx] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_busy_q  <= '0;
      slot_busy_q <= '0;
    end else begin
      trk_busy_q  <= trk_busy_d;
      slot_busy_q <= slot_busy_d;
    end
  end

  // tracker list
  a_trk_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_vld_s1 |-> !trk_busy_q[trk_idx]);
  a_trk_free_dc :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_dc_free |-> trk_busy_q[rsp_dc_idx]);
  a_trk_free_ndc :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ndc_free |-> trk_busy_q[rsp_ndc_idx]);
  a_trk_free_twice :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dc_free && rsp_ndc_free |-> rsp_dc_idx != rsp_ndc_idx);
  a_trk_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(trk_free_count) + $countones(
      trk_busy_q
  ) == PD_TRK_DEPTH);

  // slot list
  a_slot_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) req_slot_s1 |-> !slot_busy_q[slot_idx]);
  a_slot_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(slot_free_count) + $countones(
      slot_busy_q
  ) == PD_SLOTS);

  for (genvar i = 0; i < 3; i++) begin : g_slot_free
    a_slot_free_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_free_vld[i] |-> slot_busy_q[slot_free[i*7+:7]]);
    for (genvar j = i + 1; j < 3; j++) begin : g_pair
      a_slot_free_twice :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_free_vld[i] && slot_free_vld[j] |-> slot_free[i*7+:7] != slot_free[j*7+:7]);
    end
  end

  // inbound credits never promise more than the room behind them
  a_hdr_cdt_queue :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(hdr_cdt_q) + 32'(iq_count) + 32'(req_vld_s1) <= PD_IQ_DEPTH);
  a_hdr_cdt_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(hdr_cdt_q) + 32'(req_vld_s1) <= 32'(trk_free_count));
  a_wd_cdt_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wd_cdt_q) + 32'(req_slot_s1) <= 32'(slot_free_count));
  a_snp_cdt :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(snp_cdt_q) <= PD_SNP_RSP_CDT);
  a_iq_push :
  assert property (@(posedge clk) disable iff (!rst_n) req_vld_s1 |-> !iq_full);
  a_slot_needs_hdr :
  assert property (@(posedge clk) disable iff (!rst_n) req_slot_s1 |-> req_vld_s1);

  // no credit while the port is in reset
  a_rst_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !port_rst_n || port_rst_q |-> pd_cdt_req == 2'd0 && pd_cdt_wd == 2'd0 &&
      pd_cdt_snp_rsp == 2'd0);
  a_rst_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_rst_q |-> hdr_cdt_q == '0 && wd_cdt_q == '0 && snp_cdt_q == '0);
  a_rst_exit_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      port_rst_q
  ) |-> $past(
      port_idle && port_rst_n && rcfg_init_done
  ));
  a_rst_follow :
  assert property (@(posedge clk) disable iff (!rst_n) !port_rst_n |=> port_rst_q);

  // launch against the buffer reservation
  a_launch :
  assert property (@(posedge clk) disable iff (!rst_n)
      launch |-> !iq_empty && !rcfg_hold && 32'(resv_q) < PD_QBUF_DEPTH);
  a_resv_max :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(resv_q) <= PD_QBUF_DEPTH);
  a_resv_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(qos_buf_pop) + 32'(map_drop) <= 32'(resv_q));

  // outbound credits are used only when held
  a_dc_take :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_dc_take |-> hin_dc_cdt_ok);
  a_ndc_take :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_ndc_take |-> hin_ndc_cdt_ok);
  a_snp_take :
  assert property (@(posedge clk) disable iff (!rst_n) snp_take |-> hin_snp_cdt_ok);

  // every credited snoop response goes to the filter; the rest are errors
  logic srsp_cdt;
  logic srsp_no_cdt;
  assign srsp_cdt = host_snp_rsp_vld && port_rst_n && !port_rst_q && snp_cdt_q != '0;
  assign srsp_no_cdt = host_snp_rsp_vld && port_rst_n && !port_rst_q && snp_cdt_q == '0;

  a_srsp_fwd :
  assert property (@(posedge clk) disable iff (!rst_n) srsp_cdt |=> hin_srsp_vld);
  a_srsp_only :
  assert property (@(posedge clk) disable iff (!rst_n) !srsp_cdt |=> !hin_srsp_vld);
  a_srsp_err :
  assert property (@(posedge clk) disable iff (!rst_n)
      srsp_no_cdt || sf_srsp_bad |=> perr_srsp_q || hin_perr_lost);

endmodule

bind pd_hin pd_hin_sva #(
    .RESV_W(PD_QBUF_W + 1)
) u_pd_hin_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .port_rst_n      (port_rst_n),
    .rcfg_init_done  (rcfg_init_done),
    .port_rst_q      (port_rst_q),
    .port_idle       (port_idle),
    .pd_cdt_req      (pd_cdt_req),
    .pd_cdt_wd       (pd_cdt_wd),
    .pd_cdt_snp_rsp  (pd_cdt_snp_rsp),
    .hdr_cdt_q       (hdr_cdt_q),
    .wd_cdt_q        (wd_cdt_q),
    .snp_cdt_q       (snp_cdt_q),
    .iq_count        (iq_count),
    .iq_full         (iq_full),
    .iq_empty        (iq_empty),
    .launch          (launch),
    .rcfg_hold       (rcfg_hold),
    .resv_q          (resv_q),
    .qos_buf_pop     (qos_buf_pop),
    .map_drop        (map_drop),
    .req_vld_s1      (req_vld_s1),
    .req_slot_s1     (req_slot_s1),
    .trk_idx         (trk_idx),
    .trk_free_count  (trk_free_count),
    .slot_idx        (slot_idx),
    .slot_free_count (slot_free_count),
    .rsp_dc_free     (rsp_dc_free),
    .rsp_ndc_free    (rsp_ndc_free),
    .rsp_dc_idx      (rsp_dc_idx),
    .rsp_ndc_idx     (rsp_ndc_idx),
    .slot_free_vld   (slot_free_vld),
    .slot_free       (slot_free),
    .rsp_dc_take     (rsp_dc_take),
    .rsp_ndc_take    (rsp_ndc_take),
    .snp_take        (snp_take),
    .hin_dc_cdt_ok   (hin_dc_cdt_ok),
    .hin_ndc_cdt_ok  (hin_ndc_cdt_ok),
    .hin_snp_cdt_ok  (hin_snp_cdt_ok),
    .host_snp_rsp_vld(host_snp_rsp_vld),
    .hin_srsp_vld    (hin_srsp_vld),
    .sf_srsp_bad     (sf_srsp_bad),
    .perr_srsp_q     (perr_srsp_q),
    .hin_perr_lost   (hin_perr_lost)
);
