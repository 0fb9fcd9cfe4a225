module pd_sf_lane_sva (
    clk,
    rst_n,
    haz_nxt_vld,
    haz_nxt_shared,
    haz_nxt_line,
    haz_iss_vld,
    haz_iss_desc,
    haz_iss_hidx,
    sf_stop,
    sf_iss_vld,
    sf_iss_desc,
    sf_iss_hidx,
    mem_stop,
    sf_pass_vld,
    sf_pass_src,
    trk_free_ok,
    lane_alloc_vld,
    lane_alloc_mask,
    sweep_q,
    inq_push,
    inq_pop,
    inq_full,
    inq_empty,
    inq_count,
    f1r_vld_q,
    arr_filter,
    req_vld_s2,
    desc_s2,
    row_s2,
    row_we,
    row_wdata,
    out_vld_q,
    park_vld,
    reinj_vld,
    reinj_retry
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int WAYS = PD_SF_WAYS;
  localparam int WAY_BITS = PD_SF_WAY_BITS;
  localparam int TAG_W = PD_SF_TAG_W;
  localparam int H = PD_HOSTS;

  input logic clk;
  input logic rst_n;
  input logic haz_nxt_vld;
  input logic haz_nxt_shared;
  input logic [PD_CLINE_W-1:0] haz_nxt_line;
  input logic haz_iss_vld;
  input logic [PD_LD_W-1:0] haz_iss_desc;
  input logic [PD_HAZ_W-1:0] haz_iss_hidx;
  input logic sf_stop;
  input logic sf_iss_vld;
  input logic [PD_LD_W-1:0] sf_iss_desc;
  input logic [PD_HAZ_W-1:0] sf_iss_hidx;
  input logic mem_stop;
  input logic sf_pass_vld;
  input logic [PD_SRC_W-1:0] sf_pass_src;
  input logic trk_free_ok;
  input logic lane_alloc_vld;
  input logic [H-1:0] lane_alloc_mask;
  input logic sweep_q;
  input logic inq_push;
  input logic inq_pop;
  input logic inq_full;
  input logic inq_empty;
  input logic [3:0] inq_count;
  input logic f1r_vld_q;
  input logic arr_filter;
  input logic req_vld_s2;
  input logic [PD_LD_W-1:0] desc_s2;
  input logic [PD_SF_ROW_W-1:0] row_s2;
  input logic row_we;
  input logic [PD_SF_ROW_W-1:0] row_wdata;
  input logic out_vld_q;
  input logic park_vld;
  input logic reinj_vld;
  input logic reinj_retry;

  int                       arrivals_since_stop;
  int                       lane_count;
  int                       park_count;
  logic [(1<<PD_RID_W)-1:0] in_lane;
  logic [(1<<PD_HAZ_W)-1:0] entry_in_lane;
  logic [     PD_RID_W-1:0] arr_rid;
  logic [     PD_RID_W-1:0] iss_rid;
  logic                     dup_ways_s2;
  logic                     dup_ways_wr;
  logic                     pres_illegal;
  logic [            H-1:0] requester;
  logic [            H-1:0] owner;

  assign arr_rid = haz_iss_desc[PD_LD_RID_LSB+:PD_RID_W];
  assign iss_rid = sf_iss_desc[PD_LD_RID_LSB+:PD_RID_W];

  logic arr_host;
  logic iss_host;
  assign arr_host = haz_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W] != PD_SRC_BG;
  assign iss_host = sf_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W] != PD_SRC_BG;

  // occupancy and request identity
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrivals_since_stop <= 0;
      lane_count <= 0;
      park_count <= 0;
      in_lane <= '0;
      entry_in_lane <= '0;
    end else begin
      arrivals_since_stop <= !sf_stop ? 0 : arrivals_since_stop + int'(haz_iss_vld);
      lane_count <= lane_count + int'(haz_iss_vld) - int'(sf_iss_vld);
      park_count <= park_count + int'(park_vld) - int'(reinj_vld && !reinj_retry);
      if (haz_iss_vld && arr_host) in_lane[arr_rid] <= 1'b1;
      if (sf_iss_vld && iss_host) in_lane[iss_rid] <= 1'b0;
      if (haz_iss_vld) entry_in_lane[haz_iss_hidx] <= 1'b1;
      if (sf_iss_vld) entry_in_lane[sf_iss_hidx] <= 1'b0;
    end
  end

  a_arrival_slack :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_stop && haz_iss_vld |-> arrivals_since_stop < PD_STOP_SLACK - 1)
  else $error("pd_sf_lane: more than three arrivals after sf_stop");

  a_candidate_announced :
  assert property (@(posedge clk) disable iff (!rst_n) haz_iss_vld |-> $past(
      haz_nxt_vld
  ) && $past(
      haz_nxt_line
  ) == haz_iss_desc[PD_LD_CLINE_LSB+:PD_CLINE_W] && $past(
      haz_nxt_shared
  ) == haz_iss_desc[PD_LD_SHARED])
  else $error("pd_sf_lane: arrival not announced on haz_nxt the cycle before");

  // background request IDs are not unique, so only host requests are followed by ID
  a_accept_once :
  assert property (@(posedge clk) disable iff (!rst_n) haz_iss_vld && arr_host |-> !in_lane[arr_rid])
  else $error("pd_sf_lane: request %0h accepted while still in the lane", arr_rid);

  // pd_haz hands an entry on only after its holder retires from memory, so
  // two requests of one entry never meet in the lane
  a_entry_once :
  assert property (@(posedge clk) disable iff (!rst_n) haz_iss_vld |-> !entry_in_lane[haz_iss_hidx])
  else $error("pd_sf_lane: hazard entry %0d arrived while its holder is in the lane", haz_iss_hidx);

  a_issue_entry_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_iss_vld |-> entry_in_lane[sf_iss_hidx] || (haz_iss_vld && haz_iss_hidx == sf_iss_hidx))
  else $error("pd_sf_lane: issue of hazard entry %0d that is not in the lane", sf_iss_hidx);

  a_issue_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_iss_vld && iss_host |-> in_lane[iss_rid] || (haz_iss_vld && arr_rid == iss_rid))
  else $error("pd_sf_lane: request %0h issued without being accepted", iss_rid);

  // every request in the lane is in exactly one place
  a_conservation :
  assert property (@(posedge clk) disable iff (!rst_n)
      lane_count == int'(inq_count) + int'(f1r_vld_q) + int'(req_vld_s2) + int'(out_vld_q) +
      park_count)
  else
    $error(
        "pd_sf_lane: %0d requests in the lane, %0d found",
        lane_count,
        int'(inq_count) + int'(f1r_vld_q) + int'(req_vld_s2) + int'(out_vld_q) + park_count
    );

  a_park_bound :
  assert property (@(posedge clk) disable iff (!rst_n) park_count <= PD_SF_PARK_DEPTH)
  else $error("pd_sf_lane: %0d requests parked", park_count);

  // issue port
  a_issue_not_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) sf_iss_vld |-> !mem_stop)
  else $error("pd_sf_lane: issue while mem_stop");

  // a scrub write-back holds no park reservation, so it passes unmarked
  a_pass_marks_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_iss_vld && (sf_iss_desc[PD_LD_OP_LSB+:3] != PD_LOP_SCRUB_WB) |=> sf_pass_vld &&
      sf_pass_src == $past(
      sf_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W]
  ))
  else $error("pd_sf_lane: pass does not mark the issue");

  a_pass_not_writeback :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_iss_vld && (sf_iss_desc[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_WB) |=> !sf_pass_vld)
  else $error("pd_sf_lane: a scrub write-back released a park reservation");

  a_pass_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) sf_pass_vld |-> $past(
      sf_iss_vld
  ) && $past(
      rst_n
  ))
  else $error("pd_sf_lane: pass without an issue");

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) sf_iss_vld |-> !$isunknown(sf_iss_desc))
  else $error("pd_sf_lane: unknown issue");

  // input queue
  a_inq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) inq_push && inq_full |-> inq_pop)
  else $error("pd_sf_lane: input queue overflow");

  a_inq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) inq_pop |-> !inq_empty)
  else $error("pd_sf_lane: input queue underflow");

  // one filter read feeds f1
  a_one_f1 :
  assert property (@(posedge clk) disable iff (!rst_n) !(f1r_vld_q && arr_filter))
  else $error("pd_sf_lane: two requests in f1");

  a_sweep_alone :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_q |-> !row_we && !req_vld_s2)
  else $error("pd_sf_lane: filter decision during the sweep");

  // R1: no two valid ways of a set hold one line
  function automatic logic dup_ways(logic [PD_SF_ROW_W-1:0] row);
    dup_ways = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      for (int v = w + 1; v < WAYS; v++) begin
        if (row[w*WAY_BITS+TAG_W+:H] != 0 && row[v*WAY_BITS+TAG_W+:H] != 0 &&
            row[w*WAY_BITS+:TAG_W] == row[v*WAY_BITS+:TAG_W])
          dup_ways = 1'b1;
      end
    end
  endfunction

  assign dup_ways_s2 = dup_ways(row_s2);
  assign dup_ways_wr = dup_ways(row_wdata);

  a_row_unique :
  assert property (@(posedge clk) disable iff (!rst_n) req_vld_s2 |-> !dup_ways_s2)
  else $error("pd_sf_lane: one line in two ways of the f2 row");

  a_write_unique :
  assert property (@(posedge clk) disable iff (!rst_n) row_we |-> !dup_ways_wr)
  else $error("pd_sf_lane: row write puts one line in two ways");

  // presence is gained only by the requester, or the owner on an install
  // with owner-may-hold
  assign requester = (desc_s2[PD_LD_SRC_LSB+:PD_SRC_W] < PD_SRC_BG) ?
      (H'(1) << desc_s2[PD_LD_SRC_LSB+:PD_HOST_W]) : '0;
  assign owner = H'(1) << desc_s2[PD_LD_OWNER_LSB+:PD_HOST_W];

  always_comb begin
    pres_illegal = 1'b0;
    for (int w = 0; w < WAYS; w++) begin
      logic [H-1:0] old_pres;
      logic [H-1:0] new_pres;
      logic         replaced;
      old_pres = row_s2[w*WAY_BITS+TAG_W+:H];
      new_pres = row_wdata[w*WAY_BITS+TAG_W+:H];
      replaced = (old_pres == 0) || (row_s2[w*WAY_BITS+:TAG_W] != row_wdata[w*WAY_BITS+:TAG_W]);
      if (replaced && new_pres != 0) begin
        if ((new_pres & ~(requester | (desc_s2[PD_LD_OMH] ? owner : '0))) != 0 ||
            (new_pres & requester) == 0)
          pres_illegal = 1'b1;
      end else if (!replaced && (new_pres & ~old_pres & ~requester) != 0) begin
        pres_illegal = 1'b1;
      end
    end
  end

  a_presence_legal :
  assert property (@(posedge clk) disable iff (!rst_n) row_we |-> !pres_illegal)
  else $error("pd_sf_lane: presence set for a host without a request");

  // allocation
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) lane_alloc_vld |-> trk_free_ok)
  else $error("pd_sf_lane: allocation without a free tracker entry");

  a_alloc_mask :
  assert property (@(posedge clk) disable iff (!rst_n) lane_alloc_vld |-> lane_alloc_mask != 0)
  else $error("pd_sf_lane: allocation with nothing to snoop");

endmodule

module pd_sf_lane_park_sva (
    clk,
    rst_n,
    park_vld,
    slot_free,
    slot_wait_q,
    slot_full_q,
    slot_ready_q,
    slot_fly_q,
    pick_vld,
    pick_onehot,
    reinj_vld,
    reinj_retry,
    reinj_decided
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic park_vld;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_free;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_wait_q;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_full_q;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_ready_q;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_fly_q;
  input logic pick_vld;
  input logic [PD_SF_PARK_DEPTH-1:0] pick_onehot;
  input logic reinj_vld;
  input logic reinj_retry;
  input logic reinj_decided;

  int occupied;
  int parked;

  always_comb begin
    occupied = 0;
    for (int i = 0; i < PD_SF_PARK_DEPTH; i++) begin
      occupied += int'(!slot_free[i]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      parked <= 0;
    end else begin
      parked <= parked + int'(park_vld) - int'(reinj_vld && !reinj_retry);
    end
  end

  // the park buffer never overflows
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_vld |-> slot_free != '0)
  else $error("pd_sf_lane: park buffer overflow");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupied == parked)
  else $error("pd_sf_lane: %0d slots occupied, %0d parked", occupied, parked);

  a_slot_one_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_wait_q & slot_full_q) == '0 && ((slot_wait_q | slot_full_q) & slot_ready_q) == '0 &&
      ((slot_wait_q | slot_full_q | slot_ready_q) & slot_fly_q) == '0)
  else $error("pd_sf_lane: park slot in two states");

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pick_vld |-> $onehot(
      pick_onehot
  ) && (pick_onehot & slot_ready_q) != '0)
  else $error("pd_sf_lane: pick of a slot that is not ready");

  a_reinj_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n) reinj_vld |-> $past(pick_vld, 2))
  else $error("pd_sf_lane: re-injection without a pick");

  a_retry_decided :
  assert property (@(posedge clk) disable iff (!rst_n) reinj_retry |-> reinj_vld && reinj_decided)
  else $error("pd_sf_lane: retry of a request that was not decided");

endmodule

bind pd_sf_lane pd_sf_lane_sva u_pd_sf_lane_sva (.*);
bind pd_sf_lane_park pd_sf_lane_park_sva u_pd_sf_lane_park_sva (.*);
