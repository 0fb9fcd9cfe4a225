module pd_sf_coh_fv (
    clk,
    rst_n,
    nxt_vld,
    nxt_shared,
    nxt_omh,
    nxt_owner,
    nxt_src,
    nxt_op,
    nxt_line,
    iss_take,
    mem_stop,
    far_q_vld,
    far_q_line,
    far_q_set,
    far_alloc_vld,
    far_alloc_line,
    far_alloc_set,
    far_alloc_way,
    far_alloc_wr,
    far_alloc_mask,
    far_alloc_sweep,
    far_walk_done,
    far_walk_held,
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
    snp_rd_id,
    rcfg_sw_vld,
    rcfg_sw_block,
    rcfg_sw_host_only,
    rcfg_sw_host,
    line_w,
    owner_w,
    omh_w
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam H = PD_HOSTS;
  localparam C = PD_CHANS;
  localparam E = PD_TRK_ENTRIES;
  localparam ID_W = PD_TRK_ID_W;
  localparam P = PD_SF_XLT_PIPES;
  localparam PAIRS = H * E;
  localparam PAIR_W = PD_HOST_W + ID_W;
  localparam LINES = 1 << PD_CLINE_W;
  localparam SET_W = PD_SF_SET_W;
  localparam TAG_W = PD_SF_TAG_W;
  localparam WAY_BITS = PD_SF_WAY_BITS;
  localparam LOP_W = 3;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam CNT_W = PD_CLINE_W + 1;

  input logic clk;
  input logic rst_n;

  // pd_haz candidate and issue
  input logic nxt_vld;
  input logic nxt_shared;
  input logic nxt_omh;
  input logic [PD_HOST_W-1:0] nxt_owner;
  input logic [PD_SRC_W-1:0] nxt_src;
  input logic [LOP_W-1:0] nxt_op;
  input logic [PD_CLINE_W-1:0] nxt_line;
  input logic iss_take;
  input logic mem_stop;

  // the other lane, seen by the tracker only
  input logic far_q_vld;
  input logic [PD_CLINE_W-1:0] far_q_line;
  input logic [PD_SF_SET_W-1:0] far_q_set;
  input logic far_alloc_vld;
  input logic [PD_CLINE_W-1:0] far_alloc_line;
  input logic [PD_SF_SET_W-1:0] far_alloc_set;
  input logic [PD_SF_WAY_W-1:0] far_alloc_way;
  input logic far_alloc_wr;
  input logic [H-1:0] far_alloc_mask;
  input logic far_alloc_sweep;
  input logic far_walk_done;
  input logic far_walk_held;

  // hosts and the snoop path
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

  // sweeps from pd_rcfg
  input logic rcfg_sw_vld;
  input logic [PD_BLK_W-1:0] rcfg_sw_block;
  input logic rcfg_sw_host_only;
  input logic [PD_HOST_W-1:0] rcfg_sw_host;
  input logic [PD_CLINE_W-1:0] line_w;
  input logic [PD_HOST_W-1:0] owner_w;
  input logic omh_w;

  // candidate descriptor, issued from its register in the next cycle
  logic [PD_LD_W-1:0] nxt_desc;
  logic [PD_LD_W-1:0] iss_desc_q;
  logic nxt_vld_q;
  logic nxt_shared_q;
  logic haz_iss_vld;

  always @* begin
    nxt_desc = '0;
    nxt_desc[PD_LD_SRC_LSB+:PD_SRC_W] = nxt_src;
    nxt_desc[PD_LD_OP_LSB+:LOP_W] = nxt_op;
    nxt_desc[PD_LD_CLINE_LSB+:PD_CLINE_W] = nxt_line;
    nxt_desc[PD_LD_SHARED] = nxt_shared;
    nxt_desc[PD_LD_OMH] = nxt_omh;
    nxt_desc[PD_LD_OWNER_LSB+:PD_HOST_W] = nxt_owner;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) nxt_vld_q <= 1'b0;
    else nxt_vld_q <= nxt_vld;
  end

  always @(posedge clk) begin
    iss_desc_q   <= nxt_desc;
    nxt_shared_q <= nxt_shared;
  end

  assign haz_iss_vld = nxt_vld_q && iss_take;

  logic sf_stop;
  logic sf_iss_vld;
  logic [PD_LD_W-1:0] sf_iss_desc;
  logic lane_q_vld;
  logic [PD_CLINE_W-1:0] lane_q_line;
  logic [PD_SF_SET_W-1:0] lane_q_set;
  logic [C-1:0] trk_hit;
  logic [C*ID_W-1:0] trk_hit_id;
  logic [C*PD_SF_WAYS-1:0] trk_way_pend;
  logic [C-1:0] trk_free_ok;
  logic [C*ID_W-1:0] trk_free_id;
  logic lane_alloc_vld;
  logic [PD_CLINE_W-1:0] lane_alloc_line;
  logic [PD_SF_SET_W-1:0] lane_alloc_set;
  logic [PD_SF_WAY_W-1:0] lane_alloc_way;
  logic lane_alloc_wr;
  logic [H-1:0] lane_alloc_mask;
  logic lane_alloc_sweep;
  logic [C-1:0] trk_rel_vld;
  logic [C*ID_W-1:0] trk_rel_id;
  logic trk_sweep_live;
  logic walk_go;
  logic [PD_SF_WALK_W-1:0] walk_kind;
  logic [PD_BLK_W-1:0] walk_block;
  logic [H-1:0] walk_hosts;
  logic walk_done;
  logic walk_held;
  logic sweep_hold;
  logic sweep_hold_end;
  logic sf_sw_busy;
  logic [PAIRS-1:0] trk_need;
  logic [PAIRS-1:0] trk_queued;
  logic [PAIRS-1:0] trk_clear;

  pd_sf_lane u_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .haz_nxt_vld     (nxt_vld),
      .haz_nxt_shared  (nxt_shared),
      .haz_nxt_line    (nxt_line),
      .haz_iss_vld     (haz_iss_vld),
      .haz_iss_desc    (iss_desc_q),
      .haz_iss_hidx    ('0),
      .sf_stop         (sf_stop),
      .sf_iss_vld      (sf_iss_vld),
      .sf_iss_desc     (sf_iss_desc),
      .sf_iss_hidx     (),
      .mem_stop        (mem_stop),
      .sf_pass_vld     (),
      .sf_pass_src     (),
      .lane_q_vld      (lane_q_vld),
      .lane_q_line     (lane_q_line),
      .lane_q_set      (lane_q_set),
      .trk_hit         (trk_hit[0]),
      .trk_hit_id      (trk_hit_id[0+:ID_W]),
      .trk_way_pend    (trk_way_pend[0+:PD_SF_WAYS]),
      .trk_free_ok     (trk_free_ok[0]),
      .trk_free_id     (trk_free_id[0+:ID_W]),
      .lane_alloc_vld  (lane_alloc_vld),
      .lane_alloc_line (lane_alloc_line),
      .lane_alloc_set  (lane_alloc_set),
      .lane_alloc_way  (lane_alloc_way),
      .lane_alloc_wr   (lane_alloc_wr),
      .lane_alloc_mask (lane_alloc_mask),
      .trk_rel_vld     (trk_rel_vld[0]),
      .trk_rel_id      (trk_rel_id[0+:ID_W]),
      .lane_alloc_sweep(lane_alloc_sweep),
      .hin_port_rst    (hin_port_rst),
      .walk_go         (walk_go),
      .walk_kind       (walk_kind),
      .walk_block      (walk_block),
      .walk_hosts      (walk_hosts),
      .walk_done       (walk_done),
      .walk_held       (walk_held),
      .sweep_hold      (sweep_hold),
      .sweep_hold_end  (sweep_hold_end)
  );

  pd_sf_trk u_trk (
      .clk               (clk),
      .rst_n             (rst_n),
      .lane_q_vld        ({far_q_vld, lane_q_vld}),
      .lane_q_line       ({far_q_line, lane_q_line}),
      .lane_q_set        ({far_q_set, lane_q_set}),
      .trk_hit           (trk_hit),
      .trk_hit_id        (trk_hit_id),
      .trk_way_pend      (trk_way_pend),
      .trk_free_ok       (trk_free_ok),
      .trk_free_id       (trk_free_id),
      .lane_alloc_vld    ({far_alloc_vld, lane_alloc_vld}),
      .lane_alloc_line   ({far_alloc_line, lane_alloc_line}),
      .lane_alloc_set    ({far_alloc_set, lane_alloc_set}),
      .lane_alloc_way    ({far_alloc_way, lane_alloc_way}),
      .lane_alloc_wr     ({far_alloc_wr, lane_alloc_wr}),
      .lane_alloc_mask   ({far_alloc_mask, lane_alloc_mask}),
      .trk_rel_vld       (trk_rel_vld),
      .trk_rel_id        (trk_rel_id),
      .lane_alloc_sweep  ({far_alloc_sweep, lane_alloc_sweep}),
      .trk_sweep_live    (trk_sweep_live),
      .hin_port_rst      (hin_port_rst),
      .hin_srsp_vld      (hin_srsp_vld),
      .hin_srsp_id       (hin_srsp_id),
      .sf_srsp_bad       (),
      .sf_srsp_bad_id    (),
      .csr_sf_tick       (csr_sf_tick),
      .sf_to_vld         (),
      .sf_to_hosts       (),
      .sf_trk_count      (),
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
      .trk_rd_line       (),
      .trk_rd_lane       ()
  );

  pd_sf_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .rcfg_sw_vld      (rcfg_sw_vld),
      .rcfg_sw_block    (rcfg_sw_block),
      .rcfg_sw_host_only(rcfg_sw_host_only),
      .rcfg_sw_host     (rcfg_sw_host),
      .hin_port_rst     (hin_port_rst),
      .walk_done        ({far_walk_done, walk_done}),
      .walk_held        ({far_walk_held, walk_held}),
      .trk_sweep_live   (trk_sweep_live),
      .walk_go          (walk_go),
      .walk_kind        (walk_kind),
      .walk_block       (walk_block),
      .walk_hosts       (walk_hosts),
      .sf_sw_busy       (sf_sw_busy),
      .sf_sw_done       (),
      .sweep_hold       (sweep_hold),
      .sweep_hold_end   (sweep_hold_end)
  );

  // requests of one line in the lane, and of each host
  logic [LINES-1:0] line_busy_q;
  logic [CNT_W-1:0] host_reqs_q[H];
  logic [1:0] stop_issues_q;
  logic [H-1:0] port_rst_q;
  logic first_q = 1'b1;

  wire [PD_CLINE_W-1:0] iss_line = iss_desc_q[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire [PD_SRC_W-1:0] iss_src = iss_desc_q[PD_LD_SRC_LSB+:PD_SRC_W];
  wire [PD_CLINE_W-1:0] out_line = sf_iss_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire [PD_SRC_W-1:0] out_src = sf_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W];
  wire [LOP_W-1:0] out_op = sf_iss_desc[PD_LD_OP_LSB+:LOP_W];

  always @(posedge clk) first_q <= 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_busy_q   <= '0;
      stop_issues_q <= '0;
      port_rst_q    <= '0;
      for (int h = 0; h < H; h++) host_reqs_q[h] <= '0;
    end else begin
      if (haz_iss_vld) line_busy_q[iss_line] <= 1'b1;
      if (sf_iss_vld) line_busy_q[out_line] <= 1'b0;
      for (int h = 0; h < H; h++) begin
        host_reqs_q[h] <= host_reqs_q[h] + CNT_W'(haz_iss_vld && iss_src == PD_SRC_W'(h)) -
            CNT_W'(sf_iss_vld && out_src == PD_SRC_W'(h));
      end
      port_rst_q <= hin_port_rst;
      if (!sf_stop) stop_issues_q <= '0;
      else if (haz_iss_vld) stop_issues_q <= stop_issues_q + 2'd1;
    end
  end

  // pairs named by the translation pipes
  logic [PAIR_W-1:0] start_pair[P];
  logic [PAIR_W-1:0] done_pair [P];

  always @* begin
    for (int p = 0; p < P; p++) begin
      start_pair[p] = {snp_xlt_start_host[p*PD_HOST_W+:PD_HOST_W], snp_xlt_start_id[p*ID_W+:ID_W]};
      done_pair[p]  = {snp_xlt_done_host[p*PD_HOST_W+:PD_HOST_W], snp_xlt_done_id[p*ID_W+:ID_W]};
    end
  end

  // environment, as the lane and tracker interfaces allow it
  always @* begin
    if (first_q) assume (!rst_n);

    // pd_haz: one request per line until it leaves, well-formed descriptors, three after a stop
    if (haz_iss_vld) assume (!line_busy_q[iss_line]);
    if (nxt_vld && nxt_src < PD_SRC_W'(H)) begin
      assume (nxt_op == PD_LOP_RD || nxt_op == PD_LOP_WR || nxt_op == PD_LOP_PWR);
    end
    if (nxt_vld && nxt_src >= PD_SRC_W'(H)) begin
      assume (nxt_src == PD_SRC_BG);
      assume (nxt_op == PD_LOP_SCRUB_RD || nxt_op == PD_LOP_SAN_WR || nxt_op == PD_LOP_SCRUB_WB);
    end
    if (haz_iss_vld && sf_stop) assume (stop_issues_q != 2'd3);

    // pd_qos park quotas keep the lane from parking into a full park buffer
    if (u_lane.park_vld) assume (u_lane.u_park.slot_free != '0);

    // a port leaves reset only with none of its requests left
    for (int h = 0; h < H; h++) begin
      if (port_rst_q[h] && !hin_port_rst[h]) assume (host_reqs_q[h] == '0);
    end

    // the other lane allocates only an entry it is offered
    if (far_alloc_vld) assume (trk_free_ok[1]);

    // snoop path: each pipe translates a pair that needs it and answers one in translation, two
    // pipes never take one pair in a cycle, and only queued snoops are sent
    for (int p = 0; p < P; p++) begin
      if (snp_xlt_start[p]) assume (trk_need[start_pair[p]]);
      if (snp_xlt_done[p]) assume (u_trk.xlt_q[done_pair[p]]);
      for (int q = p + 1; q < P; q++) begin
        if (snp_xlt_start[p] && snp_xlt_start[q]) assume (start_pair[p] != start_pair[q]);
        if (snp_xlt_done[p] && snp_xlt_done[q]) assume (done_pair[p] != done_pair[q]);
      end
    end
    for (int h = 0; h < H; h++) begin
      logic [PD_HOST_W+ID_W-1:0] pair;
      pair = {h[PD_HOST_W-1:0], snp_send_id[h*ID_W+:ID_W]};
      if (snp_send[h]) assume (trk_queued[pair] && !trk_clear[pair] && !hin_port_rst[h]);
    end

    // sweeps start only when the last one is over
    if (rcfg_sw_vld) assume (!sf_sw_busy);
  end

  // watched line, and the owner and owner-may-hold flag of its block, any value but the same in
  // every cycle
  logic [PD_CLINE_W-1:0] line_w_q;
  logic [PD_HOST_W-1:0] owner_w_q;
  logic omh_w_q;

  always @(posedge clk) begin
    line_w_q  <= line_w;
    owner_w_q <= owner_w;
    omh_w_q   <= omh_w;
  end

  always @* begin
    if (!first_q) assume (line_w == line_w_q && owner_w == owner_w_q && omh_w == omh_w_q);
    if (nxt_vld && nxt_src < PD_SRC_W'(H) && nxt_line == line_w) begin
      assume (nxt_omh == omh_w && nxt_owner == owner_w);
    end
  end

  wire [H-1:0] owner_bit_w = H'(1) << owner_w;

  function automatic logic [SET_W-1:0] set_of(input logic [PD_CLINE_W-1:0] line);
    logic [SET_W-1:0] set;
    set = line[SET_W-1:0] ^ line[2*SET_W-1:SET_W] ^ line[3*SET_W-1:2*SET_W];
    set[0] = set[0] ^ line[PD_CLINE_W-1];
    return set;
  endfunction

  wire [SET_W-1:0] set_w = set_of(line_w);
  wire [TAG_W-1:0] tag_w = line_w[PD_CLINE_W-1:SET_W];

`ifdef PD_FV_COVER_QUIET
  // cover search only: shared host requests to the watched set alone, with no sweep, port
  // reset, time-out, memory stop or other lane, so that the search reaches the deep covers
  always @* begin
    assume (!rcfg_sw_vld && hin_port_rst == '0 && csr_sf_tick == '0 && !mem_stop);
    assume (!far_alloc_vld && !far_q_vld && !far_walk_done);
    if (nxt_vld) assume (nxt_src < PD_SRC_W'(H) && nxt_shared && set_of(nxt_line) == set_w);
    if (nxt_vld_q) assume (iss_take);
  end
`endif

`ifdef PD_FV_OMH_COVERS
  // owner-may-hold cover search only: requests to the watched line alone
  always @* if (nxt_vld) assume (nxt_line == line_w);
`endif

  // presence of the watched line in the filter RAM
  logic [PD_SF_ROW_W-1:0] row_w;
  logic [H-1:0] pres_w;
  logic in_filter_w;

  assign row_w = u_lane.u_filter.g_flop.mem_q[set_w];

  always @* begin
    pres_w = '0;
    for (int w = 0; w < PD_SF_WAYS; w++) begin
      if (row_w[w*WAY_BITS+:TAG_W] == tag_w) pres_w = pres_w | row_w[w*WAY_BITS+TAG_W+:H];
    end
    in_filter_w = (pres_w != '0);
  end

  // snoops of the watched line still owed, per host and entry
  logic [H-1:0][E-1:0] owed;
  logic [H-1:0][E-1:0] owed_q;
  logic [E-1:0] inval_w;
  logic [E-1:0] owed_entry;
  logic [H-1:0] owed_host;
  logic [H-1:0] answered;

  always @* begin
    for (int e = 0; e < E; e++) begin
      inval_w[e] = u_trk.alloc_q[e] && !u_trk.lane_q[e] && (u_trk.line_q[e] == line_w);
      for (int h = 0; h < H; h++) begin
        owed[h][e] = inval_w[e] && (u_trk.st_q[h*E+e] != ST_IDLE);
      end
    end
    owed_entry = '0;
    for (int h = 0; h < H; h++) begin
      owed_entry   = owed_entry | owed[h];
      owed_host[h] = (owed[h] != '0);
      answered[h]  = ((owed_q[h] & ~owed[h]) != '0);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) owed_q <= '0;
    else owed_q <= owed;
  end

  // hosts that may keep the watched line: a read of theirs passed the filter, or with
  // owner-may-hold the owner from reset on, and no snoop of the line was answered since
  wire rd_pass_w = u_lane.req_vld_s2 && u_lane.pass && u_lane.rd_s2 && (u_lane.line_s2 == line_w);
  logic [H-1:0] keep_q;
  logic [H-1:0] keep;
  logic private_q;

  assign keep = (keep_q | (private_q && omh_w ? owner_bit_w : '0)) & ~answered & ~hin_port_rst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q    <= '0;
      private_q <= 1'b1;
    end else begin
      keep_q    <= (keep | (rd_pass_w ? u_lane.host_s2 : '0)) & ~hin_port_rst;
      private_q <= 1'b0;
    end
  end

  // A host that may keep the line is recorded, or a snoop of the line to it is owed. With
  // owner-may-hold the owner is recorded only once a read installs the line, so until then it
  // may keep the line unrecorded.
  wire owner_unrecorded_w = omh_w && !in_filter_w;

  always @* begin
    if (rst_n && !u_lane.sweep_q) begin
      for (int h = 0; h < H; h++) begin
        if (keep[h] && !(owner_unrecorded_w && owner_bit_w[h])) assert (pres_w[h] || owed_host[h]);
      end
    end
  end

  // a shared write of the line reaches memory only when no other host may keep it
  wire wr_out_w = sf_iss_vld && sf_iss_desc[PD_LD_SHARED] && (out_line == line_w) &&
      (out_src < PD_SRC_W'(H)) && (out_op == PD_LOP_WR || out_op == PD_LOP_PWR);

  always @* begin
    if (rst_n && wr_out_w) begin
      for (int h = 0; h < H; h++) begin
        if (out_src != PD_SRC_W'(h)) assert (!keep[h]);
      end
    end
  end

  // no request of the line passes the filter while a snoop of it is owed, and an evicted or
  // swept line stays out of the filter until its snoops are answered
  always @* begin
    if (rst_n) begin
      if (u_lane.req_vld_s2 && u_lane.pass && u_lane.line_s2 == line_w) assert (owed_host == '0);
      for (int e = 0; e < E; e++) begin
        if (inval_w[e] && !u_trk.wr_q[e] && owed_entry[e] && !u_lane.sweep_q) begin
          assert (!in_filter_w);
        end
      end
    end
  end

  // requests in the lane, in the input queue, f1, f2, the park buffer and the output register
  localparam INQ = 8;
  localparam SLOTS = PD_SF_PARK_DEPTH;
  localparam POS = INQ + SLOTS + 3;
  localparam PARK_W = PD_LD_W + PD_HAZ_W + 1;

  logic [POS-1:0] pos_vld;
  logic [PD_LD_W-1:0] pos_desc[POS];
  logic [POS-1:0] pos_acked;
  logic [POS-1:0] pos_woken;
  logic [POS-1:0] pos_decided;
  logic [SLOTS-1:0] slot_busy;

  always @* begin
    for (int i = 0; i < INQ; i++) begin
      pos_vld[i] = {1'b0, 3'(i[2:0] - u_lane.u_inq.rd_ptr_q)} < u_lane.u_inq.count;
      pos_desc[i] = u_lane.u_inq.store_q[i][PD_LD_W-1:0];
      pos_acked[i] = 1'b0;
      pos_woken[i] = 1'b0;
      pos_decided[i] = 1'b0;
    end
    for (int i = 0; i < SLOTS; i++) begin
      logic [PARK_W-1:0] entry;
      entry = u_lane.u_park.u_entry.g_flop.mem_q[i];
      slot_busy[i] = u_lane.u_park.slot_wait_q[i] || u_lane.u_park.slot_full_q[i] ||
          u_lane.u_park.slot_ready_q[i] || u_lane.u_park.slot_fly_q[i];
      pos_vld[INQ+i] = slot_busy[i];
      pos_desc[INQ+i] = entry[PD_LD_W-1:0];
      pos_acked[INQ+i] = entry[PARK_W-1];
      pos_woken[INQ+i] = u_lane.u_park.slot_ready_q[i] || u_lane.u_park.slot_fly_q[i];
      pos_decided[INQ+i] = u_lane.u_park.slot_decided_q[i];
    end
    pos_vld[INQ+SLOTS] = u_lane.f1r_vld_q;
    pos_desc[INQ+SLOTS] = u_lane.f1r_desc_q;
    pos_acked[INQ+SLOTS] = u_lane.f1r_acked_q;
    pos_woken[INQ+SLOTS] = 1'b1;
    pos_decided[INQ+SLOTS] = 1'b0;
    pos_vld[INQ+SLOTS+1] = u_lane.req_vld_s2;
    pos_desc[INQ+SLOTS+1] = u_lane.desc_s2;
    pos_acked[INQ+SLOTS+1] = 1'b0;
    pos_woken[INQ+SLOTS+1] = 1'b0;
    pos_decided[INQ+SLOTS+1] = 1'b0;
    pos_vld[INQ+SLOTS+2] = u_lane.out_vld_q;
    pos_desc[INQ+SLOTS+2] = u_lane.out_desc_q;
    pos_acked[INQ+SLOTS+2] = 1'b0;
    pos_woken[INQ+SLOTS+2] = 1'b0;
    pos_decided[INQ+SLOTS+2] = 1'b1;
  end

  logic [CNT_W-1:0] pos_host[H];
  logic [CNT_W-1:0] pos_line_w;
  logic [H-1:0] wr_acked_src_w;
  logic [H-1:0] wr_woken_src_w;
  logic [H-1:0] wr_passed_src_w;

  always @* begin
    pos_line_w = '0;
    wr_acked_src_w = '0;
    wr_woken_src_w = '0;
    wr_passed_src_w = '0;
    for (int h = 0; h < H; h++) pos_host[h] = '0;
    for (int p = 0; p < POS; p++) begin
      logic [PD_SRC_W-1:0] src;
      logic [LOP_W-1:0] op;
      logic wr_w;
      src = pos_desc[p][PD_LD_SRC_LSB+:PD_SRC_W];
      op = pos_desc[p][PD_LD_OP_LSB+:LOP_W];
      wr_w = pos_vld[p] && (pos_desc[p][PD_LD_CLINE_LSB+:PD_CLINE_W] == line_w) &&
          pos_desc[p][PD_LD_SHARED] && (src < PD_SRC_W'(H)) &&
          (op == PD_LOP_WR || op == PD_LOP_PWR);
      for (int h = 0; h < H; h++) begin
        pos_host[h] = pos_host[h] + CNT_W'(pos_vld[p] && src == PD_SRC_W'(h));
        if (wr_w && src == PD_SRC_W'(h)) begin
          if (pos_acked[p]) wr_acked_src_w[h] = 1'b1;
          if (pos_acked[p] && pos_woken[p]) wr_woken_src_w[h] = 1'b1;
          if (pos_decided[p]) wr_passed_src_w[h] = 1'b1;
        end
      end
      pos_line_w = pos_line_w +
          CNT_W'(pos_vld[p] && pos_desc[p][PD_LD_CLINE_LSB+:PD_CLINE_W] == line_w);
    end
  end

  // tracker entries of the lane that hold the watched line
  logic [E-1:0] held_w;
  logic [E-1:0] live_w;
  logic [E-1:0] nonidle;
  logic [E-1:0] xlt_entry;
  logic [TAG_W-1:0] way_tag[PD_SF_WAYS];
  logic [PD_SF_WAYS-1:0] way_w;

  always @* begin
    for (int e = 0; e < E; e++) begin
      held_w[e] = u_trk.alloc_q[e] && !u_trk.lane_q[e] && (u_trk.line_q[e] == line_w);
      live_w[e] = held_w[e] && !u_trk.rel_onehot_q[e];
      nonidle[e] = 1'b0;
      xlt_entry[e] = 1'b0;
      for (int h = 0; h < H; h++) begin
        nonidle[e] = nonidle[e] || (u_trk.st_q[h*E+e] != ST_IDLE);
        xlt_entry[e] = xlt_entry[e] || u_trk.xlt_q[h*E+e];
      end
    end
    for (int w = 0; w < PD_SF_WAYS; w++) begin
      way_tag[w] = row_w[w*WAY_BITS+:TAG_W];
      way_w[w] = (way_tag[w] == tag_w) && (row_w[w*WAY_BITS+TAG_W+:H] != '0);
    end
  end

  // the filter row of a set, and the tracker compare that the f2 request was given
  function automatic logic [PD_SF_ROW_W-1:0] row_of(input logic [SET_W-1:0] set);
    return u_lane.u_filter.g_flop.mem_q[set];
  endfunction

  wire own_alloc_q = u_lane.alloc_vld_q;

  function automatic logic [E-1:0] hit_of(input logic [PD_CLINE_W-1:0] line);
    for (int e = 0; e < E; e++) begin
      hit_of[e] = u_trk.alloc_q[e] && !u_trk.lane_q[e] && (u_trk.line_q[e] == line) &&
          !(own_alloc_q && u_lane.alloc_id_q == ID_W'(e));
    end
  endfunction

  function automatic logic [PD_SF_WAYS-1:0] pend_of(input logic [SET_W-1:0] set);
    pend_of = '0;
    for (int e = 0; e < E; e++) begin
      if (u_trk.alloc_q[e] && !u_trk.lane_q[e] && u_trk.wr_q[e] && (u_trk.set_q[e] == set) &&
          !(own_alloc_q && u_lane.alloc_id_q == ID_W'(e))) begin
        pend_of[u_trk.way_q[e]] = 1'b1;
      end
    end
  endfunction

  wire [PD_CLINE_W-1:0] s2_line = u_lane.desc_s2[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire [PD_SRC_W-1:0] s2_src = u_lane.desc_s2[PD_LD_SRC_LSB+:PD_SRC_W];
  wire [LOP_W-1:0] s2_op = u_lane.desc_s2[PD_LD_OP_LSB+:LOP_W];
  wire [PD_HOST_W-1:0] s2_owner = u_lane.desc_s2[PD_LD_OWNER_LSB+:PD_HOST_W];
  wire s2_host_req = s2_src < PD_SRC_BG;

  // strengthening invariants for the induction
  always @* begin
    if (rst_n) begin
      // input queue pointers and room after sf_stop
      assert (u_lane.u_inq.count <= 4'(INQ));
      assert (3'(u_lane.u_inq.wr_ptr_q - u_lane.u_inq.rd_ptr_q) == u_lane.u_inq.count[2:0]);
      if (!sf_stop) assert (u_lane.u_inq.count <= 4'd4);
      else assert (u_lane.u_inq.count <= 4'd5 + 4'(stop_issues_q));

      // every request counted once, and one request per line
      for (int h = 0; h < H; h++) assert (host_reqs_q[h] == pos_host[h]);
      assert (pos_line_w == CNT_W'(line_busy_q[line_w]));
      for (int i = 0; i < SLOTS; i++) begin
        assert ($countones({u_lane.u_park.slot_wait_q[i], u_lane.u_park.slot_full_q[i],
                            u_lane.u_park.slot_ready_q[i], u_lane.u_park.slot_fly_q[i]}) <= 1);
      end

      // park slots in flight are the picks in the two read stages, with their contents
      assert ($countones(u_lane.u_park.slot_fly_q) ==
              u_lane.u_park.pick_vld_s1 + u_lane.u_park.reinj_vld);
      if (u_lane.u_park.pick_vld_s1) begin
        assert (u_lane.u_park.slot_fly_q[u_lane.u_park.pick_slot_s1]);
        assert (u_lane.u_park.u_entry.g_flop.mem_rd_q ==
                u_lane.u_park.u_entry.g_flop.mem_q[u_lane.u_park.pick_slot_s1]);
        assert (u_lane.u_park.pick_decided_s1 ==
                u_lane.u_park.slot_decided_q[u_lane.u_park.pick_slot_s1]);
      end
      if (u_lane.u_park.reinj_vld) begin
        assert (u_lane.u_park.slot_fly_q[u_lane.u_park.pick_slot_s2]);
        assert (u_lane.u_park.u_entry.rdata ==
                u_lane.u_park.u_entry.g_flop.mem_q[u_lane.u_park.pick_slot_s2]);
        assert (u_lane.u_park.reinj_decided ==
                u_lane.u_park.slot_decided_q[u_lane.u_park.pick_slot_s2]);
      end
      if (u_lane.u_park.pick_vld_s1 && u_lane.u_park.reinj_vld) begin
        assert (u_lane.u_park.pick_slot_s1 != u_lane.u_park.pick_slot_s2);
      end

      // one read of the filter per cycle, and f2 rows and decodes that match the filter RAM
      assert ($countones({u_lane.f1r_vld_q, u_lane.next_read_q, u_lane.walk_f1_q}) <= 1);
      assert (!(u_lane.req_vld_s2 && u_lane.walk_s2));
      if (u_lane.next_read_q) assert (nxt_vld_q && iss_desc_q[PD_LD_SHARED]);
      if (u_lane.wr1_vld_q) assert (u_lane.wr1_row_q == row_of(u_lane.wr1_set_q));
      if (u_lane.f1_vld || u_lane.walk_f1_q) begin
        assert (u_lane.u_filter.g_flop.mem_rd_q == row_of(u_lane.f1_set) ||
                (u_lane.wr1_vld_q && u_lane.wr1_set_q == u_lane.f1_set));
      end
      if (u_lane.req_vld_s2 || u_lane.walk_s2) begin
        assert (u_lane.row_s2 == row_of(u_lane.set_s2));
        assert (u_trk.g_lane[0].way_pend_q == pend_of(u_lane.set_s2));
      end
      if (u_lane.walk_s2) assert (u_lane.set_s2 == u_lane.walk_set_q);
      if ((u_lane.req_vld_s2 || u_lane.walk_s2) && u_lane.wr1_vld_q) begin
        assert (u_lane.same_set_s2 == (u_lane.wr1_set_q == u_lane.set_s2));
      end
      if ((u_lane.req_vld_s2 || u_lane.walk_s2) && u_lane.alloc_vld_q) begin
        assert (u_lane.same_set_s2 == (u_trk.set_q[u_lane.alloc_id_q] == u_lane.set_s2));
      end
      for (int e = 0; e < E; e++) begin
        if (u_trk.alloc_q[e] && !u_trk.lane_q[e]) assert (u_trk.set_q[e] == set_of(u_trk.line_q[e]));
      end
      if (u_lane.req_vld_s2) begin
        assert (u_lane.line_s2 == s2_line);
        assert (u_lane.set_s2 == set_of(s2_line));
        assert (u_lane.rd_s2 == (s2_host_req && s2_op == PD_LOP_RD));
        assert (u_lane.wr_s2 == (s2_host_req && (s2_op == PD_LOP_WR || s2_op == PD_LOP_PWR)));
        assert (u_lane.host_s2 == (s2_host_req ? H'(1) << s2_src[PD_HOST_W-1:0] : H'(0)));
        assert (u_lane.owner_s2 == H'(1) << s2_owner);
        assert (u_lane.install_s2 == (u_lane.host_s2 | (u_lane.desc_s2[PD_LD_OMH] ?
                                                           u_lane.owner_s2 : H'(0))));
        if (u_lane.owner_snoop_s2) begin
          assert (u_lane.wr_s2 && u_lane.desc_s2[PD_LD_OMH] && s2_owner != s2_src[PD_HOST_W-1:0]);
        end
      end
      if (u_lane.req_vld_s2 && s2_line == line_w) begin
        assert (u_trk.g_lane[0].hit_q == (hit_of(s2_line) != '0));
        if (u_trk.g_lane[0].hit_q) assert (hit_of(s2_line)[u_trk.g_lane[0].hit_id_q]);
      end

      // last cycle's allocation and releases
      if (u_lane.alloc_vld_q) begin
        assert (u_trk.alloc_q[u_lane.alloc_id_q] && !u_trk.lane_q[u_lane.alloc_id_q]);
        assert (u_trk.line_q[u_lane.alloc_id_q] == u_lane.alloc_line_q);
        assert (u_trk.way_q[u_lane.alloc_id_q] == u_lane.alloc_way_q);
        assert (u_trk.wr_q[u_lane.alloc_id_q] == u_lane.alloc_wr_q);
      end
      if (u_lane.rel_vld_q) assert (!u_trk.alloc_q[u_lane.rel_id_q]);
      assert (u_trk.rel_onehot_q ==
              ((u_trk.rel_vld_q[0] ? E'(1) << u_trk.rel_id_q[0+:ID_W] : E'(0)) |
               (u_trk.rel_vld_q[1] ? E'(1) << u_trk.rel_id_q[ID_W+:ID_W] : E'(0))));
      if (u_trk.rel_vld_q[0]) assert (!u_trk.lane_q[u_trk.rel_id_q[0+:ID_W]]);
      if (u_trk.rel_vld_q[1]) assert (u_trk.lane_q[u_trk.rel_id_q[ID_W+:ID_W]]);

      // one walk step in flight, and a lane walk only inside a walk of the control
      assert (u_lane.walk_fly_q == (u_lane.walk_f1_q || u_lane.walk_s2));
      assert (!(u_lane.walk_f1_q && u_lane.walk_s2));
      if (u_lane.walk_f1_q || u_lane.walk_s2) assert (u_lane.walk_act_q);
      if (u_lane.walk_act_q) assert (u_walk.walk_act_q && !u_walk.lane_done_q[0]);
      if (u_lane.walk_done) begin
        assert (!u_lane.walk_act_q && u_walk.walk_act_q && !u_walk.lane_done_q[0]);
        assert (!u_walk.walk_go);
      end
      if (!u_walk.walk_act_q || u_walk.walk_go) assert (!u_walk.lane_done_q[0]);
      if (u_walk.lane_done_q[0]) assert (!u_lane.walk_act_q && !u_lane.walk_done);
      if (u_walk.walk_go) assert (u_walk.walk_act_q && !u_lane.walk_act_q);

      // tracker entries
      for (int e = 0; e < E; e++) begin
        if (nonidle[e] || xlt_entry[e]) assert (u_trk.alloc_q[e] && !u_trk.done_q[e]);
        if (u_trk.done_q[e]) assert (u_trk.alloc_q[e] && !nonidle[e] && !xlt_entry[e]);
        if (u_trk.rel_onehot_q[e]) assert (u_trk.alloc_q[e] && !nonidle[e] && !xlt_entry[e]);
      end
      assert ($countones(live_w) <= 1);
      assert ($countones(hit_of(line_w)) <= 1);
      if (u_lane.sweep_q) begin
        assert ((u_trk.alloc_q & ~u_trk.lane_q) == '0 && (keep_q & ~owner_bit_w) == '0);
        if (!omh_w) assert (keep_q == '0);
        assert (slot_busy == '0 && !u_lane.f1r_vld_q && !u_lane.req_vld_s2 && !u_lane.out_vld_q);
        assert (!u_lane.walk_fly_q && !u_lane.wr1_vld_q && !u_lane.next_read_q);
        assert (!u_lane.u_park.pick_vld_s1 && !u_lane.u_park.reinj_vld);
        if (u_lane.sweep_set_q != '0) assert (row_of('0) == '0);
      end

      // the filter holds the watched line in one way at most, never while an eviction or sweep
      // entry holds it, and in the way of its write entry
      if (!u_lane.sweep_q) begin
        assert ($countones(way_w) <= 1);
        for (int e = 0; e < E; e++) begin
          if (held_w[e] && !u_trk.wr_q[e]) assert (!in_filter_w);
          if (live_w[e] && u_trk.wr_q[e]) begin
            assert (u_trk.set_q[e] == set_w);
            assert (!in_filter_w || way_w[u_trk.way_q[e]]);
          end
        end
      end

      // requests past the input queue are shared, host requests of the line carry the owner and
      // flag of its block, the owner's copy from before the block was shared is counted only
      // during the clear after reset, and a write of another host that no longer snoops the
      // owner at f2 has had its answer
      for (int p = 0; p < POS; p++) begin
        logic [PD_SRC_W-1:0] src;
        src = pos_desc[p][PD_LD_SRC_LSB+:PD_SRC_W];
        if (pos_vld[p]) assert (src < PD_SRC_W'(H) || src == PD_SRC_BG);
        if (pos_vld[p] && p >= INQ) assert (pos_desc[p][PD_LD_SHARED]);
        if (pos_vld[p] && pos_desc[p][PD_LD_CLINE_LSB+:PD_CLINE_W] == line_w &&
            src < PD_SRC_W'(H)) begin
          assert (pos_desc[p][PD_LD_OMH] == omh_w);
          assert (pos_desc[p][PD_LD_OWNER_LSB+:PD_HOST_W] == owner_w);
        end
      end
      if (nxt_vld_q) assert (iss_src < PD_SRC_W'(H) || iss_src == PD_SRC_BG);
      if (nxt_vld_q && iss_line == line_w && iss_src < PD_SRC_W'(H)) begin
        assert (iss_desc_q[PD_LD_OMH] == omh_w);
        assert (iss_desc_q[PD_LD_OWNER_LSB+:PD_HOST_W] == owner_w);
      end
      if (private_q) assert (u_lane.sweep_q && u_lane.sweep_set_q == '0);
      if (u_lane.req_vld_s2 && u_lane.line_s2 == line_w && u_lane.wr_s2 && omh_w &&
          s2_src != PD_SRC_W'(owner_w) && !u_lane.owner_snoop_s2) begin
        assert (!keep[owner_w]);
      end

      // a write of the line parked on its own entry waits on the entry that holds the line
      for (int i = 0; i < SLOTS; i++) begin
        if (slot_busy[i] && pos_acked[INQ+i] &&
            pos_desc[INQ+i][PD_LD_CLINE_LSB+:PD_CLINE_W] == line_w) begin
          assert (!u_lane.u_park.slot_full_q[i]);
          if (u_lane.u_park.slot_wait_q[i]) assert (held_w[u_lane.u_park.slot_id_q[i]]);
        end
      end

      // a write of the line that took its own entry leaves other holders owed until the entry
      // wakes it, and none after that, and one that passed leaves none
      for (int s = 0; s < H; s++) begin
        for (int h = 0; h < H; h++) begin
          if (h != s && wr_acked_src_w[s] && keep[h]) assert (owed_host[h]);
          if (h != s && wr_woken_src_w[s]) assert (!keep[h]);
          if (h != s && wr_passed_src_w[s]) assert (!keep[h]);
        end
      end
    end
  end

  // snoops of the watched line answered by a host that may keep it, and the entry then owes
  // nothing more
  logic [E-1:0] ack_keep;
  logic [E-1:0] ack_keep_q;
  logic [E-1:0] cleared_w;
  logic wr_answered_q;
  logic ev_answered_q;

  always @* begin
    for (int e = 0; e < E; e++) begin
      ack_keep[e] = 1'b0;
      for (int h = 0; h < H; h++) begin
        ack_keep[e] = ack_keep[e] || (inval_w[e] && keep_q[h] && u_trk.ev_ack[h*E+e]);
      end
      cleared_w[e] = ack_keep_q[e] && inval_w[e] && !owed_entry[e];
    end
  end

  // The lane holds one request per line, so the first request of the line to leave after its
  // write entry was answered is that write.
  wire wr_cleared = (cleared_w & u_trk.wr_q) != '0;
  wire ev_cleared = (cleared_w & ~u_trk.wr_q & ~u_trk.sweep_q) != '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_keep_q    <= '0;
      wr_answered_q <= 1'b0;
      ev_answered_q <= 1'b0;
    end else begin
      ack_keep_q <= ack_keep;
      if (wr_cleared) wr_answered_q <= 1'b1;
      else if (sf_iss_vld && out_line == line_w) wr_answered_q <= 1'b0;
      if (ev_cleared) ev_answered_q <= 1'b1;
    end
  end

  // a write of the line by a host other than the owner took an entry that snoops the owner, and
  // the owner answered it
  wire owner_entry_w = u_lane.req_vld_s2 && (u_lane.line_s2 == line_w) && u_lane.u_row.wr_owner &&
      u_lane.u_row.wr_alloc;
  logic owner_ack_w;
  logic owner_wait_q;
  logic owner_acked_q;

  always @* begin
    owner_ack_w = 1'b0;
    for (int h = 0; h < H; h++) begin
      for (int e = 0; e < E; e++) begin
        owner_ack_w = owner_ack_w || (owner_bit_w[h] && inval_w[e] && u_trk.ev_ack[h*E+e]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner_wait_q  <= 1'b0;
      owner_acked_q <= 1'b0;
    end else if (sf_iss_vld && out_line == line_w) begin
      owner_wait_q  <= 1'b0;
      owner_acked_q <= 1'b0;
    end else begin
      if (owner_entry_w) owner_wait_q <= 1'b1;
      if (owner_wait_q && owner_ack_w) owner_acked_q <= 1'b1;
    end
  end

  // events the assertions are about, the keep covers without owner-may-hold so that a read
  // makes the holder
  always @* begin
    if (rst_n) begin
`ifdef PD_FV_OMH_COVERS
      cover (owner_entry_w && omh_w);
      cover (wr_out_w && omh_w && out_src != PD_SRC_W'(owner_w) && owner_acked_q);
`elsif PD_FV_END_COVERS
      cover (wr_out_w && wr_answered_q);
      cover (ev_answered_q && in_filter_w);
`else
      cover (keep != '0 && !omh_w);
      cover ((owed_entry & u_trk.wr_q) != '0 && keep != '0 && !omh_w);
`ifndef PD_FV_COVER_QUIET
      cover (sweep_hold && trk_free_ok[0] && u_lane.park_vld && u_lane.park_full);
`endif
`ifdef PD_FV_DEEP_COVERS
      cover ((owed_entry & ~u_trk.wr_q & ~u_trk.sweep_q) != '0 && keep != '0 && !omh_w);
      cover (wr_cleared);
      cover (ev_cleared);
`endif
`endif
    end
  end

endmodule
