module pd_sf_trk_fv (
    clk,
    rst_n,
    lane_q_vld,
    lane_q_line,
    lane_q_set,
    lane_alloc_vld,
    lane_alloc_kind,
    lane_alloc_line,
    lane_alloc_set,
    lane_alloc_way,
    lane_alloc_wr,
    lane_alloc_mask,
    lane_alloc_sweep,
    hin_port_rst,
    hin_srsp_vld,
    hin_srsp_id,
    csr_sf_tick,
    snp_xlt_start,
    snp_xlt_start_id,
    snp_xlt_start_host,
    snp_xlt_done,
    snp_xlt_done_id,
    snp_xlt_done_host,
    snp_xlt_done_hit,
    snp_send,
    snp_send_id,
    snp_rd_id
);

  `include "pd_params.vh"

  localparam E = PD_TRK_ENTRIES;
  localparam H = PD_HOSTS;
  localparam C = PD_CHANS;
  localparam ID_W = PD_TRK_ID_W;
  localparam P = PD_SF_XLT_PIPES;
  localparam PAIRS = H * E;
  localparam PAIR_W = PD_HOST_W + ID_W;
  localparam CL = PD_CLINE_W;
  localparam AGE_W = 5;

  // release bound past the time-out ticks, in cycles
  localparam RETIRE_SLACK = 5;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] lane_q_vld;
  input logic [C*CL-1:0] lane_q_line;
  input logic [C*PD_SF_SET_W-1:0] lane_q_set;
  input logic [C-1:0] lane_alloc_vld;
  input logic [C-1:0] lane_alloc_kind;
  input logic [C*CL-1:0] lane_alloc_line;
  input logic [C*PD_SF_SET_W-1:0] lane_alloc_set;
  input logic [C*PD_SF_WAY_W-1:0] lane_alloc_way;
  input logic [C-1:0] lane_alloc_wr;
  input logic [C*H-1:0] lane_alloc_mask;
  input logic [C-1:0] lane_alloc_sweep;
  input logic [H-1:0] hin_port_rst;
  input logic [H-1:0] hin_srsp_vld;
  input logic [H*ID_W-1:0] hin_srsp_id;
  input logic [PD_SF_TICK_W-1:0] csr_sf_tick;
  input logic [P-1:0] snp_xlt_start;
  input logic [P*ID_W-1:0] snp_xlt_start_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_start_host;
  input logic [P-1:0] snp_xlt_done;
  input logic [P*ID_W-1:0] snp_xlt_done_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_done_host;
  input logic [P-1:0] snp_xlt_done_hit;
  input logic [H-1:0] snp_send;
  input logic [H*ID_W-1:0] snp_send_id;
  input logic [P*ID_W-1:0] snp_rd_id;

  logic [           C-1:0] trk_hit;
  logic [      C*ID_W-1:0] trk_hit_id;
  logic [C*PD_SF_WAYS-1:0] trk_way_pend;
  logic [           C-1:0] trk_free_ok;
  logic [      C*ID_W-1:0] trk_free_id;
  logic [           C-1:0] trk_rel_vld;
  logic [      C*ID_W-1:0] trk_rel_id;
  logic                    trk_sweep_live;
  logic [           H-1:0] sf_srsp_bad;
  logic [      H*ID_W-1:0] sf_srsp_bad_id;
  logic                    sf_to_vld;
  logic [           H-1:0] sf_to_hosts;
  logic [          ID_W:0] sf_trk_count;
  logic [       PAIRS-1:0] trk_need;
  logic [       PAIRS-1:0] trk_queued;
  logic [       PAIRS-1:0] trk_clear;
  logic [        P*CL-1:0] trk_rd_line;
  logic [           P-1:0] trk_rd_lane;

  pd_sf_trk dut (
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
      .lane_alloc_mask   (lane_alloc_mask),
      .trk_rel_vld       (trk_rel_vld),
      .trk_rel_id        (trk_rel_id),
      .lane_alloc_sweep  (lane_alloc_sweep),
      .trk_sweep_live    (trk_sweep_live),
      .hin_port_rst      (hin_port_rst),
      .hin_srsp_vld      (hin_srsp_vld),
      .hin_srsp_id       (hin_srsp_id),
      .sf_srsp_bad       (sf_srsp_bad),
      .sf_srsp_bad_id    (sf_srsp_bad_id),
      .csr_sf_tick       (csr_sf_tick),
      .sf_to_vld         (sf_to_vld),
      .sf_to_hosts       (sf_to_hosts),
      .sf_trk_count      (sf_trk_count),
      .trk_need          (trk_need),
      .trk_queued        (trk_queued),
      .trk_clear         (trk_clear),
      .snp_xlt_start     (snp_xlt_start),
      .snp_xlt_start_id  (snp_xlt_start_id),
      .snp_xlt_start_host(snp_xlt_start_host),
      .snp_xlt_done      (snp_xlt_done),
      .snp_xlt_done_id   (snp_xlt_done_id),
      .snp_xlt_done_host (snp_xlt_done_host),
      .snp_xlt_done_hit  (snp_xlt_done_hit),
      .snp_send          (snp_send),
      .snp_send_id       (snp_send_id),
      .snp_rd_id         (snp_rd_id),
      .trk_rd_line       (trk_rd_line),
      .trk_rd_lane       (trk_rd_lane)
  );

  // shadow of the entries, kept from allocations and releases
  logic [E-1:0] held_q;
  logic [E-1:0] lane_q;
  logic [E-1:0] wr_q;
  logic [CL-1:0] line_q[E];
  logic [PD_SF_SET_W-1:0] set_q[E];
  logic [PD_SF_WAY_W-1:0] way_q[E];
  logic [E-1:0] alloc_now[C];
  logic [E-1:0] rel_now;
  logic [PAIRS-1:0] xlt_q;
  logic [E-1:0] xlt_entry;
  logic [PAIR_W-1:0] start_pair[P];
  logic [PAIR_W-1:0] done_pair[P];

  always @* begin
    rel_now   = '0;
    xlt_entry = '0;
    for (int p = 0; p < P; p++) begin
      start_pair[p] = {snp_xlt_start_host[p*PD_HOST_W+:PD_HOST_W], snp_xlt_start_id[p*ID_W+:ID_W]};
      done_pair[p]  = {snp_xlt_done_host[p*PD_HOST_W+:PD_HOST_W], snp_xlt_done_id[p*ID_W+:ID_W]};
    end
    for (int c = 0; c < C; c++) begin
      alloc_now[c] = '0;
      if (lane_alloc_vld[c]) alloc_now[c][trk_free_id[c*ID_W+:ID_W]] = 1'b1;
      if (trk_rel_vld[c]) rel_now[trk_rel_id[c*ID_W+:ID_W]] = 1'b1;
    end
    for (int h = 0; h < H; h++) xlt_entry = xlt_entry | xlt_q[h*E+:E];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      xlt_q  <= '0;
    end else begin
      held_q <= (held_q & ~rel_now) | alloc_now[0] | alloc_now[1];
      for (int p = 0; p < P; p++) begin
        if (snp_xlt_done[p]) xlt_q[done_pair[p]] <= 1'b0;
        if (snp_xlt_start[p]) xlt_q[start_pair[p]] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    for (int e = 0; e < E; e++) begin
      for (int c = 0; c < C; c++) begin
        if (alloc_now[c][e]) begin
          lane_q[e] <= 1'(c);
          wr_q[e]   <= lane_alloc_wr[c];
          line_q[e] <= lane_alloc_line[c*CL+:CL];
          set_q[e]  <= lane_alloc_set[c*PD_SF_SET_W+:PD_SF_SET_W];
          way_q[e]  <= lane_alloc_way[c*PD_SF_WAY_W+:PD_SF_WAY_W];
        end
      end
    end
  end

  // expected compare results, from the f1 request against the live entries
  logic [E-1:0] live;
  logic [E-1:0] hit_match[C];
  logic [PD_SF_WAYS-1:0] pend_ways[C];
  logic [E-1:0] hit_match_q[C];
  logic [PD_SF_WAYS-1:0] pend_ways_q[C];
  logic [C-1:0] alloc_vld_q;
  logic [CL-1:0] alloc_line_q[C];
  logic [C-1:0] rel_vld_q;
  logic [ID_W-1:0] rel_id_q[C];
  logic [C-1:0] q_vld_q;
  logic [CL-1:0] q_line_q[C];
  logic [E-1:0] kept_match[C];

  always @* begin
    live = held_q & ~rel_now;
    for (int c = 0; c < C; c++) begin
      pend_ways[c] = '0;
      for (int e = 0; e < E; e++) begin
        hit_match[c][e] = live[e] && (lane_q[e] == 1'(c)) && (line_q[e] == lane_q_line[c*CL+:CL]);
        if (live[e] && (lane_q[e] == 1'(c)) && wr_q[e] &&
            (set_q[e] == lane_q_set[c*PD_SF_SET_W+:PD_SF_SET_W])) begin
          pend_ways[c][way_q[e]] = 1'b1;
        end
      end
      kept_match[c] = hit_match_q[c] & ~rel_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_vld_q <= '0;
      rel_vld_q   <= '0;
      q_vld_q     <= '0;
    end else begin
      alloc_vld_q <= lane_alloc_vld;
      rel_vld_q   <= trk_rel_vld;
      q_vld_q     <= lane_q_vld;
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < C; c++) begin
      hit_match_q[c]  <= lane_q_vld[c] ? hit_match[c] : '0;
      pend_ways_q[c]  <= pend_ways[c];
      alloc_line_q[c] <= lane_alloc_line[c*CL+:CL];
      rel_id_q[c]     <= trk_rel_id[c*ID_W+:ID_W];
      q_line_q[c]     <= lane_q_line[c*CL+:CL];
    end
  end

  // release age and the tick it runs under
  logic [PD_SF_TICK_W-1:0] tick_q;
  logic [E-1:0] timed_q;
  logic [AGE_W-1:0] age_q[E];

  always @(posedge clk) tick_q <= csr_sf_tick;

  wire tick_kept = (csr_sf_tick == tick_q) && (csr_sf_tick != '0);
  wire [AGE_W-1:0] retire_max = AGE_W'((PD_SF_TO_TICKS + 1) * tick_q + RETIRE_SLACK);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_q <= '0;
      for (int e = 0; e < E; e++) age_q[e] <= '0;
    end else begin
      for (int e = 0; e < E; e++) begin
        if (alloc_now[0][e] || alloc_now[1][e]) begin
          timed_q[e] <= tick_kept;
          age_q[e]   <= '0;
        end else begin
          if (!tick_kept) timed_q[e] <= 1'b0;
          if (held_q[e] && !xlt_entry[e] && (age_q[e] != '1)) age_q[e] <= age_q[e] + 1'b1;
        end
      end
    end
  end

  // environment
  // Each lane allocates only the entry offered to it. A request allocates
  // for its own line in f2 only when the compare missed, leaving out a hit on
  // the entry released in the cycle before, and the lane did not allocate
  // that line in the cycle before. An eviction or a sweep names a line that
  // no live entry of the lane holds. Each translation pipe starts only a
  // state that needs one and answers only one in flight, the starts of one
  // cycle name different pairs and so do the answers, and only queued snoops
  // are sent.
  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      for (int c = 0; c < C; c++) begin
        if (lane_alloc_vld[c]) begin
          assume (trk_free_ok[c]);
          if (lane_alloc_kind[c]) begin
            assume (q_vld_q[c] && (lane_alloc_line[c*CL+:CL] == q_line_q[c]));
            assume (!trk_hit[c] || (rel_vld_q[c] && (trk_hit_id[c*ID_W+:ID_W] == rel_id_q[c])));
            assume (!(alloc_vld_q[c] && (alloc_line_q[c] == q_line_q[c])));
          end else begin
            assume (hit_match_line(c, lane_alloc_line[c*CL+:CL]) == '0);
          end
        end
      end
      for (int p = 0; p < P; p++) begin
        if (snp_xlt_start[p]) assume (trk_need[start_pair[p]]);
        if (snp_xlt_done[p]) assume (xlt_q[done_pair[p]]);
        for (int q = p + 1; q < P; q++) begin
          if (snp_xlt_start[p] && snp_xlt_start[q]) assume (start_pair[p] != start_pair[q]);
          if (snp_xlt_done[p] && snp_xlt_done[q]) assume (done_pair[p] != done_pair[q]);
        end
      end
      for (int h = 0; h < H; h++) begin
        if (snp_send[h]) begin
          assume (trk_queued[h*E+snp_send_id[h*ID_W+:ID_W]]);
          assume (!trk_clear[h*E+snp_send_id[h*ID_W+:ID_W]]);
          assume (!hin_port_rst[h]);
        end
      end
    end
  end

  function automatic logic [E-1:0] hit_match_line(int c, logic [CL-1:0] line);
    for (int e = 0; e < E; e++) begin
      hit_match_line[e] = live[e] && (lane_q[e] == 1'(c)) && (line_q[e] == line);
    end
  endfunction

  // entries are handed out free and released once
  always @* begin
    if (rst_n) begin
      for (int c = 0; c < C; c++) begin
        if (trk_free_ok[c]) assert (!held_q[trk_free_id[c*ID_W+:ID_W]]);
        if (trk_rel_vld[c]) begin
          assert (held_q[trk_rel_id[c*ID_W+:ID_W]]);
          assert (lane_q[trk_rel_id[c*ID_W+:ID_W]] == 1'(c));
        end
      end
      if (trk_free_ok[1])
        assert (trk_free_ok[0] && (trk_free_id[0+:ID_W] != trk_free_id[ID_W+:ID_W]));
      if (trk_rel_vld == 2'b11) assert (trk_rel_id[0+:ID_W] != trk_rel_id[ID_W+:ID_W]);
      assert (sf_trk_count == $countones(held_q));
    end
  end

  // the compare sees every live entry of its lane, and no line is held twice
  always @* begin
    if (rst_n) begin
      for (int c = 0; c < C; c++) begin
        assert (trk_hit[c] == (kept_match[c] != '0));
        if (trk_hit[c]) assert (kept_match[c][trk_hit_id[c*ID_W+:ID_W]]);
        if (q_vld_q[c]) assert (trk_way_pend[c*PD_SF_WAYS+:PD_SF_WAYS] == pend_ways_q[c]);
      end
      for (int i = 0; i < E; i++) begin
        for (int j = i + 1; j < E; j++) begin
          if (held_q[i] && held_q[j] && (lane_q[i] == lane_q[j])) assert (line_q[i] != line_q[j]);
        end
      end
    end
  end

  // every entry is released within the bound, not counting cycles in which
  // a translation for it is in flight
  always @* begin
    if (rst_n) begin
      for (int e = 0; e < E; e++) begin
        if (held_q[e] && timed_q[e]) assert (age_q[e] <= retire_max);
      end
    end
  end

  // an entry taken with snoops, answered by its hosts, released with a request waiting on it,
  // and taken again, also for the line it held in the cycle after its release
  logic [E-1:0] taken_q;
  logic [E-1:0] answered_q;
  logic [E-1:0] waited_q;
  logic [E-1:0] nonidle;
  logic [E-1:0] acked;
  logic [E-1:0] hit_now;
  logic [C-1:0] rel_vld_q2;
  logic [CL-1:0] rel_line_q[C];

  always @* begin
    hit_now = '0;
    for (int e = 0; e < E; e++) begin
      nonidle[e] = 1'b0;
      acked[e] = 1'b0;
      for (int h = 0; h < H; h++) begin
        nonidle[e] = nonidle[e] || (dut.st_q[h*E+e] != 2'd0);
        acked[e] = acked[e] || dut.ev_ack[h*E+e];
      end
    end
    for (int c = 0; c < C; c++) begin
      if (trk_hit[c]) hit_now[trk_hit_id[c*ID_W+:ID_W]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q    <= '0;
      answered_q <= '0;
      waited_q   <= '0;
      rel_vld_q2 <= '0;
    end else begin
      rel_vld_q2 <= trk_rel_vld;
      for (int e = 0; e < E; e++) begin
        if (alloc_now[0][e] || alloc_now[1][e]) begin
          taken_q[e]    <= 1'b1;
          answered_q[e] <= 1'b0;
          waited_q[e]   <= 1'b0;
        end else begin
          if (nonidle[e] && acked[e]) answered_q[e] <= 1'b1;
          if (hit_now[e]) waited_q[e] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < C; c++) rel_line_q[c] <= line_q[trk_rel_id[c*ID_W+:ID_W]];
  end

  always @* begin
    if (rst_n) begin
      for (int c = 0; c < C; c++) begin
        cover (lane_alloc_vld[c] && (lane_alloc_mask[c*H+:H] & ~hin_port_rst) != '0);
        cover (lane_alloc_vld[c] && lane_alloc_kind[c] && rel_vld_q2[c] &&
               lane_alloc_line[c*CL+:CL] == rel_line_q[c]);
      end
      cover ((held_q & answered_q & ~nonidle) != '0);
      cover ((rel_now & answered_q & waited_q) != '0);
      cover (((alloc_now[0] | alloc_now[1]) & taken_q) != '0);
      cover (trk_rel_vld == 2'b11);
      cover (sf_to_vld);
      cover (snp_xlt_start == '1);
      cover (snp_xlt_done == '1 && snp_xlt_done_hit == '1);
    end
  end

endmodule
