module pd_sf_trk_fv_sva (
    clk,
    rst_n,
    lane_q_vld,
    lane_q_line,
    lane_q_set,
    trk_hit,
    trk_hit_id,
    trk_way_pend,
    trk_free_ok,
    trk_free_id,
    lane_alloc_vld,
    lane_alloc_line,
    lane_alloc_set,
    lane_alloc_way,
    lane_alloc_wr,
    trk_rel_vld,
    trk_rel_id,
    csr_sf_tick,
    sf_trk_count,
    trk_need,
    trk_queued,
    trk_clear,
    hin_port_rst,
    snp_xlt_start,
    snp_xlt_start_id,
    snp_xlt_start_host,
    snp_xlt_done,
    snp_xlt_done_id,
    snp_xlt_done_host,
    snp_send,
    snp_send_id
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int E = PD_TRK_ENTRIES;
  localparam int H = PD_HOSTS;
  localparam int C = PD_CHANS;
  localparam int ID_W = PD_TRK_ID_W;
  localparam int P = PD_SF_XLT_PIPES;
  localparam int PAIRS = H * E;
  localparam int CL = PD_CLINE_W;
  localparam int SW = PD_SF_SET_W;
  localparam int WAYS = PD_SF_WAYS;
  localparam int WW = PD_SF_WAY_W;

  // the proof closes at 4 entries with 5 cycles past the time-out ticks; a
  // full lane can hold an idle entry behind up to E lower entries
  localparam int RETIRE_SLACK = 5 + E;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] lane_q_vld;
  input logic [C*CL-1:0] lane_q_line;
  input logic [C*SW-1:0] lane_q_set;
  input logic [C-1:0] trk_hit;
  input logic [C*ID_W-1:0] trk_hit_id;
  input logic [C*WAYS-1:0] trk_way_pend;
  input logic [C-1:0] trk_free_ok;
  input logic [C*ID_W-1:0] trk_free_id;
  input logic [C-1:0] lane_alloc_vld;
  input logic [C*CL-1:0] lane_alloc_line;
  input logic [C*SW-1:0] lane_alloc_set;
  input logic [C*WW-1:0] lane_alloc_way;
  input logic [C-1:0] lane_alloc_wr;
  input logic [C-1:0] trk_rel_vld;
  input logic [C*ID_W-1:0] trk_rel_id;
  input logic [PD_SF_TICK_W-1:0] csr_sf_tick;
  input logic [ID_W:0] sf_trk_count;
  input logic [PAIRS-1:0] trk_need;
  input logic [PAIRS-1:0] trk_queued;
  input logic [PAIRS-1:0] trk_clear;
  input logic [H-1:0] hin_port_rst;
  input logic [P-1:0] snp_xlt_start;
  input logic [P*ID_W-1:0] snp_xlt_start_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_start_host;
  input logic [P-1:0] snp_xlt_done;
  input logic [P*ID_W-1:0] snp_xlt_done_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_done_host;
  input logic [H-1:0] snp_send;
  input logic [H*ID_W-1:0] snp_send_id;

  // shadow of the entries, kept from allocations and releases
  logic [E-1:0] held_q;
  logic [E-1:0] lane_q;
  logic [E-1:0] wr_q;
  logic [CL-1:0] line_q[E];
  logic [SW-1:0] set_q[E];
  logic [WW-1:0] way_q[E];
  logic [E-1:0] alloc_now[C];
  logic [E-1:0] rel_now;
  logic [PAIRS-1:0] xlt_q;
  logic [E-1:0] xlt_entry;
  logic [E-1:0] live;
  int start_pair[P];
  int done_pair[P];
  logic starts_apart;
  logic dones_apart;

  always_comb begin
    rel_now   = '0;
    xlt_entry = '0;
    for (int p = 0; p < P; p++) begin
      start_pair[p] = int'(snp_xlt_start_host[p*PD_HOST_W+:PD_HOST_W]) * E +
          int'(snp_xlt_start_id[p*ID_W+:ID_W]);
      done_pair[p] = int'(snp_xlt_done_host[p*PD_HOST_W+:PD_HOST_W]) * E +
          int'(snp_xlt_done_id[p*ID_W+:ID_W]);
    end
    starts_apart = 1'b1;
    dones_apart  = 1'b1;
    for (int p = 0; p < P; p++) begin
      for (int q = p + 1; q < P; q++) begin
        if (snp_xlt_start[p] && snp_xlt_start[q] && start_pair[p] == start_pair[q])
          starts_apart = 1'b0;
        if (snp_xlt_done[p] && snp_xlt_done[q] && done_pair[p] == done_pair[q]) dones_apart = 1'b0;
      end
    end
    for (int c = 0; c < C; c++) begin
      alloc_now[c] = '0;
      if (lane_alloc_vld[c]) alloc_now[c][trk_free_id[c*ID_W+:ID_W]] = 1'b1;
      if (trk_rel_vld[c]) rel_now[trk_rel_id[c*ID_W+:ID_W]] = 1'b1;
    end
    for (int h = 0; h < H; h++) xlt_entry = xlt_entry | xlt_q[h*E+:E];
    live = held_q & ~rel_now;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      xlt_q  <= '0;
    end else begin
      held_q <= live | alloc_now[0] | alloc_now[1];
      for (int p = 0; p < P; p++) begin
        if (snp_xlt_done[p]) xlt_q[done_pair[p]] <= 1'b0;
      end
      for (int p = 0; p < P; p++) begin
        if (snp_xlt_start[p]) xlt_q[start_pair[p]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < E; e++) begin
      for (int c = 0; c < C; c++) begin
        if (alloc_now[c][e]) begin
          lane_q[e] <= 1'(c);
          wr_q[e]   <= lane_alloc_wr[c];
          line_q[e] <= lane_alloc_line[c*CL+:CL];
          set_q[e]  <= lane_alloc_set[c*SW+:SW];
          way_q[e]  <= lane_alloc_way[c*WW+:WW];
        end
      end
    end
  end

  // expected compare results, from the f1 request against the live entries
  logic [E-1:0] hit_match[C];
  logic [E-1:0] alloc_match[C];
  logic [WAYS-1:0] pend_ways[C];
  logic [E-1:0] hit_match_q[C];
  logic [WAYS-1:0] pend_ways_q[C];
  logic [C-1:0] q_vld_q;
  logic [C-1:0] rel_vld_q;
  logic [CL-1:0] rel_line_q[C];
  logic [E-1:0] kept_match[C];
  logic [C-1:0] hit_ok;

  always_comb begin
    for (int c = 0; c < C; c++) begin
      pend_ways[c] = '0;
      for (int e = 0; e < E; e++) begin
        hit_match[c][e] = live[e] && lane_q[e] == 1'(c) && line_q[e] == lane_q_line[c*CL+:CL];
        alloc_match[c][e] = live[e] && lane_q[e] == 1'(c) && line_q[e] == lane_alloc_line[c*CL+:CL];
        if (live[e] && lane_q[e] == 1'(c) && wr_q[e] && set_q[e] == lane_q_set[c*SW+:SW]) begin
          pend_ways[c][way_q[e]] = 1'b1;
        end
      end
      kept_match[c] = hit_match_q[c] & ~rel_now;
      hit_ok[c] = trk_hit[c] == (kept_match[c] != '0) &&
          (!trk_hit[c] || kept_match[c][trk_hit_id[c*ID_W+:ID_W]]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_vld_q   <= '0;
      rel_vld_q <= '0;
    end else begin
      q_vld_q   <= lane_q_vld;
      rel_vld_q <= trk_rel_vld;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < C; c++) begin
      hit_match_q[c] <= lane_q_vld[c] ? hit_match[c] : '0;
      pend_ways_q[c] <= pend_ways[c];
      rel_line_q[c]  <= line_q[trk_rel_id[c*ID_W+:ID_W]];
    end
  end

  // release age under a fixed tick, without cycles of translation in flight
  logic [PD_SF_TICK_W-1:0] tick_q;
  logic [E-1:0] timed_q;
  int age_q[E];
  logic [E-1:0] overdue;

  always_ff @(posedge clk) tick_q <= csr_sf_tick;

  wire tick_kept = csr_sf_tick == tick_q && csr_sf_tick != '0;
  int  retire_max;
  assign retire_max = (PD_SF_TO_TICKS + 1) * int'(tick_q) + RETIRE_SLACK;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_q <= '0;
      for (int e = 0; e < E; e++) age_q[e] <= 0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (alloc_now[0][e] || alloc_now[1][e]) begin
          timed_q[e] <= tick_kept;
          age_q[e]   <= 0;
        end else begin
          if (!tick_kept) timed_q[e] <= 1'b0;
          if (held_q[e] && !xlt_entry[e]) age_q[e] <= age_q[e] + 1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < E; e++) overdue[e] = held_q[e] && timed_q[e] && age_q[e] > retire_max;
  end

  // entries are handed out free and released once
  for (genvar c = 0; c < C; c++) begin : g_lane
    a_fv_offer_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_free_ok[c] |-> !held_q[trk_free_id[c*ID_W+:ID_W]])
    else $error("pd_sf_trk: lane %0d offered held entry %0d", c, trk_free_id[c*ID_W+:ID_W]);

    a_fv_release_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        trk_rel_vld[c] |-> held_q[trk_rel_id[c*ID_W+:ID_W]] && lane_q[trk_rel_id[c*ID_W+:ID_W]] == 1'(c))
    else
      $error("pd_sf_trk: lane %0d released entry %0d, not held by it", c, trk_rel_id[c*ID_W+:ID_W]);

    // the compare sees every live entry of its lane
    a_fv_hit :
    assert property (@(posedge clk) disable iff (!rst_n) hit_ok[c])
    else
      $error(
          "pd_sf_trk: lane %0d compare hit %0d, expected entries %h", c, trk_hit[c], kept_match[c]
      );

    a_fv_way_pend :
    assert property (@(posedge clk) disable iff (!rst_n)
        q_vld_q[c] |-> trk_way_pend[c*WAYS+:WAYS] == pend_ways_q[c])
    else
      $error(
          "pd_sf_trk: lane %0d pending ways %b, expected %b",
          c,
          trk_way_pend[c*WAYS+:WAYS],
          pend_ways_q[c]
      );

    // no two live entries of a lane hold one line
    a_fv_line_unique :
    assert property (@(posedge clk) disable iff (!rst_n) lane_alloc_vld[c] |-> alloc_match[c] == '0)
    else
      $error(
          "pd_sf_trk: lane %0d allocated line %h, which an entry holds",
          c,
          lane_alloc_line[c*CL+:CL]
      );

    // what the proof assumes of the lane
    a_fv_alloc_offered :
    assert property (@(posedge clk) disable iff (!rst_n) lane_alloc_vld[c] |-> trk_free_ok[c])
    else $error("pd_sf_trk: lane %0d allocated without an offered entry", c);

    c_fv_hit_release :
    cover property (@(posedge clk) disable iff (!rst_n)
        q_vld_q[c] && hit_match_q[c] != '0 && (hit_match_q[c] & rel_now) != '0);

    c_fv_alloc_after_release :
    cover property (@(posedge clk) disable iff (!rst_n)
        lane_alloc_vld[c] && rel_vld_q[c] && lane_alloc_line[c*CL+:CL] == rel_line_q[c]);
  end

  a_fv_offer_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_free_ok[1] |-> trk_free_ok[0] && trk_free_id[0+:ID_W] != trk_free_id[ID_W+:ID_W])
  else $error("pd_sf_trk: both lanes offered entry %0d", trk_free_id[0+:ID_W]);

  a_fv_release_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_rel_vld == 2'b11 |-> trk_rel_id[0+:ID_W] != trk_rel_id[ID_W+:ID_W])
  else $error("pd_sf_trk: entry %0d released by both lanes", trk_rel_id[0+:ID_W]);

  a_fv_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(sf_trk_count) == $countones(held_q))
  else $error("pd_sf_trk: count %0d, %0d entries held", sf_trk_count, $countones(held_q));

  // every entry is released within the bound
  a_fv_retire :
  assert property (@(posedge clk) disable iff (!rst_n) overdue == '0)
  else $error("pd_sf_trk: entries %h held past %0d cycles", overdue, retire_max);

  // what the proof assumes of the snoop path
  for (genvar p = 0; p < P; p++) begin : g_pipe
    a_fv_xlt_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_xlt_start[p] |-> trk_need[start_pair[p]])
    else $error("pd_sf_trk: pipe %0d started a translation for a state that needs none", p);

    a_fv_xlt_done :
    assert property (@(posedge clk) disable iff (!rst_n) snp_xlt_done[p] |-> xlt_q[done_pair[p]])
    else $error("pd_sf_trk: pipe %0d answered without a translation in flight", p);
  end

  a_fv_xlt_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n) starts_apart)
  else $error("pd_sf_trk: two pipes started one translation");

  a_fv_xlt_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dones_apart)
  else $error("pd_sf_trk: two pipes answered one translation");

  for (genvar h = 0; h < H; h++) begin : g_host
    a_fv_send_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_send[h] |-> trk_queued[h*E+snp_send_id[h*ID_W+:ID_W]] &&
        !trk_clear[h*E+snp_send_id[h*ID_W+:ID_W]] && !hin_port_rst[h])
    else $error("pd_sf_trk: snoop sent to host %0d for a state not queued", h);
  end

  c_fv_timeout_release :
  cover property (@(posedge clk) disable iff (!rst_n)
      trk_rel_vld[0] && timed_q[trk_rel_id[0+:ID_W]] &&
      age_q[trk_rel_id[0+:ID_W]] >= (PD_SF_TO_TICKS * int'(csr_sf_tick)));

endmodule

bind pd_sf_trk pd_sf_trk_fv_sva u_pd_sf_trk_fv_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .lane_q_vld        (lane_q_vld),
    .lane_q_line       (lane_q_line),
    .lane_q_set        (lane_q_set),
    .trk_hit           (trk_hit),
    .trk_hit_id        (trk_hit_id),
    .trk_way_pend      (trk_way_pend),
    .trk_free_ok       (trk_free_ok),
    .trk_free_id       (trk_free_id),
    .lane_alloc_vld    (lane_alloc_vld),
    .lane_alloc_line   (lane_alloc_line),
    .lane_alloc_set    (lane_alloc_set),
    .lane_alloc_way    (lane_alloc_way),
    .lane_alloc_wr     (lane_alloc_wr),
    .trk_rel_vld       (trk_rel_vld),
    .trk_rel_id        (trk_rel_id),
    .csr_sf_tick       (csr_sf_tick),
    .sf_trk_count      (sf_trk_count),
    .trk_need          (trk_need),
    .trk_queued        (trk_queued),
    .trk_clear         (trk_clear),
    .hin_port_rst      (hin_port_rst),
    .snp_xlt_start     (snp_xlt_start),
    .snp_xlt_start_id  (snp_xlt_start_id),
    .snp_xlt_start_host(snp_xlt_start_host),
    .snp_xlt_done      (snp_xlt_done),
    .snp_xlt_done_id   (snp_xlt_done_id),
    .snp_xlt_done_host (snp_xlt_done_host),
    .snp_send          (snp_send),
    .snp_send_id       (snp_send_id)
);
