module pd_rsp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] mem_r_vld,
    input logic [15:0] mem_r_rdid,
    input logic [21:0] mem_r_rid,
    input logic [ 1:0] mem_b_vld,
    input logic [21:0] mem_b_rid,
    input logic [ 1:0] sel_vld,
    input logic [ 3:0] sel_host,
    input logic [ 3:0] hin_dc_cdt_ok,
    input logic [ 3:0] hin_ndc_cdt_ok,
    input logic [ 3:0] hin_port_rst,
    input logic [ 3:0] port_rst_q,
    input logic [ 3:0] host_ready,
    input logic [ 3:0] rsp_dc_take,
    input logic [ 3:0] rsp_ndc_take,
    input logic [ 3:0] rsp_dc_free,
    input logic [ 3:0] serve0,
    input logic [ 3:0] serve1,
    input logic [ 1:0] out_drop,
    input logic [ 3:0] host_dc_vld,
    input logic [ 3:0] host_ndc_vld,
    input logic [ 1:0] out_vld,
    input logic [ 1:0] scrub_vld_s3,
    input logic [ 1:0] rsp_rdid_free_vld,
    input logic [15:0] rsp_rdid_free,
    input logic [ 1:0] rsp_rd_retire_vld,
    input logic [ 5:0] rsp_rd_retire_src
);

  localparam logic [2:0] SRC_BG = 3'd4;
  localparam int SCRUB_FREE_LAT = 3;

  // scrub reads: released once, on the free port's empty cycle, a fixed time after the return
  logic scrub_held[2][256];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) for (int i = 0; i < 256; i++) scrub_held[c][i] <= 1'b0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (rsp_rdid_free_vld[c] && rsp_rd_retire_src[c*3+:3] == SRC_BG)
          scrub_held[c][rsp_rdid_free[c*8+:8]] <= 1'b0;
        if (mem_r_vld[c] && mem_r_rid[c*11+8+:3] == SRC_BG)
          scrub_held[c][mem_r_rdid[c*8+:8]] <= 1'b1;
      end
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_chan
    a_scrub_new :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_r_vld[c] && mem_r_rid[c*11+8+:3] == SRC_BG |-> !scrub_held[c][mem_r_rdid[c*8+:8]]);
    a_scrub_freed :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_r_vld[c] && mem_r_rid[c*11+8+:3] == SRC_BG |-> ##SCRUB_FREE_LAT
        rsp_rdid_free_vld[c] && rsp_rd_retire_vld[c] && rsp_rd_retire_src[c*3+:3] == SRC_BG &&
        rsp_rdid_free[c*8+:8] == $past(
        mem_r_rdid[c*8+:8], SCRUB_FREE_LAT
    ));
    a_scrub_free_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        rsp_rdid_free_vld[c] && rsp_rd_retire_src[c*3+:3] == SRC_BG |->
        scrub_held[c][rsp_rdid_free[c*8+:8]]);
    a_scrub_port_free :
    assert property (@(posedge clk) disable iff (!rst_n) !(out_vld[c] && scrub_vld_s3[c]));
    a_free_with_retire :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_rdid_free_vld[c] == rsp_rd_retire_vld[c]);
  end

  // one data completion per port and cycle
  a_sel_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld == 2'b11 |-> sel_host[1:0] != sel_host[3:2]);

  for (genvar h = 0; h < 4; h++) begin : g_host
    a_dc_credit :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_dc_take[h] |-> hin_dc_cdt_ok[h]);
    a_ndc_credit :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_ndc_take[h] |-> hin_ndc_cdt_ok[h]);
    a_dc_no_take_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_dc_take[h] |-> !hin_port_rst[h]);
    a_ndc_no_take_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_ndc_take[h] |-> !hin_port_rst[h]);
    a_no_take_in_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_rst_q[h] |-> !rsp_dc_take[h] && !rsp_ndc_take[h]);

    // the unit's copy of the port reset follows pd_hin one cycle late, and the credit
    // count of the port is zero in the cycle between
    a_port_rst_reg :
    assert property (@(posedge clk) disable iff (!rst_n)
        $past(rst_n) |-> port_rst_q[h] == $past(hin_port_rst[h]));
    a_port_rst_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n)
        hin_port_rst[h] && !port_rst_q[h] |-> !hin_dc_cdt_ok[h] && !hin_ndc_cdt_ok[h]);
    a_one_buffer :
    assert property (@(posedge clk) disable iff (!rst_n) !(serve0[h] && serve1[h]));
    a_take_then_free :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_dc_take[h] |-> ##2 rsp_dc_free[h]);
    a_free_after_take :
    assert property (@(posedge clk) disable iff (!rst_n)
        serve0[h] && !out_drop[0] || serve1[h] && !out_drop[1] |-> $past(
        rsp_dc_take[h], 2
    ));
    a_dc_sent_freed :
    assert property (@(posedge clk) disable iff (!rst_n) host_dc_vld[h] |-> $past(
        rsp_dc_free[h]
    ) && !$past(
        hin_port_rst[h]
    ));
    a_ndc_not_in_reset :
    assert property (@(posedge clk) disable iff (!rst_n) host_ndc_vld[h] |-> !$past(
        hin_port_rst[h]
    ));

    // the port's reset gate: a completion loaded for the port leaves exactly when it is ready
    a_dc_ready :
    assert property (@(posedge clk) disable iff (!rst_n) host_dc_vld[h] |-> host_ready[h]);
    a_ndc_ready :
    assert property (@(posedge clk) disable iff (!rst_n) host_ndc_vld[h] |-> host_ready[h]);
    a_dc_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        (serve0[h] && !out_drop[0] || serve1[h] && !out_drop[1]) && !port_rst_q[h] |=>
        host_dc_vld[h] == host_ready[h]);
  end

endmodule

module pd_rsp_rbuf_sva #(
    parameter int CNT_W = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             wr_vld,
    input logic [      7:0] wr_rdid,
    input logic [      1:0] wr_host,
    input logic [      3:0] ready,
    input logic             sel_vld,
    input logic [      1:0] sel_host,
    input logic [      7:0] sel_id,
    input logic             out_vld,
    input logic [      7:0] out_rdid,
    input logic [      1:0] out_host,
    input logic [      1:0] front_cnt_q[4],
    input logic [CNT_W-1:0] sub_cnt_q  [8],
    input logic [      3:0] mv_sub_q,
    input logic             wr_front,
    input logic             link_we,
    input logic [      2:0] wr_slot,
    input logic [      3:0] mv_need,
    input logic             mv_vld,
    input logic [      1:0] mv_host,
    input logic             mv_sub,
    input logic [      7:0] mv_id,
    input logic             link_s1_vld,
    input logic [      1:0] link_s1_host,
    input logic             link_s1_sub
);

  localparam logic [1:0] ENTRY_EMPTY = 2'd0;
  localparam logic [1:0] ENTRY_READY = 2'd1;
  localparam logic [1:0] ENTRY_READ = 2'd2;

  // shadow entry state and one arrival-order queue per host
  logic [1:0] state   [256];
  logic [1:0] owner   [256];
  logic [7:0] order   [  4] [256];
  logic [7:0] order_wr[  4];
  logic [7:0] order_rd[  4];
  int         queued  [  4];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) state[i] <= ENTRY_EMPTY;
      for (int h = 0; h < 4; h++) begin
        order_wr[h] <= 8'd0;
        order_rd[h] <= 8'd0;
        queued[h]   <= 0;
      end
    end else begin
      if (out_vld) state[out_rdid] <= ENTRY_EMPTY;
      if (sel_vld) begin
        state[sel_id] <= ENTRY_READ;
        order_rd[sel_host] <= order_rd[sel_host] + 8'd1;
      end
      if (wr_vld) begin
        state[wr_rdid] <= ENTRY_READY;
        owner[wr_rdid] <= wr_host;
        order[wr_host][order_wr[wr_host]] <= wr_rdid;
        order_wr[wr_host] <= order_wr[wr_host] + 8'd1;
      end
      for (int h = 0; h < 4; h++) begin
        queued[h] <= queued[h] + int'(wr_vld && wr_host == h) - int'(sel_vld && sel_host == h);
      end
    end
  end

  a_write_empty :
  assert property (@(posedge clk) disable iff (!rst_n) wr_vld |-> state[wr_rdid] == ENTRY_EMPTY);
  a_sel_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld |-> ready[sel_host] && state[sel_id] == ENTRY_READY && owner[sel_id] == sel_host);
  a_sel_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      sel_vld |-> sel_id == order[sel_host][order_rd[sel_host]]);
  a_out_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_vld |-> state[out_rdid] == ENTRY_READ && owner[out_rdid] == out_host);

  // list logic: a move takes the next waiting entry in arrival order, never one whose
  // link read is still in flight, and the front plus both sublists hold every waiting entry
  a_move_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_vld |-> mv_id == order[mv_host][order_rd[mv_host]+8'(front_cnt_q[mv_host])]);
  a_move_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      mv_vld |-> !(link_s1_vld && link_s1_host == mv_host && link_s1_sub == mv_sub));
  a_move_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mv_need));
  a_front_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_front |-> queued[wr_host] == int'(front_cnt_q[wr_host]));
  a_link_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      link_we |-> sub_cnt_q[wr_slot] != '0 && wr_slot[2:1] == wr_host);

  for (genvar h = 0; h < 4; h++) begin : g_list
    // every waiting entry can be sent at once, so a buffer pops once a cycle
    a_ready_count :
    assert property (@(posedge clk) disable iff (!rst_n) ready[h] == (queued[h] != 0));
    a_list_count :
    assert property (@(posedge clk) disable iff (!rst_n)
        queued[h] == int'(front_cnt_q[h]) + int'(sub_cnt_q[2*h]) + int'(sub_cnt_q[2*h+1]));
    a_front_bound :
    assert property (@(posedge clk) disable iff (!rst_n) front_cnt_q[h] <= 2'd2);
    a_sub_turns :
    assert property (@(posedge clk) disable iff (!rst_n)
        sub_cnt_q[2*h+mv_sub_q[h]] - sub_cnt_q[2*h+(1-mv_sub_q[h])] inside {CNT_W'(0), CNT_W'(1)});
    c_back_to_back :
    cover property (@(posedge clk) disable iff (!rst_n)
        sel_vld && sel_host == h && mv_vld && mv_host == h ##1
        sel_vld && sel_host == h && mv_vld && mv_host == h ##1
        sel_vld && sel_host == h);
  end

endmodule

module pd_rsp_ndc_sva #(
    parameter int DEPTH = 256
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      1:0] b_vld,
    input logic [     15:0] b_idx,
    input logic             err_vld,
    input logic [      7:0] err_idx,
    input logic [DEPTH-1:0] pend_q,
    input logic             sel,
    input logic [      7:0] pick,
    input logic             cdt_ok,
    input logic             port_rst,
    input logic             take
);

  a_b0_new :
  assert property (@(posedge clk) disable iff (!rst_n) b_vld[0] |-> !pend_q[b_idx[7:0]]);
  a_b1_new :
  assert property (@(posedge clk) disable iff (!rst_n) b_vld[1] |-> !pend_q[b_idx[15:8]]);
  a_err_new :
  assert property (@(posedge clk) disable iff (!rst_n) err_vld |-> !pend_q[err_idx]);
  a_b_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_vld == 2'b11 |-> b_idx[7:0] != b_idx[15:8]);
  a_err_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      err_vld |-> !(b_vld[0] && b_idx[7:0] == err_idx) && !(b_vld[1] && b_idx[15:8] == err_idx));
  a_pick_pending :
  assert property (@(posedge clk) disable iff (!rst_n) sel |-> pend_q[pick]);
  a_take_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> cdt_ok && !port_rst);
  a_no_stall :
  assert property (@(posedge clk) disable iff (!rst_n) (|pend_q) && cdt_ok |-> sel);

endmodule

bind pd_rsp pd_rsp_sva u_pd_rsp_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .mem_r_vld        (mem_r_vld),
    .mem_r_rdid       (mem_r_rdid),
    .mem_r_rid        (mem_r_rid),
    .mem_b_vld        (mem_b_vld),
    .mem_b_rid        (mem_b_rid),
    .sel_vld          (sel_vld),
    .sel_host         (sel_host),
    .hin_dc_cdt_ok    (hin_dc_cdt_ok),
    .hin_ndc_cdt_ok   (hin_ndc_cdt_ok),
    .hin_port_rst     (hin_port_rst),
    .port_rst_q       (port_rst_q),
    .host_ready       (host_ready),
    .rsp_dc_take      (rsp_dc_take),
    .rsp_ndc_take     (rsp_ndc_take),
    .rsp_dc_free      (rsp_dc_free),
    .serve0           (serve0),
    .serve1           (serve1),
    .out_drop         (out_drop),
    .host_dc_vld      (host_dc_vld),
    .host_ndc_vld     (host_ndc_vld),
    .out_vld          (out_vld),
    .scrub_vld_s3     (scrub_vld_s3),
    .rsp_rdid_free_vld(rsp_rdid_free_vld),
    .rsp_rdid_free    (rsp_rdid_free),
    .rsp_rd_retire_vld(rsp_rd_retire_vld),
    .rsp_rd_retire_src(rsp_rd_retire_src)
);

bind pd_rsp_rbuf pd_rsp_rbuf_sva #(
    .CNT_W(SUB_CNT_W)
) u_pd_rsp_rbuf_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .wr_vld      (wr_vld),
    .wr_rdid     (wr_rdid),
    .wr_host     (wr_host),
    .ready       (ready),
    .sel_vld     (sel_vld),
    .sel_host    (sel_host),
    .sel_id      (sel_entry[PD_AXI_ID_W-1:0]),
    .out_vld     (out_vld),
    .out_rdid    (out_rdid),
    .out_host    (out_host),
    .front_cnt_q (front_cnt_q),
    .sub_cnt_q   (sub_cnt_q),
    .mv_sub_q    (mv_sub_q),
    .wr_front    (wr_front),
    .link_we     (link_we),
    .wr_slot     (wr_slot),
    .mv_need     (mv_need),
    .mv_vld      (mv_vld),
    .mv_host     (mv_host),
    .mv_sub      (mv_sub),
    .mv_id       (mv_entry[PD_AXI_ID_W-1:0]),
    .link_s1_vld (link_s1_vld),
    .link_s1_host(link_s1_host),
    .link_s1_sub (link_s1_sub)
);

bind pd_rsp_ndc pd_rsp_ndc_sva #(
    .DEPTH(PD_TRK_DEPTH)
) u_pd_rsp_ndc_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .b_vld   (b_vld),
    .b_idx   (b_idx),
    .err_vld (err_vld),
    .err_idx (err_idx),
    .pend_q  (pend_q),
    .sel     (sel),
    .pick    (pick),
    .cdt_ok  (cdt_ok),
    .port_rst(port_rst),
    .take    (take)
);
