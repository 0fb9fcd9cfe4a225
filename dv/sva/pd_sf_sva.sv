module pd_sf_trk_sva (
    clk,
    rst_n,
    lane_q_vld,
    lane_alloc_vld,
    trk_free_ok,
    trk_free_id,
    trk_rel_vld,
    trk_rel_id,
    trk_hit,
    trk_hit_id,
    hin_port_rst,
    hin_srsp_vld,
    hin_srsp_id,
    sf_srsp_bad,
    sf_srsp_bad_id,
    sf_to_vld,
    sf_to_hosts,
    sf_trk_count,
    snp_send,
    snp_send_id,
    alloc_q,
    busy,
    fire,
    match0,
    match1,
    trk_queued,
    snp_xlt_start,
    snp_xlt_start_id,
    snp_xlt_start_host,
    snp_xlt_done,
    snp_xlt_done_id,
    snp_xlt_done_host,
    xlt_q
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int E = PD_TRK_ENTRIES;
  localparam int H = PD_HOSTS;
  localparam int C = PD_CHANS;
  localparam int ID_W = PD_TRK_ID_W;
  localparam int P = PD_SF_XLT_PIPES;
  localparam int COUNT_W = ID_W + 1;
  localparam int IDLE_MAX = E + 4;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] lane_q_vld;
  input logic [C-1:0] lane_alloc_vld;
  input logic [C-1:0] trk_free_ok;
  input logic [C*ID_W-1:0] trk_free_id;
  input logic [C-1:0] trk_rel_vld;
  input logic [C*ID_W-1:0] trk_rel_id;
  input logic [C-1:0] trk_hit;
  input logic [C*ID_W-1:0] trk_hit_id;
  input logic [H-1:0] hin_port_rst;
  input logic [H-1:0] hin_srsp_vld;
  input logic [H*ID_W-1:0] hin_srsp_id;
  input logic [H-1:0] sf_srsp_bad;
  input logic [H*ID_W-1:0] sf_srsp_bad_id;
  input logic sf_to_vld;
  input logic [H-1:0] sf_to_hosts;
  input logic [COUNT_W-1:0] sf_trk_count;
  input logic [H-1:0] snp_send;
  input logic [H*ID_W-1:0] snp_send_id;
  input logic [E-1:0] alloc_q;
  input logic [E-1:0] busy;
  input logic [E-1:0] fire;
  input logic [E-1:0] match0;
  input logic [E-1:0] match1;
  input logic [H*E-1:0] trk_queued;
  input logic [P-1:0] snp_xlt_start;
  input logic [P*ID_W-1:0] snp_xlt_start_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_start_host;
  input logic [P-1:0] snp_xlt_done;
  input logic [P*ID_W-1:0] snp_xlt_done_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_done_host;
  input logic [H*E-1:0] xlt_q;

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
    for (int c = 0; c < C; c++) begin
      if (trk_rel_vld[c]) held_d[trk_rel_id[c*ID_W+:ID_W]] = 1'b0;
    end
    for (int c = 0; c < C; c++) begin
      if (lane_alloc_vld[c]) held_d[trk_free_id[c*ID_W+:ID_W]] = 1'b1;
    end
    out_d = out_q;
    for (int h = 0; h < H; h++) begin
      int id;
      id = int'(hin_srsp_id[h*ID_W+:ID_W]);
      srsp_out[h] = id < E && out_q[h*E+id];
      if (hin_srsp_vld[h] && id < E) out_d[h*E+id] = 1'b0;
      for (int e = 0; e < E; e++) begin
        if (hin_port_rst[h] || fire[e]) out_d[h*E+e] = 1'b0;
      end
      if (snp_send[h]) out_d[h*E+snp_send_id[h*ID_W+:ID_W]] = 1'b1;
    end
    for (int e = 0; e < E; e++) begin
      out_any[e] = 1'b0;
      for (int h = 0; h < H; h++) out_any[e] |= out_q[h*E+e];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      out_q  <= '0;
    end else begin
      held_q <= held_d;
      out_q  <= out_d;
      for (int c = 0; c < C; c++) begin
        if (lane_alloc_vld[c]) held_lane_q[trk_free_id[c*ID_W+:ID_W]] <= 1'(c);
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
  assert property (@(posedge clk) disable iff (!rst_n) sf_trk_count <= COUNT_W'(E));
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
      trk_free_ok[0] |-> !held_q[trk_free_id[ID_W-1:0]]);
  a_alloc_free1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_ok[1] |-> !held_q[trk_free_id[2*ID_W-1:ID_W]]);
  a_alloc_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_ok[1] |-> trk_free_ok[0] && trk_free_id[ID_W-1:0] != trk_free_id[2*ID_W-1:ID_W]);

  // releases: held, of the right lane, not busy, never twice
  for (genvar c = 0; c < C; c++) begin : g_lane
    a_rel_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> held_q[trk_rel_id[c*ID_W+:ID_W]] && held_lane_q[trk_rel_id[c*ID_W+:ID_W]] == 1'(c));
    a_rel_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> !busy[trk_rel_id[c*ID_W+:ID_W]]);
    a_rel_answered :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> !out_any[trk_rel_id[c*ID_W+:ID_W]]);
    a_hit_held :
    assert property (@(posedge clk) disable iff (!rst_n) trk_hit[c] |-> held_q[trk_hit_id[c*ID_W+:ID_W]]);
  end

  a_rel_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_vld == 2'b11 |-> trk_rel_id[ID_W-1:0] != trk_rel_id[2*ID_W-1:ID_W]);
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
        snp_send[h] |-> !out_q[h*E+snp_send_id[h*ID_W+:ID_W]]);
    a_send_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_send[h] |-> held_q[snp_send_id[h*ID_W+:ID_W]] && trk_queued[h*E+snp_send_id[h*ID_W+:ID_W]]);
    a_send_not_reset :
    assert property (@(posedge clk) disable iff (!rst_n) snp_send[h] |-> !hin_port_rst[h]);
    a_srsp_judged :
    assert property (@(posedge clk) disable iff (!rst_n)
        hin_srsp_vld[h] |=> sf_srsp_bad[h] == !$past(
        srsp_out[h]
    ) && sf_srsp_bad_id[h*ID_W+:ID_W] == $past(
        hin_srsp_id[h*ID_W+:ID_W]
    ));
    a_srsp_bad_only :
    assert property (@(posedge clk) disable iff (!rst_n) !hin_srsp_vld[h] |=> !sf_srsp_bad[h]);
    a_reset_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        hin_port_rst[h] ##1 hin_port_rst[h] |-> trk_queued[h*E+:E] == '0);
  end

  // a time-out names a host it completed
  a_to_hosts :
  assert property (@(posedge clk) disable iff (!rst_n) sf_to_vld |-> sf_to_hosts != '0);
  a_to_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) !sf_to_vld |-> sf_to_hosts == '0);

  // translation pairs, bit h*E+e as in xlt_q
  int start_pair[P];
  int done_pair [P];

  always_comb begin
    for (int p = 0; p < P; p++) begin
      start_pair[p] = int'(snp_xlt_start_host[p*PD_HOST_W+:PD_HOST_W]) * E +
          int'(snp_xlt_start_id[p*ID_W+:ID_W]);
      done_pair[p] = int'(snp_xlt_done_host[p*PD_HOST_W+:PD_HOST_W]) * E +
          int'(snp_xlt_done_id[p*ID_W+:ID_W]);
    end
  end

  // each pipe starts an idle pair and ends one in flight
  for (genvar p = 0; p < P; p++) begin : g_pipe
    a_xlt_start_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_xlt_start[p] |-> !xlt_q[start_pair[p]]);
    a_xlt_done_started :
    assert property (@(posedge clk) disable iff (!rst_n) snp_xlt_done[p] |-> xlt_q[done_pair[p]]);

    // the pipes of one cycle never share a pair
    for (genvar q = p + 1; q < P; q++) begin : g_other
      a_xlt_starts_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          snp_xlt_start[p] && snp_xlt_start[q] |-> start_pair[p] != start_pair[q]);
      a_xlt_dones_apart :
      assert property (@(posedge clk) disable iff (!rst_n)
          snp_xlt_done[p] && snp_xlt_done[q] |-> done_pair[p] != done_pair[q]);
    end
  end

endmodule

module pd_sf_snp_sva (
    clk,
    rst_n,
    hin_snp_cdt_ok,
    hin_port_rst,
    sf_snp_take,
    sf_snp_vld,
    sf_rev_req,
    sf_rev_addr,
    map_rev_gnt,
    sf_xlt_vld,
    dec_xlt_vld
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int P = PD_SF_XLT_PIPES;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] hin_snp_cdt_ok;
  input logic [H-1:0] hin_port_rst;
  input logic [H-1:0] sf_snp_take;
  input logic [H-1:0] sf_snp_vld;
  input logic [P-1:0] sf_rev_req;
  input logic [P*PD_BLK_W-1:0] sf_rev_addr;
  input logic [P-1:0] map_rev_gnt;
  input logic [P-1:0] sf_xlt_vld;
  input logic [P-1:0] dec_xlt_vld;

  for (genvar h = 0; h < H; h++) begin : g_host
    a_take_credit :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_take[h] |-> hin_snp_cdt_ok[h]);
    a_take_not_reset :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_take[h] |-> !hin_port_rst[h]);
    a_vld_not_reset :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_vld[h] |-> !hin_port_rst[h]);
    a_vld_after_take :
    assert property (@(posedge clk) disable iff (!rst_n) sf_snp_vld[h] |-> $past(sf_snp_take[h]));
  end

  // each pipe holds its reverse read until granted and gets its answers in order
  logic [2:0] warm_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= '0;
    else warm_q <= {warm_q[1:0], 1'b1};
  end

  for (genvar p = 0; p < P; p++) begin : g_pipe
    a_rev_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        sf_rev_req[p] && !map_rev_gnt[p] |=> sf_rev_req[p] && $stable(
        sf_rev_addr[p*PD_BLK_W+:PD_BLK_W]
    ));
    a_xlt_answer :
    assert property (@(posedge clk) disable iff (!rst_n || !warm_q[2]) dec_xlt_vld[p] == $past(
        sf_xlt_vld[p], 3
    ));
  end

endmodule

bind pd_sf_trk pd_sf_trk_sva u_pd_sf_trk_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .lane_q_vld        (lane_q_vld),
    .lane_alloc_vld    (lane_alloc_vld),
    .trk_free_ok       (trk_free_ok),
    .trk_free_id       (trk_free_id),
    .trk_rel_vld       (trk_rel_vld),
    .trk_rel_id        (trk_rel_id),
    .trk_hit           (trk_hit),
    .trk_hit_id        (trk_hit_id),
    .hin_port_rst      (hin_port_rst),
    .hin_srsp_vld      (hin_srsp_vld),
    .hin_srsp_id       (hin_srsp_id),
    .sf_srsp_bad       (sf_srsp_bad),
    .sf_srsp_bad_id    (sf_srsp_bad_id),
    .sf_to_vld         (sf_to_vld),
    .sf_to_hosts       (sf_to_hosts),
    .sf_trk_count      (sf_trk_count),
    .snp_send          (snp_send),
    .snp_send_id       (snp_send_id),
    .alloc_q           (alloc_q),
    .busy              (busy),
    .fire              (fire),
    .match0            (g_lane[0].match),
    .match1            (g_lane[1].match),
    .trk_queued        (trk_queued),
    .snp_xlt_start     (snp_xlt_start),
    .snp_xlt_start_id  (snp_xlt_start_id),
    .snp_xlt_start_host(snp_xlt_start_host),
    .snp_xlt_done      (snp_xlt_done),
    .snp_xlt_done_id   (snp_xlt_done_id),
    .snp_xlt_done_host (snp_xlt_done_host),
    .xlt_q             (xlt_q)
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

module pd_sf_to_sva (
    clk,
    rst_n,
    host_ready,
    sf_to_vld,
    sf_to_hosts
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] host_ready;
  input logic sf_to_vld;
  input logic [H-1:0] sf_to_hosts;

  // a time-out report names no host whose port is in reset in the cycle it is counted
  a_to_not_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_to_vld |-> (sf_to_hosts & ~host_ready) == '0);
  a_to_names_host :
  assert property (@(posedge clk) disable iff (!rst_n) sf_to_vld |-> sf_to_hosts != '0);

endmodule

bind pd_sf pd_sf_to_sva u_pd_sf_to_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .host_ready (host_ready),
    .sf_to_vld  (sf_to_vld),
    .sf_to_hosts(sf_to_hosts)
);
