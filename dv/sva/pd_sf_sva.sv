module pd_sf_trk_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  1:0] lane_q_vld,
    input logic [  1:0] lane_alloc_vld,
    input logic [  1:0] trk_free_ok,
    input logic [ 11:0] trk_free_id,
    input logic [  1:0] trk_rel_vld,
    input logic [ 11:0] trk_rel_id,
    input logic [  1:0] trk_hit,
    input logic [ 11:0] trk_hit_id,
    input logic [  3:0] hin_port_rst,
    input logic [  3:0] hin_srsp_vld,
    input logic [ 23:0] hin_srsp_id,
    input logic [  3:0] sf_srsp_bad,
    input logic [ 23:0] sf_srsp_bad_id,
    input logic         sf_to_vld,
    input logic [  3:0] sf_to_hosts,
    input logic [  6:0] sf_trk_count,
    input logic [  3:0] snp_send,
    input logic [ 23:0] snp_send_id,
    input logic [ 63:0] alloc_q,
    input logic [ 63:0] busy,
    input logic [ 63:0] fire,
    input logic [ 63:0] match0,
    input logic [ 63:0] match1,
    input logic [255:0] trk_queued,
    input logic         snp_xlt_done,
    input logic [  5:0] snp_xlt_done_id,
    input logic [  1:0] snp_xlt_done_host,
    input logic [255:0] xlt_q
);

  localparam int E = 64;
  localparam int H = 4;
  localparam int IDLE_MAX = E + 4;

  // shadow of held entries and of snoops sent and unanswered
  logic [  E-1:0] held_q;
  logic [  E-1:0] held_d;
  logic [  E-1:0] held_lane_q;
  logic [H*E-1:0] out_q;
  logic [H*E-1:0] out_d;
  logic [  H-1:0] srsp_out;
  logic [  E-1:0] out_any;
  int             idle_age_q  [E];

  always_comb begin
    held_d = held_q;
    for (int c = 0; c < 2; c++) begin
      if (trk_rel_vld[c]) held_d[trk_rel_id[c*6+:6]] = 1'b0;
    end
    for (int c = 0; c < 2; c++) begin
      if (lane_alloc_vld[c]) held_d[trk_free_id[c*6+:6]] = 1'b1;
    end
    out_d = out_q;
    for (int h = 0; h < H; h++) begin
      srsp_out[h] = out_q[h*E+hin_srsp_id[h*6+:6]];
      if (hin_srsp_vld[h]) out_d[h*E+hin_srsp_id[h*6+:6]] = 1'b0;
      for (int e = 0; e < E; e++) begin
        if (hin_port_rst[h] || fire[e]) out_d[h*E+e] = 1'b0;
      end
      if (snp_send[h]) out_d[h*E+snp_send_id[h*6+:6]] = 1'b1;
    end
    for (int e = 0; e < E; e++) begin
      out_any[e] = out_q[0*E+e] || out_q[1*E+e] || out_q[2*E+e] || out_q[3*E+e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      out_q  <= '0;
    end else begin
      held_q <= held_d;
      out_q  <= out_d;
      for (int c = 0; c < 2; c++) begin
        if (lane_alloc_vld[c]) held_lane_q[trk_free_id[c*6+:6]] <= 1'(c);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int e = 0; e < E; e++) idle_age_q[e] <= 0;
    end else begin
      for (int e = 0; e < E; e++) begin
        idle_age_q[e] <= (held_q[e] && !busy[e]) ? idle_age_q[e] + 1 : 0;
      end
    end
  end

  // occupancy
  a_count_max :
  assert property (@(posedge clk) disable iff (!rst_n) sf_trk_count <= 7'd64);
  a_count_shadow :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sf_trk_count) == $countones(held_q));
  a_alloc_flops :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q == held_q);

  // allocation only of a free entry offered to that lane
  a_alloc_ok0 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_alloc_vld[0] |-> trk_free_ok[0]);
  a_alloc_ok1 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_alloc_vld[1] |-> trk_free_ok[1]);
  a_alloc_free0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_ok[0] |-> !held_q[trk_free_id[5:0]]);
  a_alloc_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_ok[1] |-> !held_q[trk_free_id[11:6]]);
  a_alloc_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_ok[1] |-> trk_free_ok[0] && trk_free_id[5:0] != trk_free_id[11:6]);

  // releases: held, of the right lane, not busy, never twice
  for (genvar c = 0; c < 2; c++) begin : g_lane
    a_rel_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> held_q[trk_rel_id[c*6+:6]] && held_lane_q[trk_rel_id[c*6+:6]] == 1'(c));
    a_rel_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> !busy[trk_rel_id[c*6+:6]]);
    a_rel_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> !out_any[trk_rel_id[c*6+:6]]);
    a_hit_held :
    assert property (@(posedge clk) disable iff (!rst_n) trk_hit[c] |-> held_q[trk_hit_id[c*6+:6]]);
  end

  a_rel_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_vld == 2'b11 |-> trk_rel_id[5:0] != trk_rel_id[11:6]);
  a_match_one0 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_q_vld[0] |-> $onehot0(match0));
  a_match_one1 :
  assert property (@(posedge clk) disable iff (!rst_n) lane_q_vld[1] |-> $onehot0(match1));

  // an entry with nothing left to do is released: its lane releases one a
  // cycle from the second idle cycle on
  logic [1:0] idle_wait;

  always_comb begin
    idle_wait = '0;
    for (int e = 0; e < E; e++) begin
      if (held_q[e] && idle_age_q[e] >= 2) idle_wait[held_lane_q[e]] = 1'b1;
    end
  end

  a_rel_progress0 :
  assert property (@(posedge clk) disable iff (!rst_n) idle_wait[0] |-> trk_rel_vld[0]);
  a_rel_progress1 :
  assert property (@(posedge clk) disable iff (!rst_n) idle_wait[1] |-> trk_rel_vld[1]);

  for (genvar e = 0; e < E; e++) begin : g_entry
    a_not_lost :
    assert property (@(posedge clk) disable iff (!rst_n) idle_age_q[e] <= IDLE_MAX);
  end

  // snoops: one outstanding per ID and host, each answered exactly once
  for (genvar h = 0; h < H; h++) begin : g_host
    a_send_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_send[h] |-> !out_q[h*E+snp_send_id[h*6+:6]]);
    a_send_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_send[h] |-> held_q[snp_send_id[h*6+:6]] && trk_queued[h*E+snp_send_id[h*6+:6]]);
    a_send_not_reset :
    assert property (@(posedge clk) disable iff (!rst_n) snp_send[h] |-> !hin_port_rst[h]);
    a_srsp_judged :
    assert property (@(posedge clk) disable iff (!rst_n)
        hin_srsp_vld[h] |=> sf_srsp_bad[h] == !$past(
        srsp_out[h]
    ) && sf_srsp_bad_id[h*6+:6] == $past(
        hin_srsp_id[h*6+:6]
    ));
    a_srsp_bad_only :
    assert property (@(posedge clk) disable iff (!rst_n) !hin_srsp_vld[h] |=> !sf_srsp_bad[h]);
    a_reset_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        hin_port_rst[h] ##1 hin_port_rst[h] |-> trk_queued[h*E+:E] == '0);
  end

  // a time-out names a host it completed
  a_to_hosts :
  assert property (@(posedge clk) disable iff (!rst_n) sf_to_vld |-> sf_to_hosts != 4'd0);
  a_to_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !sf_to_vld |-> sf_to_hosts == 4'd0);

  // every translation result answers a translation in flight
  a_xlt_done_started :
  assert property (@(posedge clk) disable iff (!rst_n)
      snp_xlt_done |-> xlt_q[snp_xlt_done_host*E+snp_xlt_done_id]);

endmodule

module pd_sf_snp_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] hin_snp_cdt_ok,
    input logic [ 3:0] hin_port_rst,
    input logic [ 3:0] sf_snp_take,
    input logic [ 3:0] sf_snp_vld,
    input logic        sf_rev_req,
    input logic [10:0] sf_rev_addr,
    input logic        map_rev_gnt,
    input logic        sf_xlt_vld,
    input logic        dec_xlt_vld
);

  for (genvar h = 0; h < 4; h++) begin : g_host
    a_take_credit :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_take[h] |-> hin_snp_cdt_ok[h]);
    a_take_not_reset :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_take[h] |-> !hin_port_rst[h]);
    a_vld_not_reset :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_vld[h] |-> !hin_port_rst[h]);
    a_vld_after_take :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_vld[h] |-> $past(sf_snp_take[h]));
  end

  // the reverse read is held until granted; translations answer in order
  logic [2:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else warm_q <= {warm_q[1:0], 1'b1};
  end

  a_rev_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_rev_req && !map_rev_gnt |=> sf_rev_req && $stable(
      sf_rev_addr
  ));
  a_xlt_answer :
  assert property (@(posedge clk) disable iff (!rst_n || !warm_q[2]) dec_xlt_vld == $past(
      sf_xlt_vld, 3
  ));

endmodule

bind pd_sf_trk pd_sf_trk_sva u_pd_sf_trk_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_q_vld    (lane_q_vld),
    .lane_alloc_vld(lane_alloc_vld),
    .trk_free_ok   (trk_free_ok),
    .trk_free_id   (trk_free_id),
    .trk_rel_vld   (trk_rel_vld),
    .trk_rel_id    (trk_rel_id),
    .trk_hit       (trk_hit),
    .trk_hit_id    (trk_hit_id),
    .hin_port_rst  (hin_port_rst),
    .hin_srsp_vld  (hin_srsp_vld),
    .hin_srsp_id   (hin_srsp_id),
    .sf_srsp_bad   (sf_srsp_bad),
    .sf_srsp_bad_id(sf_srsp_bad_id),
    .sf_to_vld     (sf_to_vld),
    .sf_to_hosts   (sf_to_hosts),
    .sf_trk_count  (sf_trk_count),
    .snp_send      (snp_send),
    .snp_send_id   (snp_send_id),
    .alloc_q       (alloc_q),
    .busy          (busy),
    .fire          (fire),
    .match0        (g_lane[0].match),
    .match1        (g_lane[1].match),
    .trk_queued    (trk_queued),
    .snp_xlt_done     (snp_xlt_done),
    .snp_xlt_done_id  (snp_xlt_done_id),
    .snp_xlt_done_host(snp_xlt_done_host),
    .xlt_q            (xlt_q)
);

bind pd_sf_snp pd_sf_snp_sva u_pd_sf_snp_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .hin_snp_cdt_ok(hin_snp_cdt_ok),
    .hin_port_rst  (hin_port_rst),
    .sf_snp_take   (sf_snp_take),
    .sf_snp_vld    (sf_snp_vld),
    .sf_rev_req    (sf_rev_req),
    .sf_rev_addr   (sf_rev_addr),
    .map_rev_gnt   (map_rev_gnt),
    .sf_xlt_vld    (sf_xlt_vld),
    .dec_xlt_vld   (dec_xlt_vld)
);
