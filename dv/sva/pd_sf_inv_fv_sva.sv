module pd_sf_inv_fv_sva #(
    parameter int LANE = 0
) (
    clk,
    rst_n,
    haz_iss_vld,
    sf_stop,
    inq_count,
    inq_wr_ptr,
    inq_rd_ptr,
    slot_wait,
    slot_full,
    slot_ready,
    slot_fly,
    slot_decided,
    pick_vld_s1,
    pick_slot_s1,
    pick_decided_s1,
    reinj_vld,
    pick_slot_s2,
    reinj_decided,
    park_mem,
    park_rd_q,
    park_rdata,
    sweep_q,
    sweep_set_q,
    f1r_vld_q,
    next_read_q,
    f1_vld,
    f1_set,
    req_vld_s2,
    out_vld_q,
    desc_s2,
    line_s2,
    set_s2,
    rd_s2,
    wr_s2,
    host_s2,
    owner_s2,
    install_s2,
    owner_snoop_s2,
    same_set_s2,
    row_s2,
    filter_mem,
    filter_rd_q,
    wr1_vld_q,
    wr1_set_q,
    wr1_row_q,
    alloc_vld_q,
    alloc_id_q,
    alloc_line_q,
    alloc_way_q,
    alloc_wr_q,
    rel_vld_q,
    rel_id_q,
    walk_act_q,
    walk_fly_q,
    walk_f1_q,
    walk_s2,
    walk_set_q,
    walk_done,
    ctl_walk_act,
    ctl_walk_go,
    ctl_lane_done,
    trk_alloc,
    trk_lane,
    trk_wr,
    trk_line,
    trk_set,
    trk_way,
    trk_st,
    trk_xlt,
    trk_done,
    trk_rel_onehot,
    trk_rel_vld,
    trk_rel_id,
    trk_hit_q,
    trk_hit_id_q,
    trk_way_pend_q
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int C = PD_CHANS;
  localparam int E = PD_TRK_ENTRIES;
  localparam int ID_W = PD_TRK_ID_W;
  localparam int SETS = PD_SF_SETS;
  localparam int SET_W = PD_SF_SET_W;
  localparam int WAYS = PD_SF_WAYS;
  localparam int WAY_W = PD_SF_WAY_W;
  localparam int TAG_W = PD_SF_TAG_W;
  localparam int WAY_BITS = PD_SF_WAY_BITS;
  localparam int ROW_W = PD_SF_ROW_W;
  localparam int SLOTS = PD_SF_PARK_DEPTH;
  localparam int SLOT_W = PD_SF_PARK_W;
  localparam int PARK_W = PD_LD_W + PD_HAZ_W + 1;
  localparam int INQ = 8;
  localparam int LOP_W = 3;

  input logic clk;
  input logic rst_n;
  input logic haz_iss_vld;
  input logic sf_stop;
  input logic [3:0] inq_count;
  input logic [2:0] inq_wr_ptr;
  input logic [2:0] inq_rd_ptr;
  input logic [SLOTS-1:0] slot_wait;
  input logic [SLOTS-1:0] slot_full;
  input logic [SLOTS-1:0] slot_ready;
  input logic [SLOTS-1:0] slot_fly;
  input logic [SLOTS-1:0] slot_decided;
  input logic pick_vld_s1;
  input logic [SLOT_W-1:0] pick_slot_s1;
  input logic pick_decided_s1;
  input logic reinj_vld;
  input logic [SLOT_W-1:0] pick_slot_s2;
  input logic reinj_decided;
  input logic [PARK_W-1:0] park_mem[SLOTS];
  input logic [PARK_W-1:0] park_rd_q;
  input logic [PARK_W-1:0] park_rdata;
  input logic sweep_q;
  input logic [SET_W-1:0] sweep_set_q;
  input logic f1r_vld_q;
  input logic next_read_q;
  input logic f1_vld;
  input logic [SET_W-1:0] f1_set;
  input logic req_vld_s2;
  input logic out_vld_q;
  input logic [PD_LD_W-1:0] desc_s2;
  input logic [PD_CLINE_W-1:0] line_s2;
  input logic [SET_W-1:0] set_s2;
  input logic rd_s2;
  input logic wr_s2;
  input logic [H-1:0] host_s2;
  input logic [H-1:0] owner_s2;
  input logic [H-1:0] install_s2;
  input logic owner_snoop_s2;
  input logic same_set_s2;
  input logic [ROW_W-1:0] row_s2;
  input logic [ROW_W-1:0] filter_mem[SETS];
  input logic [ROW_W-1:0] filter_rd_q;
  input logic wr1_vld_q;
  input logic [SET_W-1:0] wr1_set_q;
  input logic [ROW_W-1:0] wr1_row_q;
  input logic alloc_vld_q;
  input logic [ID_W-1:0] alloc_id_q;
  input logic [PD_CLINE_W-1:0] alloc_line_q;
  input logic [WAY_W-1:0] alloc_way_q;
  input logic alloc_wr_q;
  input logic rel_vld_q;
  input logic [ID_W-1:0] rel_id_q;
  input logic walk_act_q;
  input logic walk_fly_q;
  input logic walk_f1_q;
  input logic walk_s2;
  input logic [SET_W-1:0] walk_set_q;
  input logic walk_done;
  input logic ctl_walk_act;
  input logic ctl_walk_go;
  input logic ctl_lane_done;
  input logic [E-1:0] trk_alloc;
  input logic [E-1:0] trk_lane;
  input logic [E-1:0] trk_wr;
  input logic [PD_CLINE_W-1:0] trk_line[E];
  input logic [SET_W-1:0] trk_set[E];
  input logic [WAY_W-1:0] trk_way[E];
  input logic [1:0] trk_st[H*E];
  input logic [H*E-1:0] trk_xlt;
  input logic [E-1:0] trk_done;
  input logic [E-1:0] trk_rel_onehot;
  input logic [C-1:0] trk_rel_vld;
  input logic [C*ID_W-1:0] trk_rel_id;
  input logic trk_hit_q;
  input logic [ID_W-1:0] trk_hit_id_q;
  input logic [WAYS-1:0] trk_way_pend_q;

  function automatic logic [SET_W-1:0] set_of(input logic [PD_CLINE_W-1:0] line);
    return line[SET_W-1:0] ^ line[2*SET_W-1:SET_W] ^ line[3*SET_W-1:2*SET_W] ^
        {{(SET_W - 1) {1'b0}}, line[PD_CLINE_W-1]};
  endfunction

  // entries of this lane, leaving out the one it took last cycle
  function automatic logic mine(input int e);
    return trk_alloc[e] && (trk_lane[e] == LANE[0]) &&
        !(alloc_vld_q && alloc_id_q == ID_W'(e));
  endfunction

  // issues after sf_stop rose
  logic [2:0] stop_issues_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) stop_issues_q <= '0;
    else if (!sf_stop) stop_issues_q <= '0;
    else if (haz_iss_vld) stop_issues_q <= stop_issues_q + 3'd1;
  end

  // input queue
  a_fv_inv_inq :
  assert property (@(posedge clk) disable iff (!rst_n)
      inq_count <= 4'(INQ) && (inq_wr_ptr - inq_rd_ptr) == inq_count[2:0] &&
      (sf_stop ? inq_count <= 4'd5 + 4'(stop_issues_q) : inq_count <= 4'd4))
  else $error("pd_sf lane %0d: input queue count %0d inconsistent", LANE, inq_count);

  // park slots and their picks in flight
  logic slot_states_ok;

  always_comb begin
    slot_states_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      if ($countones({slot_wait[i], slot_full[i], slot_ready[i], slot_fly[i]}) > 1) begin
        slot_states_ok = 1'b0;
      end
    end
  end

  a_fv_inv_slot_state :
  assert property (@(posedge clk) disable iff (!rst_n) slot_states_ok)
  else $error("pd_sf lane %0d: a park slot in two states", LANE);

  a_fv_inv_fly :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones(slot_fly) == int'(pick_vld_s1) + int'(reinj_vld) &&
      (!pick_vld_s1 || (slot_fly[pick_slot_s1] && park_rd_q == park_mem[pick_slot_s1] &&
                        pick_decided_s1 == slot_decided[pick_slot_s1])) &&
      (!reinj_vld || (slot_fly[pick_slot_s2] && park_rdata == park_mem[pick_slot_s2] &&
                      reinj_decided == slot_decided[pick_slot_s2])) &&
      !(pick_vld_s1 && reinj_vld && pick_slot_s1 == pick_slot_s2))
  else $error("pd_sf lane %0d: park slots in flight do not match the picks", LANE);

  // filter read port, f1 read data and f2 row
  a_fv_inv_read_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      $countones({f1r_vld_q, next_read_q, walk_f1_q}) <= 1 && !(req_vld_s2 && walk_s2))
  else $error("pd_sf lane %0d: two reads of the filter in one stage", LANE);

  a_fv_inv_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!wr1_vld_q || wr1_row_q == filter_mem[wr1_set_q]) &&
      (!(f1_vld || walk_f1_q) || filter_rd_q == filter_mem[f1_set] ||
       (wr1_vld_q && wr1_set_q == f1_set)) &&
      (!(req_vld_s2 || walk_s2) || row_s2 == filter_mem[set_s2]))
  else $error("pd_sf lane %0d: filter row in flight differs from the RAM", LANE);

  a_fv_inv_same_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_vld_s2 || walk_s2) |->
      (!wr1_vld_q || same_set_s2 == (wr1_set_q == set_s2)) &&
      (!alloc_vld_q || same_set_s2 == (trk_set[alloc_id_q] == set_s2)))
  else $error("pd_sf lane %0d: same-set flag of f2 wrong", LANE);

  // f2 decode
  wire [PD_SRC_W-1:0] s2_src = desc_s2[PD_LD_SRC_LSB+:PD_SRC_W];
  wire [LOP_W-1:0] s2_op = desc_s2[PD_LD_OP_LSB+:LOP_W];
  wire [PD_HOST_W-1:0] s2_owner = desc_s2[PD_LD_OWNER_LSB+:PD_HOST_W];
  wire s2_host_req = s2_src < PD_SRC_BG;

  a_fv_inv_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_vld_s2 |->
      line_s2 == desc_s2[PD_LD_CLINE_LSB+:PD_CLINE_W] && set_s2 == set_of(line_s2) &&
      rd_s2 == (s2_host_req && s2_op == PD_LOP_RD) &&
      wr_s2 == (s2_host_req && (s2_op == PD_LOP_WR || s2_op == PD_LOP_PWR)) &&
      host_s2 == (s2_host_req ? H'(1) << s2_src[PD_HOST_W-1:0] : H'(0)) &&
      owner_s2 == H'(1) << s2_owner &&
      install_s2 == (host_s2 | (desc_s2[PD_LD_OMH] ? owner_s2 : H'(0))) &&
      (!owner_snoop_s2 || (wr_s2 && desc_s2[PD_LD_OMH] && s2_owner != s2_src[PD_HOST_W-1:0])))
  else $error("pd_sf lane %0d: f2 fields do not match the descriptor", LANE);

  // tracker compare given to f2
  logic [E-1:0] hit_of;
  logic [WAYS-1:0] pend_of;

  always_comb begin
    pend_of = '0;
    for (int e = 0; e < E; e++) begin
      hit_of[e] = mine(e) && (trk_line[e] == line_s2);
      if (mine(e) && trk_wr[e] && (trk_set[e] == set_s2)) pend_of[trk_way[e]] = 1'b1;
    end
  end

  a_fv_inv_compare :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_vld_s2 |-> trk_hit_q == (hit_of != '0) && (!trk_hit_q || hit_of[trk_hit_id_q]) &&
      $countones(hit_of) <= 1)
  else $error("pd_sf lane %0d: tracker compare of f2 wrong", LANE);

  a_fv_inv_way_pend :
  assert property (@(posedge clk) disable iff (!rst_n)
      (req_vld_s2 || walk_s2) |-> trk_way_pend_q == pend_of)
  else $error("pd_sf lane %0d: pending ways of f2 wrong", LANE);

  // last cycle's allocation and releases
  a_fv_inv_alloc_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_vld_q |-> trk_alloc[alloc_id_q] && trk_lane[alloc_id_q] == LANE[0] &&
      trk_line[alloc_id_q] == alloc_line_q && trk_way[alloc_id_q] == alloc_way_q &&
      trk_wr[alloc_id_q] == alloc_wr_q)
  else $error("pd_sf lane %0d: entry %0d taken last cycle does not hold it", LANE, alloc_id_q);

  logic [E-1:0] rel_expect;

  always_comb begin
    rel_expect = '0;
    for (int c = 0; c < C; c++) begin
      if (trk_rel_vld[c]) rel_expect[trk_rel_id[c*ID_W+:ID_W]] = 1'b1;
    end
  end

  a_fv_inv_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rel_vld_q || !trk_alloc[rel_id_q]) && trk_rel_onehot == rel_expect &&
      (!trk_rel_vld[LANE] || trk_lane[trk_rel_id[LANE*ID_W+:ID_W]] == LANE[0]))
  else $error("pd_sf lane %0d: releases inconsistent", LANE);

  // tracker entries
  logic entries_ok;

  always_comb begin
    entries_ok = 1'b1;
    for (int e = 0; e < E; e++) begin
      logic nonidle;
      logic xlt;
      nonidle = 1'b0;
      xlt = 1'b0;
      for (int h = 0; h < H; h++) begin
        nonidle = nonidle || (trk_st[h*E+e] != 2'd0);
        xlt = xlt || trk_xlt[h*E+e];
      end
      if ((nonidle || xlt) && !(trk_alloc[e] && !trk_done[e])) entries_ok = 1'b0;
      if ((trk_done[e] || trk_rel_onehot[e]) && !(trk_alloc[e] && !nonidle && !xlt)) begin
        entries_ok = 1'b0;
      end
      if (trk_alloc[e] && trk_lane[e] == LANE[0] && trk_set[e] != set_of(trk_line[e])) begin
        entries_ok = 1'b0;
      end
    end
  end

  a_fv_inv_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok)
  else $error("pd_sf lane %0d: tracker entry state inconsistent", LANE);

  // the filter holds a line in one way at most, never while an eviction or sweep entry holds
  // it, and in the way of its write entry
  logic rows_unique;
  logic entries_in_filter_ok;

  always_comb begin
    logic [ROW_W-1:0] row;
    rows_unique = 1'b1;
    row = filter_mem[wr1_set_q];
    if (wr1_vld_q && !sweep_q) begin
      for (int i = 0; i < WAYS; i++) begin
        for (int j = i + 1; j < WAYS; j++) begin
          if (row[i*WAY_BITS+TAG_W+:H] != '0 && row[j*WAY_BITS+TAG_W+:H] != '0 &&
              row[i*WAY_BITS+:TAG_W] == row[j*WAY_BITS+:TAG_W]) begin
            rows_unique = 1'b0;
          end
        end
      end
    end
  end

  always_comb begin
    entries_in_filter_ok = 1'b1;
    for (int e = 0; e < E; e++) begin
      logic [ROW_W-1:0] row;
      logic [TAG_W-1:0] tag;
      logic [WAYS-1:0] ways;
      row = filter_mem[set_of(trk_line[e])];
      tag = trk_line[e][PD_CLINE_W-1:SET_W];
      for (int w = 0; w < WAYS; w++) begin
        ways[w] = row[w*WAY_BITS+TAG_W+:H] != '0 && row[w*WAY_BITS+:TAG_W] == tag;
      end
      if (!sweep_q && trk_alloc[e] && trk_lane[e] == LANE[0]) begin
        if (!trk_wr[e] && ways != '0) entries_in_filter_ok = 1'b0;
        if (trk_wr[e] && !trk_rel_onehot[e] && ways != '0 && !ways[trk_way[e]]) begin
          entries_in_filter_ok = 1'b0;
        end
      end
    end
  end

  a_fv_inv_filter :
  assert property (@(posedge clk) disable iff (!rst_n) rows_unique && entries_in_filter_ok)
  else $error("pd_sf lane %0d: filter rows disagree with the tracker", LANE);

  // walk steps
  a_fv_inv_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_fly_q == (walk_f1_q || walk_s2) && !(walk_f1_q && walk_s2) &&
      (!(walk_f1_q || walk_s2) || walk_act_q) &&
      (!walk_act_q || (ctl_walk_act && !ctl_lane_done)) &&
      (!walk_done || (!walk_act_q && ctl_walk_act && !ctl_lane_done && !ctl_walk_go)) &&
      (!(!ctl_walk_act || ctl_walk_go) || !ctl_lane_done) &&
      (!ctl_lane_done || (!walk_act_q && !walk_done)) &&
      (!walk_s2 || set_s2 == walk_set_q))
  else $error("pd_sf lane %0d: walk step state inconsistent", LANE);

  // the clear after reset
  logic swept_zero;

  always_comb begin
    swept_zero = 1'b1;
    if (sweep_q) begin
      for (int s = 0; s < SETS; s++) begin
        if (SET_W'(s) < sweep_set_q && filter_mem[s] != '0) swept_zero = 1'b0;
      end
    end
  end

  a_fv_inv_sweep :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_q |-> swept_zero && slot_wait == '0 && slot_full == '0 && slot_ready == '0 &&
      slot_fly == '0 && !f1r_vld_q && !next_read_q && !req_vld_s2 && !out_vld_q &&
      !walk_fly_q && !wr1_vld_q && !pick_vld_s1 && !reinj_vld)
  else $error("pd_sf lane %0d: request in the lane during the clear", LANE);

endmodule

bind pd_sf pd_sf_inv_fv_sva #(
    .LANE(0)
) u_pd_sf_inv_fv_sva_0 (
    .clk            (clk),
    .rst_n          (rst_n),
    .haz_iss_vld    (haz_iss_vld[0]),
    .sf_stop        (sf_stop[0]),
    .inq_count      (g_lane[0].u_lane.u_inq.count),
    .inq_wr_ptr     (g_lane[0].u_lane.u_inq.wr_ptr_q),
    .inq_rd_ptr     (g_lane[0].u_lane.u_inq.rd_ptr_q),
    .slot_wait      (g_lane[0].u_lane.u_park.slot_wait_q),
    .slot_full      (g_lane[0].u_lane.u_park.slot_full_q),
    .slot_ready     (g_lane[0].u_lane.u_park.slot_ready_q),
    .slot_fly       (g_lane[0].u_lane.u_park.slot_fly_q),
    .slot_decided   (g_lane[0].u_lane.u_park.slot_decided_q),
    .pick_vld_s1    (g_lane[0].u_lane.u_park.pick_vld_s1),
    .pick_slot_s1   (g_lane[0].u_lane.u_park.pick_slot_s1),
    .pick_decided_s1(g_lane[0].u_lane.u_park.pick_decided_s1),
    .reinj_vld      (g_lane[0].u_lane.u_park.reinj_vld),
    .pick_slot_s2   (g_lane[0].u_lane.u_park.pick_slot_s2),
    .reinj_decided  (g_lane[0].u_lane.u_park.reinj_decided),
    .park_mem       (g_lane[0].u_lane.u_park.u_entry.g_flop.mem_q),
    .park_rd_q      (g_lane[0].u_lane.u_park.u_entry.g_flop.mem_rd_q),
    .park_rdata     (g_lane[0].u_lane.u_park.u_entry.rdata),
    .sweep_q        (g_lane[0].u_lane.sweep_q),
    .sweep_set_q    (g_lane[0].u_lane.sweep_set_q),
    .f1r_vld_q      (g_lane[0].u_lane.f1r_vld_q),
    .next_read_q    (g_lane[0].u_lane.next_read_q),
    .f1_vld         (g_lane[0].u_lane.f1_vld),
    .f1_set         (g_lane[0].u_lane.f1_set),
    .req_vld_s2     (g_lane[0].u_lane.req_vld_s2),
    .out_vld_q      (g_lane[0].u_lane.out_vld_q),
    .desc_s2        (g_lane[0].u_lane.desc_s2),
    .line_s2        (g_lane[0].u_lane.line_s2),
    .set_s2         (g_lane[0].u_lane.set_s2),
    .rd_s2          (g_lane[0].u_lane.rd_s2),
    .wr_s2          (g_lane[0].u_lane.wr_s2),
    .host_s2        (g_lane[0].u_lane.host_s2),
    .owner_s2       (g_lane[0].u_lane.owner_s2),
    .install_s2     (g_lane[0].u_lane.install_s2),
    .owner_snoop_s2 (g_lane[0].u_lane.owner_snoop_s2),
    .same_set_s2    (g_lane[0].u_lane.same_set_s2),
    .row_s2         (g_lane[0].u_lane.row_s2),
    .filter_mem     (g_lane[0].u_lane.u_filter.g_flop.mem_q),
    .filter_rd_q    (g_lane[0].u_lane.u_filter.g_flop.mem_rd_q),
    .wr1_vld_q      (g_lane[0].u_lane.wr1_vld_q),
    .wr1_set_q      (g_lane[0].u_lane.wr1_set_q),
    .wr1_row_q      (g_lane[0].u_lane.wr1_row_q),
    .alloc_vld_q    (g_lane[0].u_lane.alloc_vld_q),
    .alloc_id_q     (g_lane[0].u_lane.alloc_id_q),
    .alloc_line_q   (g_lane[0].u_lane.alloc_line_q),
    .alloc_way_q    (g_lane[0].u_lane.alloc_way_q),
    .alloc_wr_q     (g_lane[0].u_lane.alloc_wr_q),
    .rel_vld_q      (g_lane[0].u_lane.rel_vld_q),
    .rel_id_q       (g_lane[0].u_lane.rel_id_q),
    .walk_act_q     (g_lane[0].u_lane.walk_act_q),
    .walk_fly_q     (g_lane[0].u_lane.walk_fly_q),
    .walk_f1_q      (g_lane[0].u_lane.walk_f1_q),
    .walk_s2        (g_lane[0].u_lane.walk_s2),
    .walk_set_q     (g_lane[0].u_lane.walk_set_q),
    .walk_done      (g_lane[0].u_lane.walk_done),
    .ctl_walk_act   (u_walk.walk_act_q),
    .ctl_walk_go    (u_walk.walk_go),
    .ctl_lane_done  (u_walk.lane_done_q[0]),
    .trk_alloc      (u_trk.alloc_q),
    .trk_lane       (u_trk.lane_q),
    .trk_wr         (u_trk.wr_q),
    .trk_line       (u_trk.line_q),
    .trk_set        (u_trk.set_q),
    .trk_way        (u_trk.way_q),
    .trk_st         (u_trk.st_q),
    .trk_xlt        (u_trk.xlt_q),
    .trk_done       (u_trk.done_q),
    .trk_rel_onehot (u_trk.rel_onehot_q),
    .trk_rel_vld    (u_trk.rel_vld_q),
    .trk_rel_id     (u_trk.rel_id_q),
    .trk_hit_q      (u_trk.g_lane[0].hit_q),
    .trk_hit_id_q   (u_trk.g_lane[0].hit_id_q),
    .trk_way_pend_q (u_trk.g_lane[0].way_pend_q)
);

bind pd_sf pd_sf_inv_fv_sva #(
    .LANE(1)
) u_pd_sf_inv_fv_sva_1 (
    .clk            (clk),
    .rst_n          (rst_n),
    .haz_iss_vld    (haz_iss_vld[1]),
    .sf_stop        (sf_stop[1]),
    .inq_count      (g_lane[1].u_lane.u_inq.count),
    .inq_wr_ptr     (g_lane[1].u_lane.u_inq.wr_ptr_q),
    .inq_rd_ptr     (g_lane[1].u_lane.u_inq.rd_ptr_q),
    .slot_wait      (g_lane[1].u_lane.u_park.slot_wait_q),
    .slot_full      (g_lane[1].u_lane.u_park.slot_full_q),
    .slot_ready     (g_lane[1].u_lane.u_park.slot_ready_q),
    .slot_fly       (g_lane[1].u_lane.u_park.slot_fly_q),
    .slot_decided   (g_lane[1].u_lane.u_park.slot_decided_q),
    .pick_vld_s1    (g_lane[1].u_lane.u_park.pick_vld_s1),
    .pick_slot_s1   (g_lane[1].u_lane.u_park.pick_slot_s1),
    .pick_decided_s1(g_lane[1].u_lane.u_park.pick_decided_s1),
    .reinj_vld      (g_lane[1].u_lane.u_park.reinj_vld),
    .pick_slot_s2   (g_lane[1].u_lane.u_park.pick_slot_s2),
    .reinj_decided  (g_lane[1].u_lane.u_park.reinj_decided),
    .park_mem       (g_lane[1].u_lane.u_park.u_entry.g_flop.mem_q),
    .park_rd_q      (g_lane[1].u_lane.u_park.u_entry.g_flop.mem_rd_q),
    .park_rdata     (g_lane[1].u_lane.u_park.u_entry.rdata),
    .sweep_q        (g_lane[1].u_lane.sweep_q),
    .sweep_set_q    (g_lane[1].u_lane.sweep_set_q),
    .f1r_vld_q      (g_lane[1].u_lane.f1r_vld_q),
    .next_read_q    (g_lane[1].u_lane.next_read_q),
    .f1_vld         (g_lane[1].u_lane.f1_vld),
    .f1_set         (g_lane[1].u_lane.f1_set),
    .req_vld_s2     (g_lane[1].u_lane.req_vld_s2),
    .out_vld_q      (g_lane[1].u_lane.out_vld_q),
    .desc_s2        (g_lane[1].u_lane.desc_s2),
    .line_s2        (g_lane[1].u_lane.line_s2),
    .set_s2         (g_lane[1].u_lane.set_s2),
    .rd_s2          (g_lane[1].u_lane.rd_s2),
    .wr_s2          (g_lane[1].u_lane.wr_s2),
    .host_s2        (g_lane[1].u_lane.host_s2),
    .owner_s2       (g_lane[1].u_lane.owner_s2),
    .install_s2     (g_lane[1].u_lane.install_s2),
    .owner_snoop_s2 (g_lane[1].u_lane.owner_snoop_s2),
    .same_set_s2    (g_lane[1].u_lane.same_set_s2),
    .row_s2         (g_lane[1].u_lane.row_s2),
    .filter_mem     (g_lane[1].u_lane.u_filter.g_flop.mem_q),
    .filter_rd_q    (g_lane[1].u_lane.u_filter.g_flop.mem_rd_q),
    .wr1_vld_q      (g_lane[1].u_lane.wr1_vld_q),
    .wr1_set_q      (g_lane[1].u_lane.wr1_set_q),
    .wr1_row_q      (g_lane[1].u_lane.wr1_row_q),
    .alloc_vld_q    (g_lane[1].u_lane.alloc_vld_q),
    .alloc_id_q     (g_lane[1].u_lane.alloc_id_q),
    .alloc_line_q   (g_lane[1].u_lane.alloc_line_q),
    .alloc_way_q    (g_lane[1].u_lane.alloc_way_q),
    .alloc_wr_q     (g_lane[1].u_lane.alloc_wr_q),
    .rel_vld_q      (g_lane[1].u_lane.rel_vld_q),
    .rel_id_q       (g_lane[1].u_lane.rel_id_q),
    .walk_act_q     (g_lane[1].u_lane.walk_act_q),
    .walk_fly_q     (g_lane[1].u_lane.walk_fly_q),
    .walk_f1_q      (g_lane[1].u_lane.walk_f1_q),
    .walk_s2        (g_lane[1].u_lane.walk_s2),
    .walk_set_q     (g_lane[1].u_lane.walk_set_q),
    .walk_done      (g_lane[1].u_lane.walk_done),
    .ctl_walk_act   (u_walk.walk_act_q),
    .ctl_walk_go    (u_walk.walk_go),
    .ctl_lane_done  (u_walk.lane_done_q[1]),
    .trk_alloc      (u_trk.alloc_q),
    .trk_lane       (u_trk.lane_q),
    .trk_wr         (u_trk.wr_q),
    .trk_line       (u_trk.line_q),
    .trk_set        (u_trk.set_q),
    .trk_way        (u_trk.way_q),
    .trk_st         (u_trk.st_q),
    .trk_xlt        (u_trk.xlt_q),
    .trk_done       (u_trk.done_q),
    .trk_rel_onehot (u_trk.rel_onehot_q),
    .trk_rel_vld    (u_trk.rel_vld_q),
    .trk_rel_id     (u_trk.rel_id_q),
    .trk_hit_q      (u_trk.g_lane[1].hit_q),
    .trk_hit_id_q   (u_trk.g_lane[1].hit_id_q),
    .trk_way_pend_q (u_trk.g_lane[1].way_pend_q)
);
