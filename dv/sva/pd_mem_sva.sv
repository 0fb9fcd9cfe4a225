module pd_mem_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         sf_iss_vld,
    input logic [  2:0] iss_op,
    input logic         rd_issue,
    input logic         wr_issue,
    input logic [ 30:0] iss_cline,
    input logic [ 30:0] wr_cline,
    input logic [  7:0] rd_id,
    input logic [  7:0] wr_id,
    input logic         rd_id_avail,
    input logic         wr_id_avail,
    input logic         mem_stop,
    input logic         ar_full,
    input logic         axi_awvalid,
    input logic         axi_awready,
    input logic [  7:0] axi_awid,
    input logic [ 39:0] axi_awaddr,
    input logic         axi_wvalid,
    input logic         axi_wready,
    input logic [511:0] axi_wdata,
    input logic [ 63:0] axi_wstrb,
    input logic         axi_bvalid,
    input logic         axi_bready,
    input logic [  7:0] axi_bid,
    input logic         axi_arvalid,
    input logic         axi_arready,
    input logic [  7:0] axi_arid,
    input logic [ 39:0] axi_araddr,
    input logic         axi_rvalid,
    input logic         axi_rready,
    input logic [  7:0] axi_rid,
    input logic         axi_rlast,
    input logic         mem_r_vld,
    input logic [  7:0] mem_r_rdid,
    input logic [ 30:0] mem_r_line,
    input logic         mem_b_vld,
    input logic [ 30:0] mem_b_line,
    input logic         mem_r_drop,
    input logic         mem_r_drop_id,
    input logic         mem_r_drop_last,
    input logic         mem_b_drop,
    input logic         wr_free_vld,
    input logic [  7:0] wr_free_id,
    input logic         rsp_rdid_free_vld,
    input logic [  7:0] rsp_rdid_free
);

  localparam logic [1:0] ID_FREE = 2'd0;
  localparam logic [1:0] ID_ISSUED = 2'd1;
  localparam logic [1:0] ID_RETURNED = 2'd2;
  localparam int STOP_SLACK = 4;

  // shadow id states
  logic [ 1:0] rd_state       [256];
  logic        wr_busy        [256];
  logic [30:0] rd_line        [256];
  logic [30:0] wr_line        [256];
  logic [ 7:0] b_id_s1;
  logic [ 7:0] b_id_s2;
  int          issues_in_stop;

  // ids outstanding at the port, from the cycle after the address handshake
  // until the response that ends them
  logic        rd_outst       [256];
  logic        wr_outst       [256];
  wire         r_beat = axi_rvalid && axi_rready;
  wire         b_beat = axi_bvalid && axi_bready;
  wire         r_known = rd_outst[axi_rid];
  wire         b_known = wr_outst[axi_bid];
  wire         r_take = r_beat && r_known && axi_rlast;
  wire         b_take = b_beat && b_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 256; i++) begin
        rd_state[i] <= ID_FREE;
        wr_busy[i]  <= 1'b0;
        rd_outst[i] <= 1'b0;
        wr_outst[i] <= 1'b0;
      end
      issues_in_stop <= 0;
    end else begin
      if (r_take) rd_state[axi_rid] <= ID_RETURNED;
      if (r_take) rd_outst[axi_rid] <= 1'b0;
      if (axi_arvalid && axi_arready) rd_outst[axi_arid] <= 1'b1;
      if (b_take) wr_outst[axi_bid] <= 1'b0;
      if (axi_awvalid && axi_awready) wr_outst[axi_awid] <= 1'b1;
      if (rsp_rdid_free_vld) rd_state[rsp_rdid_free] <= ID_FREE;
      if (rd_issue) begin
        rd_state[rd_id] <= ID_ISSUED;
        rd_line[rd_id]  <= iss_cline;
      end
      if (b_take) wr_busy[axi_bid] <= 1'b0;
      if (wr_issue) begin
        wr_busy[wr_id] <= 1'b1;
        wr_line[wr_id] <= wr_cline;
      end
      b_id_s1 <= axi_bid;
      b_id_s2 <= b_id_s1;
      issues_in_stop <= mem_stop ? issues_in_stop + int'(sf_iss_vld) : 0;
    end
  end

  // issue
  a_iss_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_iss_vld |-> iss_op inside {3'd0, 3'd1, 3'd2, 3'd4, 3'd5, 3'd6});
  a_rd_id_avail :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> rd_id_avail);
  a_wr_id_avail :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> wr_id_avail);
  a_rd_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> rd_state[rd_id] == ID_FREE);
  a_wr_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) wr_issue |-> !wr_busy[wr_id]);
  a_stop_slack :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_stop && sf_iss_vld |-> issues_in_stop < STOP_SLACK);
  a_arq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rd_issue |-> !ar_full);

  // No response is taken while the block is in reset. The first edge is left
  // out, because a reset that is low from time zero reaches the flops only there.
  logic after_first_edge = 1'b0;
  always @(posedge clk) after_first_edge <= 1'b1;

  a_resp_refused_in_reset :
  assert property (@(posedge clk) after_first_edge && !rst_n |-> !axi_rready && !axi_bready);

  // axi request channels hold still until taken
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ));
  a_aw_with_w :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_awvalid) |-> axi_wvalid);
  a_w_with_aw :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(axi_wvalid) |-> axi_awvalid);
  a_addr_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      (axi_arvalid |-> axi_araddr[5:0] == 6'd0) and (axi_awvalid |-> axi_awaddr[5:0] == 6'd0));

  // an outstanding id belongs to a request in flight
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_beat && r_known |-> rd_state[axi_rid] == ID_ISSUED);
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) b_beat && b_known |-> wr_busy[axi_bid]);
  a_rd_table_order :
  assert property (@(posedge clk) disable iff (!rst_n) r_take && rd_issue |-> axi_rid != rd_id);
  a_wr_table_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_take && wr_issue |-> axi_bid != wr_id);

  // Every beat leaves as a return or as a drop, three cycles later for r and
  // two for b. A dropped beat completes nothing and frees no write id.
  logic [2:0] r_take_d;
  logic [2:0] r_drop_d;
  logic [2:0] r_unknown_d;
  logic [2:0] r_partial_d;
  logic [1:0] b_take_d;
  logic [1:0] b_drop_d;
  logic       wr_free_exp;
  logic [7:0] wr_free_exp_id;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_take_d    <= '0;
      r_drop_d    <= '0;
      b_take_d    <= '0;
      b_drop_d    <= '0;
      wr_free_exp <= 1'b0;
    end else begin
      r_take_d    <= {r_take_d[1:0], r_take};
      r_drop_d    <= {r_drop_d[1:0], r_beat && !(r_known && axi_rlast)};
      b_take_d    <= {b_take_d[0], b_take};
      b_drop_d    <= {b_drop_d[0], b_beat && !b_known};
      wr_free_exp <= b_take;
    end
  end

  always_ff @(posedge clk) begin
    r_unknown_d    <= {r_unknown_d[1:0], !r_known};
    r_partial_d    <= {r_partial_d[1:0], !axi_rlast};
    wr_free_exp_id <= axi_bid;
  end

  a_r_return :
  assert property (@(posedge clk) disable iff (!rst_n) mem_r_vld == r_take_d[2]);
  a_r_drop :
  assert property (@(posedge clk) disable iff (!rst_n) mem_r_drop == r_drop_d[2]);
  a_r_drop_info :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_r_drop |-> mem_r_drop_id == r_unknown_d[2] && mem_r_drop_last == r_partial_d[2]);
  a_b_return :
  assert property (@(posedge clk) disable iff (!rst_n) mem_b_vld == b_take_d[1]);
  a_b_drop :
  assert property (@(posedge clk) disable iff (!rst_n) mem_b_drop == b_drop_d[1]);
  a_wr_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_free_vld == wr_free_exp && (!wr_free_vld || wr_free_id == wr_free_exp_id));
  a_rdid_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_rdid_free_vld |-> rd_state[rsp_rdid_free] == ID_RETURNED);

  // returns name the line their id was issued with
  a_r_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_r_vld |-> mem_r_line == rd_line[mem_r_rdid]);
  a_b_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_b_vld |-> mem_b_line == wr_line[b_id_s2]);

endmodule

module pd_mem_wpath_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        wr_push,
    input logic        wq_full,
    input logic        wq_pop,
    input logic        wq_empty,
    input logic        mem_wd_rd_vld,
    input logic        wds_wd_rd_gnt,
    input logic        wds_wd_rd_dvld,
    input logic        mem_wb_rd_vld,
    input logic        fetch_vld_s2,
    input logic        fetch_zero,
    input logic        fetch_wb,
    input logic        w_hs,
    input logic        head_wb,
    input logic        head_zero,
    input logic [63:0] axi_wstrb,
    input logic        mem_slot_free_vld,
    input logic [ 2:0] reserved_q,
    input logic [ 2:0] wbuf_count,
    input logic        wbuf_full,
    input logic        wbuf_pop,
    input logic        aw_sent_q,
    input logic        w_sent_q
);

  localparam int WBUF_DEPTH = 4;

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_push |-> !wq_full || wq_pop);
  a_wq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) wq_pop |-> !wq_empty);
  a_gnt_asked :
  assert property (@(posedge clk) disable iff (!rst_n) wds_wd_rd_gnt |-> mem_wd_rd_vld);
  a_data_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      wds_wd_rd_dvld == (fetch_vld_s2 && !fetch_zero && !fetch_wb));
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(mem_wd_rd_vld && mem_wb_rd_vld));
  a_wb_taken :
  assert property (@(posedge clk) disable iff (!rst_n) mem_wb_rd_vld |-> wq_pop);
  a_wb_all_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) w_hs && head_wb |-> axi_wstrb == '1);
  a_slot_free_store :
  assert property (@(posedge clk) disable iff (!rst_n) mem_slot_free_vld |-> $past(
      w_hs && !head_wb && !head_zero
  ));
  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      reserved_q <= WBUF_DEPTH && wbuf_count <= reserved_q);
  a_wbuf_room :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_vld_s2 |-> !wbuf_full || wbuf_pop);
  a_not_both_sent :
  assert property (@(posedge clk) disable iff (!rst_n) !(aw_sent_q && w_sent_q));

endmodule

bind pd_mem pd_mem_sva u_pd_mem_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .sf_iss_vld       (sf_iss_vld),
    .iss_op           (iss_op),
    .rd_issue         (rd_issue),
    .wr_issue         (wr_issue_q),
    .iss_cline        (iss_cline),
    .wr_cline         (wr_cline_q),
    .rd_id            (rd_id),
    .wr_id            (wr_id),
    .rd_id_avail      (rd_id_avail),
    .wr_id_avail      (wr_id_avail),
    .mem_stop         (mem_stop),
    .ar_full          (ar_full),
    .axi_awvalid      (axi_awvalid),
    .axi_awready      (axi_awready),
    .axi_awid         (axi_awid),
    .axi_awaddr       (axi_awaddr),
    .axi_wvalid       (axi_wvalid),
    .axi_wready       (axi_wready),
    .axi_wdata        (axi_wdata),
    .axi_wstrb        (axi_wstrb),
    .axi_bvalid       (axi_bvalid),
    .axi_bready       (axi_bready),
    .axi_bid          (axi_bid),
    .axi_arvalid      (axi_arvalid),
    .axi_arready      (axi_arready),
    .axi_arid         (axi_arid),
    .axi_araddr       (axi_araddr),
    .axi_rvalid       (axi_rvalid),
    .axi_rready       (axi_rready),
    .axi_rid          (axi_rid),
    .axi_rlast        (axi_rlast),
    .mem_r_vld        (mem_r_vld),
    .mem_r_rdid       (mem_r_rdid),
    .mem_r_line       (mem_r_line),
    .mem_b_vld        (mem_b_vld),
    .mem_b_line       (mem_b_line),
    .mem_r_drop       (mem_r_drop),
    .mem_r_drop_id(mem_r_drop_id),
    .mem_r_drop_last(mem_r_drop_last),
    .mem_b_drop       (mem_b_drop),
    .wr_free_vld      (b_take_s1),
    .wr_free_id       (b_id_s1),
    .rsp_rdid_free_vld(rsp_rdid_free_vld),
    .rsp_rdid_free    (rsp_rdid_free)
);

bind pd_mem_wpath pd_mem_wpath_sva u_pd_mem_wpath_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .wr_push          (wr_push),
    .wq_full          (wq_full),
    .wq_pop           (wq_pop),
    .wq_empty         (wq_empty),
    .mem_wd_rd_vld    (mem_wd_rd_vld),
    .wds_wd_rd_gnt    (wds_wd_rd_gnt),
    .wds_wd_rd_dvld   (wds_wd_rd_dvld),
    .mem_wb_rd_vld    (mem_wb_rd_vld),
    .fetch_vld_s2     (fetch_vld_s2),
    .fetch_zero       (fetch_zero),
    .fetch_wb         (fetch_wb),
    .w_hs             (w_hs),
    .head_wb          (wbuf_head[WQ_WB]),
    .head_zero        (wbuf_head[WQ_ZERO]),
    .axi_wstrb        (axi_wstrb),
    .mem_slot_free_vld(mem_slot_free_vld),
    .reserved_q       (reserved_q),
    .wbuf_count       (wbuf_count),
    .wbuf_full        (wbuf_full),
    .wbuf_pop         (wbuf_pop),
    .aw_sent_q        (aw_sent_q),
    .w_sent_q         (w_sent_q)
);
