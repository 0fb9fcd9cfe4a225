module pd_qos_grant_sva #(
    parameter REQS  = 5,
    parameter HOSTS = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic [ 2*REQS-1:0] gnt,
    input logic [ 2*REQS-1:0] elig,
    input logic [ 2*REQS-1:0] head_rdy,
    input logic [ REQS*2-1:0] gnt_cnt,
    input logic [   REQS-1:0] conf_one,
    input logic [   REQS-1:0] conf_two,
    input logic [   REQS-1:0] peak_one,
    input logic [   REQS-1:0] sust_one,
    input logic [ 2*REQS-1:0] base,
    input logic [HOSTS*2-1:0] qos_reg_held,
    input logic [        1:0] haz_stop,
    input logic [        1:0] qos_gnt_vld,
    input logic [HOSTS*2-1:0] qos_buf_pop,
    input logic               qos_bg_pop
);

  function automatic int pop_sum(logic [HOSTS*2-1:0] pops);
    int s = 0;
    for (int h = 0; h < HOSTS; h++) s += pops[h*2+:2];
    return s;
  endfunction

  for (genvar c = 0; c < 2; c++) begin : g_lane
    a_gnt_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt[c*REQS+:REQS]));

    a_stop_holds_decision :
    assert property (@(posedge clk) disable iff (!rst_n) haz_stop[c] |-> gnt[c*REQS+:REQS] == '0);

    a_stop_slack :
    assert property (@(posedge clk) disable iff (!rst_n) haz_stop[c] && $past(
        haz_stop[c]
    ) |-> !qos_gnt_vld[c]);
  end

  for (genvar r = 0; r < REQS; r++) begin : g_req
    a_gnt_eligible :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!gnt[r] || elig[r*2]) && (!gnt[REQS+r] || elig[r*2+1]));

    a_gnt_head :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!gnt[r] || head_rdy[r*2]) && (!gnt[REQS+r] || head_rdy[r*2+1]));

    a_one_conforms :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_cnt[r*2+:2] != 2'd0 |-> conf_one[r]);

    a_two_conform :
    assert property (@(posedge clk) disable iff (!rst_n) gnt_cnt[r*2+:2] == 2'd2 |-> conf_two[r]);
  end

  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  for (genvar h = 0; h < HOSTS; h++) begin : g_held
    wire open_head = base[h*2] || base[h*2+1];

    a_held_not_granted :
    assert property (@(posedge clk) disable iff (!rst_n) qos_reg_held[h*2+:2] != 2'b00 |-> $past(
        gnt_cnt[h*2+:2]
    ) == 2'd0);

    a_held_peak_cause :
    assert property (@(posedge clk) disable iff (!rst_n) started_q && qos_reg_held[h*2] |-> $past(
        open_head && !peak_one[h]
    ));

    a_held_sust_cause :
    assert property (@(posedge clk) disable iff (!rst_n) started_q && qos_reg_held[h*2+1] |-> $past(
        open_head && !sust_one[h]
    ));

    a_held_reported :
    assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
        open_head && !conf_one[h]
    ) |-> qos_reg_held[h*2+:2] != 2'b00);
  end

  a_bg_single :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_cnt[(REQS-1)*2+:2] != 2'd2);

  a_pop_matches_grants :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      qos_gnt_vld
  ) == pop_sum(
      qos_buf_pop
  ) + int'(qos_bg_pop));

endmodule

module pd_qos_sva #(
    parameter HOSTS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [HOSTS-1:0] map_req_vld,
    input logic             bg_req_vld
);

  a_arrivals_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({map_req_vld, bg_req_vld}));

endmodule

module pd_qos_buf_sva #(
    parameter DEPTH = 128
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        DEPTH-1:0] free_q,
    input logic [  $clog2(DEPTH):0] ucnt0,
    input logic [  $clog2(DEPTH):0] ucnt1,
    input logic [$clog2(DEPTH)-1:0] uhead0,
    input logic [$clog2(DEPTH)-1:0] uhead1,
    input logic [$clog2(DEPTH)-1:0] utail0,
    input logic [$clog2(DEPTH)-1:0] utail1,
    input logic [              2:0] occ0,
    input logic [              2:0] occ1,
    input logic [              3:0] fill0,
    input logic [              3:0] fill1,
    input logic [              1:0] fetch1_vld,
    input logic [              1:0] fetch2_vld,
    input logic [              1:0] append,
    input logic [              1:0] pop,
    input logic [              1:0] head_rdy
);

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      free_q
  ) + int'(ucnt0) + int'(ucnt1) == DEPTH);

  a_append_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) append != 2'b00 |-> free_q != '0);

  a_pop_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_rdy) == 2'b00);

  a_slots_ch0 :
  assert property (@(posedge clk) disable iff (!rst_n) occ0 <= 3'd4 && int'(occ0) == $countones(
      fill0
  ) + int'(fetch1_vld[0]) + int'(fetch2_vld[0]));

  a_slots_ch1 :
  assert property (@(posedge clk) disable iff (!rst_n) occ1 <= 3'd4 && int'(occ1) == $countones(
      fill1
  ) + int'(fetch1_vld[1]) + int'(fetch2_vld[1]));

  a_single_entry_ch0 :
  assert property (@(posedge clk) disable iff (!rst_n) ucnt0 == 1 |-> uhead0 == utail0);

  a_single_entry_ch1 :
  assert property (@(posedge clk) disable iff (!rst_n) ucnt1 == 1 |-> uhead1 == utail1);

  a_fetched_entry_in_use_ch0 :
  assert property (@(posedge clk) disable iff (!rst_n) ucnt0 != 0 |-> !free_q[uhead0]);

  a_fetched_entry_in_use_ch1 :
  assert property (@(posedge clk) disable iff (!rst_n) ucnt1 != 0 |-> !free_q[uhead1]);

endmodule

module pd_qos_bg_buf_sva #(
    parameter DEPTH = 32
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [        DEPTH-1:0] free_q,
    input logic [  $clog2(DEPTH):0] count0,
    input logic [  $clog2(DEPTH):0] count1,
    input logic [$clog2(DEPTH)-1:0] head0,
    input logic [$clog2(DEPTH)-1:0] head1,
    input logic [$clog2(DEPTH)-1:0] tail0,
    input logic [$clog2(DEPTH)-1:0] tail1,
    input logic                     arr_vld,
    input logic [              1:0] pop,
    input logic [              1:0] head_rdy
);

  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      free_q
  ) + int'(count0) + int'(count1) == DEPTH);

  a_arrival_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) arr_vld |-> free_q != '0);

  a_pop_head_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (pop & ~head_rdy) == 2'b00);

  a_single_pop :
  assert property (@(posedge clk) disable iff (!rst_n) pop != 2'b11);

  a_single_entry_ch0 :
  assert property (@(posedge clk) disable iff (!rst_n) count0 == 1 |-> head0 == tail0);

  a_single_entry_ch1 :
  assert property (@(posedge clk) disable iff (!rst_n) count1 == 1 |-> head1 == tail1);

  a_head_in_use_ch0 :
  assert property (@(posedge clk) disable iff (!rst_n) count0 != 0 |-> !free_q[head0]);

  a_head_in_use_ch1 :
  assert property (@(posedge clk) disable iff (!rst_n) count1 != 0 |-> !free_q[head1]);

endmodule

module pd_qos_cnt_sva #(
    parameter WIDTH = 9
) (
    input logic             clk,
    input logic             rst_n,
    input logic             inc,
    input logic [      1:0] dec,
    input logic [WIDTH-1:0] limit,
    input logic [WIDTH-1:0] count,
    input logic             below
);

  logic started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) started_q <= 1'b0;
    else started_q <= 1'b1;
  end

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) int'(dec) <= int'(count));

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(count) + int'(inc) - int'(dec) < (1 << WIDTH));

  a_inc_below_limit :
  assert property (@(posedge clk) disable iff (!rst_n) inc |-> below);

  a_below_exact :
  assert property (@(posedge clk) disable iff (!rst_n) started_q && $past(
      started_q
  ) |-> below == (count < $past(
      limit
  )));

endmodule

module pd_qos_gcra_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_int,
    input logic [23:0] cfg_tol,
    input logic [25:0] slack_q,
    input logic        conf_one,
    input logic        conf_two
);

  logic [ 2:0] age_q;
  logic [15:0] int_q;
  logic [23:0] tol_q;

  // cycles since reset and since the last settings change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '0;
    else if (cfg_int != int_q || cfg_tol != tol_q) age_q <= '0;
    else if (age_q != 3'd7) age_q <= age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    int_q <= cfg_int;
    tol_q <= cfg_tol;
  end

  wire settled = age_q >= 3'd3 && cfg_int == int_q && cfg_tol == tol_q;

  a_conf_one_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> conf_one == (slack_q <= {2'b00, cfg_tol}));

  a_conf_two_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> conf_two == ({1'b0, slack_q} + {11'd0, cfg_int} <= {3'b000, cfg_tol}));

  a_slack_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) slack_q < 26'd33554432);

endmodule

module pd_qos_guar_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] cfg_int,
    input logic [23:0] cfg_lim,
    input logic        backlog,
    input logic [26:0] slack_q,
    input logic        behind
);

  logic [ 2:0] age_q;
  logic [15:0] int_q;
  logic [23:0] lim_q;

  // cycles since reset and since the last settings change
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) age_q <= '0;
    else if (cfg_int != int_q || cfg_lim != lim_q) age_q <= '0;
    else if (age_q != 3'd7) age_q <= age_q + 1'b1;
  end

  always_ff @(posedge clk) begin
    int_q <= cfg_int;
    lim_q <= cfg_lim;
  end

  wire settled = age_q >= 3'd3 && cfg_int == int_q && cfg_lim == lim_q;

  a_behind_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      settled |-> behind == (cfg_int != 16'd0 && $signed(
      slack_q
  ) <= 0));

  a_floor :
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> $signed(
      slack_q
  ) >= -$signed(
      {4'b0000, cfg_lim}
  ));

  a_idle_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) settled && !$past(
      backlog
  ) |-> $signed(
      slack_q
  ) >= 0);

endmodule

module pd_qos_dwrr_sva #(
    parameter REQS = 5
) (
    input logic               clk,
    input logic               rst_n,
    input logic [REQS*10-1:0] deficit,
    input logic [ REQS*8-1:0] weight,
    input logic [   REQS-1:0] elig_any,
    input logic [ REQS*2-1:0] gnt_cnt,
    input logic [   REQS-1:0] restart,
    input logic [   REQS-1:0] credit,
    input logic [   REQS-1:0] credit_next,
    input logic [   REQS-1:0] borrow_next
);

  // the deficits use the weight of the cycle before
  logic [REQS*8-1:0] weight_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) weight_q <= {REQS{8'd1}};
    else weight_q <= weight;
  end

  // deficits now and after a round start
  int              deficit_v[REQS];
  int              weight_v [REQS];
  int              renewed_v[REQS];
  int              base_v   [REQS];
  logic [REQS-1:0] holds;
  logic            round;

  always_comb begin
    for (int r = 0; r < REQS; r++) begin
      deficit_v[r] = int'($signed(deficit[r*10+:10]));
      weight_v[r]  = int'(weight_q[r*8+:8]);
      renewed_v[r] = (deficit_v[r] < 0 ? deficit_v[r] : 0) + weight_v[r];
      holds[r]     = deficit_v[r] > 0;
    end
    round = elig_any != '0 && (elig_any & holds) == '0;
    for (int r = 0; r < REQS; r++) base_v[r] = round ? renewed_v[r] : deficit_v[r];
  end

  // A grant of the first two classes, or of the third at a round start, is charged
  // in full, so the next deficit is the base less the grants.
  logic [REQS-1:0] charged_q;
  int              owed_q    [REQS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) charged_q <= '0;
    else charged_q <= (credit | credit_next | (round ? borrow_next : '0)) & ~restart;
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < REQS; r++) owed_q[r] <= base_v[r] - int'(gnt_cnt[r*2+:2]);
  end

  for (genvar r = 0; r < REQS; r++) begin : g_req
    a_deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n) deficit_v[r] >= -256 && deficit_v[r] <= 255);

    a_deficit_floor :
    assert property (@(posedge clk) disable iff (!rst_n) weight_q[r*8+:8] == $past(
        weight_q[r*8+:8]
    ) |-> deficit_v[r] >= -(weight_v[r] + 1));

    a_credit_exact :
    assert property (@(posedge clk) disable iff (!rst_n) credit[r] == holds[r]);

    a_credit_next_exact :
    assert property (@(posedge clk) disable iff (!rst_n) credit_next[r] == (renewed_v[r] > 0));

    a_borrow_next_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        borrow_next[r] == (renewed_v[r] + weight_v[r] > 0));

    a_charged :
    assert property (@(posedge clk) disable iff (!rst_n) charged_q[r] |-> deficit_v[r] == owed_q[r]);
  end

endmodule

module pd_qos_arb_sva #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit,
    input logic [REQS-1:0] credit_next,
    input logic [REQS-1:0] borrow_next,
    input logic [REQS-1:0] gnt
);

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt));

  a_work_conserving :
  assert property (@(posedge clk) disable iff (!rst_n) elig != '0 |-> gnt != '0);

  a_subset :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt & ~elig) == '0);

  // guarantee grants in a row, held over cycles without a grant
  logic [4:0] guar_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) guar_run_q <= '0;
    else if ((gnt & ~behind) != '0) guar_run_q <= '0;
    else if ((gnt & behind) != '0 && guar_run_q != 5'd31) guar_run_q <= guar_run_q + 1'b1;
  end

  wire at_limit = guar_run_q >= 5'd15 && (elig & ~behind) != '0;

  a_guarantee_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      (elig & behind) != '0 && !at_limit |-> (gnt & behind) != '0);

  a_guarantee_limit :
  assert property (@(posedge clk) disable iff (!rst_n) at_limit |-> (gnt & ~behind) != '0);

  // outside the guarantee class, the classes in order
  wire [REQS-1:0] open_req = elig & ~behind;
  wire            share_gnt = (gnt & ~behind) != '0;

  a_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && (open_req & credit) != '0 |-> (gnt & credit) != '0);

  a_next_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && (open_req & credit) == '0 && (open_req & credit_next) != '0 |->
      (gnt & credit_next) != '0);

  a_ahead_third :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && (open_req & (credit | credit_next)) == '0 && (open_req & borrow_next) != '0 |->
      (gnt & borrow_next) != '0);

endmodule

bind pd_qos pd_qos_sva #(
    .HOSTS(PD_HOSTS)
) u_qos_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .map_req_vld(map_req_vld),
    .bg_req_vld (bg_req_vld)
);

bind pd_qos_grant pd_qos_grant_sva #(
    .REQS (PD_REQS),
    .HOSTS(PD_HOSTS)
) u_grant_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .gnt         (gnt),
    .elig        (elig),
    .head_rdy    (head_rdy),
    .gnt_cnt     (gnt_cnt),
    .conf_one    (conf_one),
    .conf_two    (conf_two),
    .peak_one    (peak_one),
    .sust_one    (sust_one),
    .base        (base),
    .qos_reg_held(qos_reg_held),
    .haz_stop    (haz_stop),
    .qos_gnt_vld (qos_gnt_vld),
    .qos_buf_pop (qos_buf_pop),
    .qos_bg_pop  (qos_bg_pop)
);

bind pd_qos_buf pd_qos_buf_sva #(
    .DEPTH(DEPTH)
) u_buf_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .free_q    (free_q),
    .ucnt0     (ucnt_q[0]),
    .ucnt1     (ucnt_q[1]),
    .uhead0    (uhead_q[0]),
    .uhead1    (uhead_q[1]),
    .utail0    (utail_q[0]),
    .utail1    (utail_q[1]),
    .occ0      (occ_q[0]),
    .occ1      (occ_q[1]),
    .fill0     (fill_q[0]),
    .fill1     (fill_q[1]),
    .fetch1_vld(fetch1_vld_q),
    .fetch2_vld(fetch2_vld_q),
    .append    (append),
    .pop       (pop),
    .head_rdy  (head_rdy)
);

bind pd_qos_bg_buf pd_qos_bg_buf_sva #(
    .DEPTH(DEPTH)
) u_bg_buf_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .free_q  (free_q),
    .count0  (count_q[0]),
    .count1  (count_q[1]),
    .head0   (head_q[0]),
    .head1   (head_q[1]),
    .tail0   (tail_q[0]),
    .tail1   (tail_q[1]),
    .arr_vld (arr_vld),
    .pop     (pop),
    .head_rdy(head_rdy)
);

bind pd_qos_cnt pd_qos_cnt_sva #(
    .WIDTH(WIDTH)
) u_cnt_sva (
    .clk  (clk),
    .rst_n(rst_n),
    .inc  (inc),
    .dec  (dec),
    .limit(limit),
    .count(count),
    .below(below)
);

bind pd_qos_gcra pd_qos_gcra_sva u_gcra_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .cfg_int (cfg_int),
    .cfg_tol (cfg_tol),
    .slack_q (slack_q),
    .conf_one(conf_one),
    .conf_two(conf_two)
);

bind pd_qos_guar pd_qos_guar_sva u_guar_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .cfg_int(cfg_int),
    .cfg_lim(cfg_lim),
    .backlog(backlog),
    .slack_q(slack_q),
    .behind (behind)
);

bind pd_qos_dwrr pd_qos_dwrr_sva #(
    .REQS(REQS)
) u_dwrr_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .deficit    ({deficit_q[4], deficit_q[3], deficit_q[2], deficit_q[1], deficit_q[0]}),
    .weight     (weight),
    .elig_any   (elig_any),
    .gnt_cnt    (gnt_cnt),
    .restart    (restart),
    .credit     (credit),
    .credit_next(credit_next),
    .borrow_next(borrow_next)
);

bind pd_qos_arb pd_qos_arb_sva #(
    .REQS(REQS)
) u_arb_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .elig       (elig),
    .behind     (behind),
    .credit     (credit),
    .credit_next(credit_next),
    .borrow_next(borrow_next),
    .gnt        (gnt)
);
