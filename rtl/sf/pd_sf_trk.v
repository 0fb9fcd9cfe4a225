module pd_sf_trk (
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
    lane_alloc_mask,
    trk_rel_vld,
    trk_rel_id,
    lane_alloc_sweep,
    trk_sweep_live,
    hin_port_rst,
    hin_srsp_vld,
    hin_srsp_id,
    sf_srsp_bad,
    sf_srsp_bad_id,
    csr_sf_tick,
    sf_to_vld,
    sf_to_hosts,
    sf_trk_count,
    trk_need,
    trk_queued,
    trk_clear,
    snp_xlt_start,
    snp_xlt_start_id,
    snp_xlt_start_host,
    snp_xlt_done,
    snp_xlt_done_id,
    snp_xlt_done_host,
    snp_xlt_done_hit,
    snp_send,
    snp_send_id,
    snp_rd_id,
    trk_rd_line,
    trk_rd_lane
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam E = PD_TRK_ENTRIES;
  localparam H = PD_HOSTS;
  localparam C = PD_CHANS;
  localparam ID_W = PD_TRK_ID_W;
  localparam PAIRS = H * E;
  localparam P = PD_SF_XLT_PIPES;
  localparam COUNT_W = ID_W + 1;
  localparam [31:0] LAST_ENTRY = E - 1;
  localparam [ID_W-1:0] LAST_ID = LAST_ENTRY[ID_W-1:0];

  // per-host state of an entry
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_WAIT = 2'd1;
  localparam [ST_W-1:0] ST_QUEUED = 2'd2;
  localparam [ST_W-1:0] ST_SENT = 2'd3;

  // ticks since allocation; the entry times out on the tick after AGE_TO
  localparam AGE_W = 2;
  localparam [AGE_W-1:0] AGE_TO = PD_SF_TO_TICKS;
  localparam [PD_SF_TICK_W-1:0] TICK_OFF = {PD_SF_TICK_W{1'b0}};
  localparam [PD_SF_TICK_W-1:0] TICK_FIRST = {{(PD_SF_TICK_W - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  input wire [C-1:0] lane_q_vld;
  input wire [C*PD_CLINE_W-1:0] lane_q_line;
  input wire [C*PD_SF_SET_W-1:0] lane_q_set;
  output wire [C-1:0] trk_hit;
  output wire [C*ID_W-1:0] trk_hit_id;
  output wire [C*PD_SF_WAYS-1:0] trk_way_pend;
  output wire [C-1:0] trk_free_ok;
  output wire [C*ID_W-1:0] trk_free_id;
  input wire [C-1:0] lane_alloc_vld;
  input wire [C*PD_CLINE_W-1:0] lane_alloc_line;
  input wire [C*PD_SF_SET_W-1:0] lane_alloc_set;
  input wire [C*PD_SF_WAY_W-1:0] lane_alloc_way;
  input wire [C-1:0] lane_alloc_wr;
  input wire [C*H-1:0] lane_alloc_mask;
  output wire [C-1:0] trk_rel_vld;
  output wire [C*ID_W-1:0] trk_rel_id;
  input wire [C-1:0] lane_alloc_sweep;
  output wire trk_sweep_live;

  input wire [H-1:0] hin_port_rst;
  input wire [H-1:0] hin_srsp_vld;
  input wire [H*ID_W-1:0] hin_srsp_id;
  output reg [H-1:0] sf_srsp_bad;
  output reg [H*ID_W-1:0] sf_srsp_bad_id;

  input wire [PD_SF_TICK_W-1:0] csr_sf_tick;
  output reg sf_to_vld;
  output reg [H-1:0] sf_to_hosts;
  output reg [COUNT_W-1:0] sf_trk_count;

  // pair vectors to the snoop path, host h of entry e at bit h*E+e
  output reg [PAIRS-1:0] trk_need;
  output reg [PAIRS-1:0] trk_queued;
  output reg [PAIRS-1:0] trk_clear;
  input wire [P-1:0] snp_xlt_start;
  input wire [P*ID_W-1:0] snp_xlt_start_id;
  input wire [P*PD_HOST_W-1:0] snp_xlt_start_host;
  input wire [P-1:0] snp_xlt_done;
  input wire [P*ID_W-1:0] snp_xlt_done_id;
  input wire [P*PD_HOST_W-1:0] snp_xlt_done_host;
  input wire [P-1:0] snp_xlt_done_hit;
  input wire [H-1:0] snp_send;
  input wire [H*ID_W-1:0] snp_send_id;
  input wire [P*ID_W-1:0] snp_rd_id;
  output wire [P*PD_CLINE_W-1:0] trk_rd_line;
  output wire [P-1:0] trk_rd_lane;

  // entries
  reg [E-1:0] alloc_q;
  reg [E-1:0] lane_q;
  reg [E-1:0] wr_q;
  reg [E-1:0] sweep_q;
  reg [PD_CLINE_W-1:0] line_q[0:E-1];
  reg [PD_SF_SET_W-1:0] set_q[0:E-1];
  reg [PD_SF_WAY_W-1:0] way_q[0:E-1];
  reg [AGE_W-1:0] age_q[0:E-1];
  reg [ST_W-1:0] st_q[0:PAIRS-1];
  reg [PAIRS-1:0] xlt_q;

  reg [E-1:0] done_q;
  reg [E-1:0] rel_onehot_q;
  reg [C-1:0] rel_vld_q;
  reg [C*ID_W-1:0] rel_id_q;
  reg tick_q;
  reg [PD_SF_TICK_W-1:0] tick_cnt_q;

  reg [E-1:0] nonidle;
  reg [E-1:0] busy;
  reg [E-1:0] fire;
  wire [E-1:0] live = alloc_q & ~rel_onehot_q;

  // free entries: lane 0 takes the lowest, lane 1 the highest
  wire [E-1:0] free = ~alloc_q;
  wire [E-1:0] free_rev;
  wire [E-1:0] low_grant;
  wire [ID_W-1:0] low_id;
  wire low_vld;
  wire [E-1:0] high_rev_grant;
  wire [E-1:0] high_grant;
  wire [ID_W-1:0] high_rev_id;
  wire high_vld;
  wire [E-1:0] low_above;
  wire [E-1:0] high_above;

  genvar g;
  generate
    for (g = 0; g < E; g = g + 1) begin : g_rev
      assign free_rev[g]   = free[E-1-g];
      assign high_grant[g] = high_rev_grant[E-1-g];
    end
  endgenerate

  pd_sf_trk_pick #(
      .N   (E),
      .ID_W(ID_W)
  ) u_free_low (
      .req        (free),
      .above      ({E{1'b0}}),
      .grant      (low_grant),
      .grant_id   (low_id),
      .grant_vld  (low_vld),
      .grant_above(low_above)
  );

  pd_sf_trk_pick #(
      .N   (E),
      .ID_W(ID_W)
  ) u_free_high (
      .req        (free_rev),
      .above      ({E{1'b0}}),
      .grant      (high_rev_grant),
      .grant_id   (high_rev_id),
      .grant_vld  (high_vld),
      .grant_above(high_above)
  );

  assign trk_free_ok[0] = low_vld;
  assign trk_free_id[0+:ID_W] = low_id;
  assign trk_free_ok[1] = high_vld && (|(free & ~low_grant));
  assign trk_free_id[ID_W+:ID_W] = high_rev_id ^ LAST_ID;

  // allocation
  wire [E-1:0] alloc_low = low_grant & {E{lane_alloc_vld[0]}};
  wire [E-1:0] alloc_high = high_grant & {E{lane_alloc_vld[1] && trk_free_ok[1]}};
  wire [H-1:0] mask_low = lane_alloc_mask[0+:H] & ~hin_port_rst;
  wire [H-1:0] mask_high = lane_alloc_mask[H+:H] & ~hin_port_rst;

  always @(posedge clk) begin : entry_fields
    integer e;
    for (e = 0; e < E; e = e + 1) begin
      if (alloc_low[e]) begin
        lane_q[e] <= 1'b0;
        wr_q[e] <= lane_alloc_wr[0];
        sweep_q[e] <= lane_alloc_sweep[0];
        line_q[e] <= lane_alloc_line[0+:PD_CLINE_W];
        set_q[e] <= lane_alloc_set[0+:PD_SF_SET_W];
        way_q[e] <= lane_alloc_way[0+:PD_SF_WAY_W];
      end else if (alloc_high[e]) begin
        lane_q[e] <= 1'b1;
        wr_q[e] <= lane_alloc_wr[1];
        sweep_q[e] <= lane_alloc_sweep[1];
        line_q[e] <= lane_alloc_line[PD_CLINE_W+:PD_CLINE_W];
        set_q[e] <= lane_alloc_set[PD_SF_SET_W+:PD_SF_SET_W];
        way_q[e] <= lane_alloc_way[PD_SF_WAY_W+:PD_SF_WAY_W];
      end
    end
  end

  // entries of a filter sweep still held
  assign trk_sweep_live = |(alloc_q & sweep_q);

  // line reads of the translation pipes
  generate
    for (g = 0; g < P; g = g + 1) begin : g_rd
      wire [PD_TRK_ENTRY_W-1:0] rd_entry = snp_rd_id[g*ID_W+:PD_TRK_ENTRY_W];
      assign trk_rd_line[g*PD_CLINE_W+:PD_CLINE_W] = line_q[rd_entry];
      assign trk_rd_lane[g] = lane_q[rd_entry];
    end
  endgenerate

  // tracker compare for the request in f1
  generate
    for (g = 0; g < C; g = g + 1) begin : g_lane
      localparam [0:0] LANE = g;
      wire [PD_CLINE_W-1:0] q_line = lane_q_line[g*PD_CLINE_W+:PD_CLINE_W];
      wire [PD_SF_SET_W-1:0] q_set = lane_q_set[g*PD_SF_SET_W+:PD_SF_SET_W];
      reg [E-1:0] match;
      reg [ID_W-1:0] match_id;
      reg [PD_SF_WAYS-1:0] way_pend;
      reg hit_q;
      reg [ID_W-1:0] hit_id_q;
      reg [PD_SF_WAYS-1:0] way_pend_q;

      // at most one active entry of a lane holds a line, so the index is an OR
      always @(*) begin : compare
        integer e;
        match_id = {ID_W{1'b0}};
        way_pend = {PD_SF_WAYS{1'b0}};
        for (e = 0; e < E; e = e + 1) begin
          match[e] = live[e] && (lane_q[e] == LANE) && (line_q[e] == q_line);
          if (match[e]) begin
            match_id = match_id | e[ID_W-1:0];
          end
          if (live[e] && (lane_q[e] == LANE) && wr_q[e] && (set_q[e] == q_set)) begin
            way_pend[way_q[e]] = 1'b1;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          hit_q <= 1'b0;
        end else begin
          hit_q <= lane_q_vld[g] && (|match);
        end
      end

      always @(posedge clk) begin
        hit_id_q   <= match_id;
        way_pend_q <= way_pend;
      end

      // an entry released in f2 no longer holds the request
      assign trk_hit[g] = hit_q && !(rel_vld_q[g] && (rel_id_q[g*ID_W+:ID_W] == hit_id_q));
      assign trk_hit_id[g*ID_W+:ID_W] = hit_id_q;
      assign trk_way_pend[g*PD_SF_WAYS+:PD_SF_WAYS] = way_pend_q;
    end
  endgenerate

  // time-out tick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q     <= 1'b0;
      tick_cnt_q <= TICK_FIRST;
    end else if (csr_sf_tick == TICK_OFF) begin
      tick_q     <= 1'b0;
      tick_cnt_q <= TICK_FIRST;
    end else if (tick_cnt_q >= csr_sf_tick) begin
      tick_q     <= 1'b1;
      tick_cnt_q <= TICK_FIRST;
    end else begin
      tick_q     <= 1'b0;
      tick_cnt_q <= tick_cnt_q + TICK_FIRST;
    end
  end

  // snoop responses
  reg [H-1:0] srsp_good;

  always @(*) begin : response_check
    integer h;
    // an ID past the last entry was never sent, so it is judged bad
    for (h = 0; h < H; h = h + 1) begin
      srsp_good[h] = hin_srsp_vld[h] && ((hin_srsp_id[h*ID_W+:ID_W] & ~LAST_ID) == {ID_W{1'b0}}) &&
          (st_q[h*E+{{(32-ID_W) {1'b0}}, hin_srsp_id[h*ID_W+:ID_W]}] == ST_SENT);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_srsp_bad <= {H{1'b0}};
    end else begin
      sf_srsp_bad <= hin_srsp_vld & ~srsp_good;
    end
  end

  always @(posedge clk) begin
    sf_srsp_bad_id <= hin_srsp_id;
  end

  // entry summary and time-out
  always @(*) begin : summary
    integer e;
    integer h;
    for (e = 0; e < E; e = e + 1) begin
      nonidle[e] = 1'b0;
      busy[e] = 1'b0;
      for (h = 0; h < H; h = h + 1) begin
        nonidle[e] = nonidle[e] || (st_q[h*E+e] != ST_IDLE);
        busy[e] = busy[e] || (st_q[h*E+e] != ST_IDLE) || xlt_q[h*E+e];
      end
      fire[e] = tick_q && alloc_q[e] && (age_q[e] == AGE_TO) && nonidle[e];
    end
  end

  // pair events
  reg [PAIRS-1:0] ev_start;
  reg [PAIRS-1:0] ev_done;
  reg [PAIRS-1:0] ev_done_hit;
  reg [PAIRS-1:0] ev_send;
  reg [PAIRS-1:0] ev_ack;
  reg [H-1:0] to_hosts;

  // the pipes start and finish different pairs
  always @(*) begin : pair_events
    integer e;
    integer h;
    integer q;
    for (h = 0; h < H; h = h + 1) begin
      for (e = 0; e < E; e = e + 1) begin
        ev_start[h*E+e] = 1'b0;
        ev_done[h*E+e] = 1'b0;
        ev_done_hit[h*E+e] = 1'b0;
        for (q = 0; q < P; q = q + 1) begin
          if (snp_xlt_start[q] && (snp_xlt_start_id[q*ID_W+:ID_W] == e[ID_W-1:0]) &&
              (snp_xlt_start_host[q*PD_HOST_W+:PD_HOST_W] == h[PD_HOST_W-1:0])) begin
            ev_start[h*E+e] = 1'b1;
          end
          if (snp_xlt_done[q] && (snp_xlt_done_id[q*ID_W+:ID_W] == e[ID_W-1:0]) &&
              (snp_xlt_done_host[q*PD_HOST_W+:PD_HOST_W] == h[PD_HOST_W-1:0])) begin
            ev_done[h*E+e] = 1'b1;
            ev_done_hit[h*E+e] = snp_xlt_done_hit[q];
          end
        end
        ev_send[h*E+e] = snp_send[h] && (snp_send_id[h*ID_W+:ID_W] == e[ID_W-1:0]);
        ev_ack[h*E+e]  = srsp_good[h] && (hin_srsp_id[h*ID_W+:ID_W] == e[ID_W-1:0]);
      end
    end
  end

  always @(*) begin : pair_flags
    integer e;
    integer h;
    for (h = 0; h < H; h = h + 1) begin
      for (e = 0; e < E; e = e + 1) begin
        trk_need[h*E+e]   = (st_q[h*E+e] == ST_WAIT) && !xlt_q[h*E+e];
        trk_queued[h*E+e] = (st_q[h*E+e] == ST_QUEUED);
        trk_clear[h*E+e]  = fire[e] || hin_port_rst[h];
      end
    end
  end

  always @(*) begin : timeout_hosts
    integer e;
    integer h;
    for (h = 0; h < H; h = h + 1) begin
      to_hosts[h] = 1'b0;
      for (e = 0; e < E; e = e + 1) begin
        if (fire[e] && (st_q[h*E+e] != ST_IDLE) && !ev_ack[h*E+e]) begin
          to_hosts[h] = 1'b1;
        end
      end
      to_hosts[h] = to_hosts[h] && !hin_port_rst[h];
    end
  end

  // pair state
  always @(posedge clk or negedge rst_n) begin : pair_state
    integer e;
    integer h;
    if (!rst_n) begin
      for (h = 0; h < H; h = h + 1) begin
        for (e = 0; e < E; e = e + 1) begin
          st_q[h*E+e] <= ST_IDLE;
        end
      end
      xlt_q <= {PAIRS{1'b0}};
    end else begin
      for (h = 0; h < H; h = h + 1) begin
        for (e = 0; e < E; e = e + 1) begin
          if (alloc_low[e]) begin
            st_q[h*E+e] <= mask_low[h] ? ST_WAIT : ST_IDLE;
          end else if (alloc_high[e]) begin
            st_q[h*E+e] <= mask_high[h] ? ST_WAIT : ST_IDLE;
          end else if (trk_clear[h*E+e]) begin
            st_q[h*E+e] <= ST_IDLE;
          end else if ((st_q[h*E+e] == ST_WAIT) && ev_done[h*E+e]) begin
            st_q[h*E+e] <= ev_done_hit[h*E+e] ? ST_QUEUED : ST_IDLE;
          end else if ((st_q[h*E+e] == ST_QUEUED) && ev_send[h*E+e]) begin
            st_q[h*E+e] <= ST_SENT;
          end else if (ev_ack[h*E+e]) begin
            st_q[h*E+e] <= ST_IDLE;
          end
          if (ev_start[h*E+e]) begin
            xlt_q[h*E+e] <= 1'b1;
          end else if (ev_done[h*E+e]) begin
            xlt_q[h*E+e] <= 1'b0;
          end
        end
      end
    end
  end

  // entry allocation, age and release
  wire [E-1:0] rel_low_grant;
  wire [E-1:0] rel_high_grant;
  wire [ID_W-1:0] rel_low_id;
  wire [ID_W-1:0] rel_high_id;
  wire rel_low_vld;
  wire rel_high_vld;
  wire [E-1:0] rel_low_above;
  wire [E-1:0] rel_high_above;
  wire [E-1:0] rel_ready = done_q & ~rel_onehot_q;

  // Release rotates from the last entry released in each lane, so an entry
  // that is done cannot be passed over by lower entries that keep finishing.
  reg [E-1:0] rel_low_ptr_q;
  reg [E-1:0] rel_high_ptr_q;

  pd_sf_trk_pick #(
      .N   (E),
      .ID_W(ID_W)
  ) u_rel_lane0 (
      .req        (rel_ready & ~lane_q),
      .above      (rel_low_ptr_q),
      .grant      (rel_low_grant),
      .grant_id   (rel_low_id),
      .grant_vld  (rel_low_vld),
      .grant_above(rel_low_above)
  );

  pd_sf_trk_pick #(
      .N   (E),
      .ID_W(ID_W)
  ) u_rel_lane1 (
      .req        (rel_ready & lane_q),
      .above      (rel_high_ptr_q),
      .grant      (rel_high_grant),
      .grant_id   (rel_high_id),
      .grant_vld  (rel_high_vld),
      .grant_above(rel_high_above)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // fixed-priority allocation picks leave the rotation pointer unused
  wire unused_above = |{low_above, high_above};
  /* verilator lint_on UNUSEDSIGNAL */

  assign trk_rel_vld = rel_vld_q;
  assign trk_rel_id  = rel_id_q;

  // release rotation
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_low_ptr_q  <= {E{1'b0}};
      rel_high_ptr_q <= {E{1'b0}};
    end else begin
      if (rel_low_vld) begin
        rel_low_ptr_q <= rel_low_above;
      end
      if (rel_high_vld) begin
        rel_high_ptr_q <= rel_high_above;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin : entry_state
    integer e;
    if (!rst_n) begin
      alloc_q      <= {E{1'b0}};
      done_q       <= {E{1'b0}};
      rel_onehot_q <= {E{1'b0}};
      rel_vld_q    <= {C{1'b0}};
      rel_id_q     <= {(C * ID_W) {1'b0}};
      for (e = 0; e < E; e = e + 1) begin
        age_q[e] <= {AGE_W{1'b0}};
      end
    end else begin
      alloc_q      <= live | alloc_low | alloc_high;
      done_q       <= live & ~busy;
      rel_onehot_q <= rel_low_grant | rel_high_grant;
      rel_vld_q    <= {rel_high_vld, rel_low_vld};
      rel_id_q     <= {rel_high_id, rel_low_id};
      for (e = 0; e < E; e = e + 1) begin
        if (alloc_low[e] || alloc_high[e]) begin
          age_q[e] <= {AGE_W{1'b0}};
        end else if (tick_q && alloc_q[e] && (age_q[e] != AGE_TO)) begin
          age_q[e] <= age_q[e] + {{(AGE_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

  // time-out report and occupancy
  wire [1:0] alloc_count = {1'b0, |alloc_low} + {1'b0, |alloc_high};
  wire [1:0] rel_count = {1'b0, rel_vld_q[0]} + {1'b0, rel_vld_q[1]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_to_vld    <= 1'b0;
      sf_to_hosts  <= {H{1'b0}};
      sf_trk_count <= {COUNT_W{1'b0}};
    end else begin
      sf_to_vld <= |to_hosts;
      sf_to_hosts <= to_hosts;
      sf_trk_count <= sf_trk_count + {{(COUNT_W - 2) {1'b0}}, alloc_count}
          - {{(COUNT_W - 2) {1'b0}}, rel_count};
    end
  end

  // the snoop path reads only the ids of tracker entries, so the id bits above PD_TRK_ENTRY_W
  // are zero
  generate
    if (PD_TRK_ENTRY_W < ID_W) begin : g_reduced
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_rd_upper = ^snp_rd_id;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
