module pd_haz_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        qos_gnt_vld,
    input logic        haz_stop,
    input logic        haz_iss_vld,
    input logic [67:0] haz_iss_desc,
    input logic [ 9:0] haz_iss_hidx,
    input logic        mem_stop,
    input logic        haz_pass_vld,
    input logic [ 2:0] haz_pass_src,
    input logic        mem_r_vld,
    input logic [ 9:0] mem_r_hidx,
    input logic        mem_b_vld,
    input logic [ 9:0] mem_b_hidx,
    input logic        inq_push,
    input logic        inq_pop,
    input logic        inq_full,
    input logic        inq_empty,
    input logic        reinj_vld,
    input logic        direct_s2,
    input logic        retry_vld_q,
    input logic        retry_s2,
    input logic        req_vld_s2,
    input logic        blocked_q,
    input logic        req_blocker_s2
);

  `include "pd_params.vh"

  int            grants_since_stop;
  int            issues_since_stop;
  int            lane_count;
  logic [1023:0] in_memory;

  // stop slack and lane occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_since_stop <= 0;
      issues_since_stop <= 0;
      lane_count <= 0;
    end else begin
      grants_since_stop <= !haz_stop ? 0 : grants_since_stop + int'(qos_gnt_vld);
      issues_since_stop <= !mem_stop ? 0 : issues_since_stop + int'(haz_iss_vld);
      lane_count <= lane_count + int'(qos_gnt_vld) - int'(haz_iss_vld);
    end
  end

  // entries with a request in memory
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_memory <= '0;
    end else begin
      if (mem_r_vld) in_memory[mem_r_hidx] <= 1'b0;
      if (mem_b_vld) in_memory[mem_b_hidx] <= 1'b0;
      if (haz_iss_vld) in_memory[haz_iss_hidx] <= 1'b1;
    end
  end

  a_grant_slack :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_stop && qos_gnt_vld |-> grants_since_stop < PD_STOP_SLACK)
  else $error("pd_haz: more than PD_STOP_SLACK grants after haz_stop");

  a_issue_slack :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_stop && haz_iss_vld |-> issues_since_stop < PD_STOP_SLACK - 1)
  else $error("pd_haz: more than PD_STOP_SLACK-1 issues after mem_stop");

  // R5: at most PD_PARK_DEPTH requests between grant and issue
  a_lane_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lane_count <= PD_PARK_DEPTH)
  else $error("pd_haz: %0d requests in the lane", lane_count);

  a_lane_nonneg :
  assert property (@(posedge clk) disable iff (!rst_n) lane_count >= 0)
  else $error("pd_haz: issue without grant");

  a_inq_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) inq_push && inq_full |-> inq_pop)
  else $error("pd_haz: input queue overflow");

  a_inq_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) inq_pop |-> !inq_empty)
  else $error("pd_haz: input queue underflow");

  // the pass follows each issue by one cycle
  a_pass_marks_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_iss_vld |=> haz_pass_vld && haz_pass_src == $past(
      haz_iss_desc[10:8]
  ))
  else $error("pd_haz: pass does not mark the issue");

  a_pass_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) haz_pass_vld |-> $past(
      haz_iss_vld
  ) && $past(
      rst_n
  ))
  else $error("pd_haz: pass without an issue");

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) haz_iss_vld |-> !$isunknown(
      {haz_iss_desc, haz_iss_hidx}
  ))
  else $error("pd_haz: unknown issue");

  a_issue_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(reinj_vld && direct_s2))
  else $error("pd_haz: two issues in one cycle");

  // one request per entry in memory
  a_issue_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_iss_vld |-> !in_memory[haz_iss_hidx] ||
      (mem_r_vld && mem_r_hidx == haz_iss_hidx) || (mem_b_vld && mem_b_hidx == haz_iss_hidx))
  else $error("pd_haz: entry %0d issued twice", haz_iss_hidx);

  a_retire_rd_known :
  assert property (@(posedge clk) disable iff (!rst_n) mem_r_vld |-> in_memory[mem_r_hidx])
  else $error("pd_haz: read retire of idle entry %0d", mem_r_hidx);

  a_retire_wr_known :
  assert property (@(posedge clk) disable iff (!rst_n) mem_b_vld |-> in_memory[mem_b_hidx])
  else $error("pd_haz: write retire of idle entry %0d", mem_b_hidx);

  a_retire_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_r_vld && mem_b_vld |-> mem_r_hidx != mem_b_hidx)
  else $error("pd_haz: two retires of one entry");

  // retry loop
  a_retry_from_check :
  assert property (@(posedge clk) disable iff (!rst_n) retry_s2 |-> req_vld_s2)
  else $error("pd_haz: retry without a request");

  a_retry_only_blocked :
  assert property (@(posedge clk) disable iff (!rst_n) retry_vld_q |-> blocked_q)
  else $error("pd_haz: retry while the lane is not blocked");

  a_blocker_unique :
  assert property (@(posedge clk) disable iff (!rst_n) req_blocker_s2 && req_vld_s2 |-> blocked_q)
  else $error("pd_haz: blocker outside a blocked lane");

endmodule

module pd_haz_tbl_sva (
    input logic          clk,
    input logic          rst_n,
    input logic [   7:0] row_set,
    input logic          check_vld,
    input logic [   7:0] check_set,
    input logic [  22:0] check_tag,
    input logic [   3:0] way_hit,
    input logic [   3:0] set_busy,
    input logic          alloc_vld,
    input logic [   1:0] alloc_way,
    input logic          free_rd_vld,
    input logic [   9:0] free_rd_hidx,
    input logic          free_wr_vld,
    input logic [   9:0] free_wr_hidx,
    input logic [1023:0] busy_q
);

  logic [22:0] shadow_tag [1024];
  logic        duplicate;
  logic [ 7:0] row_set_d1;

  always_ff @(posedge clk) row_set_d1 <= row_set;

  // the early busy row matches the flags
  a_row_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_vld |-> set_busy == busy_q[{row_set_d1, 2'b00}+:4] && row_set_d1 == check_set)
  else $error("pd_haz: stale busy row for set %0d", check_set);

  always_ff @(posedge clk) begin
    if (alloc_vld) shadow_tag[{check_set, alloc_way}] <= check_tag;
  end

  always_comb begin
    duplicate = 1'b0;
    for (int w = 0; w < 4; w++) begin
      if (set_busy[w] && shadow_tag[{check_set, w[1:0]}] == check_tag) duplicate = 1'b1;
    end
  end

  // R1: no two busy entries hold one line
  a_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_vld |-> !duplicate)
  else $error("pd_haz: line allocated twice in set %0d", check_set);

  a_hit_unique :
  assert property (@(posedge clk) disable iff (!rst_n) check_vld |-> $onehot0(way_hit))
  else $error("pd_haz: line hits two ways in set %0d", check_set);

  a_alloc_free_way :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_vld |-> !set_busy[alloc_way])
  else $error("pd_haz: allocation into a busy way");

  a_free_rd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_rd_vld |-> busy_q[free_rd_hidx])
  else $error("pd_haz: free of idle entry %0d", free_rd_hidx);

  a_free_wr_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_wr_vld |-> busy_q[free_wr_hidx])
  else $error("pd_haz: free of idle entry %0d", free_wr_hidx);

endmodule

module pd_haz_park_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        park_vld,
    input logic        park_ready,
    input logic [63:0] slot_free,
    input logic [63:0] slot_wait_q,
    input logic [63:0] slot_ready_q,
    input logic [63:0] slot_head_q,
    input logic [63:0] slot_head,
    input logic        park_head_q,
    input logic [63:0] park_onehot_q,
    input logic [63:0] slot_tail_q,
    input logic [ 9:0] slot_hidx_q  [64],
    input logic [ 5:0] slot_next_q  [64],
    input logic [63:0] tail_hit,
    input logic [63:0] head_rd_hit,
    input logic [63:0] head_wr_hit,
    input logic        pick_vld,
    input logic [63:0] pick_onehot,
    input logic [ 7:0] row_set,
    input logic [ 3:0] check_waiting,
    input logic        reinj_vld
);

  logic       list_error;
  int         occupied;
  logic [7:0] row_set_d1;
  logic [3:0] waiting_now;

  always_ff @(posedge clk) row_set_d1 <= row_set;

  always_comb begin
    waiting_now = '0;
    for (int i = 0; i < 64; i++) begin
      if (slot_wait_q[i] && slot_hidx_q[i][9:2] == row_set_d1)
        waiting_now[slot_hidx_q[i][1:0]] = 1'b1;
    end
  end

  // the early waiter flags match the lists
  a_waiting_current :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> check_waiting == waiting_now)
  else $error("pd_haz: stale waiter flags for set %0d", row_set_d1);

  // waiter lists: one head and one tail per entry, links stay in the list
  always_comb begin
    list_error = 1'b0;
    occupied   = 0;
    for (int i = 0; i < 64; i++) begin
      int heads;
      int tails;
      occupied += int'(slot_wait_q[i] || slot_ready_q[i]);
      if (slot_wait_q[i]) begin
        heads = 0;
        tails = 0;
        for (int j = 0; j < 64; j++) begin
          if (slot_wait_q[j] && slot_hidx_q[j] == slot_hidx_q[i]) begin
            heads += int'(slot_head[j]);
            tails += int'(slot_tail_q[j]);
          end
        end
        if (heads != 1 || tails != 1) list_error = 1'b1;
        if (!slot_tail_q[i] && (!slot_wait_q[slot_next_q[i]] || slot_head[slot_next_q[i]] ||
            slot_hidx_q[slot_next_q[i]] != slot_hidx_q[i])) begin
          list_error = 1'b1;
        end
      end
    end
  end

  a_lists_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !list_error)
  else $error("pd_haz: broken waiter list");

  // head flags stay on waiting slots, so parking needs no clear
  a_head_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_head & ~slot_wait_q) == '0)
  else $error("pd_haz: head flag on a slot that is not waiting");

  a_head_pending_parked :
  assert property (@(posedge clk) disable iff (!rst_n) park_head_q |-> $past(
      park_vld
  ) && (park_onehot_q & slot_wait_q & ~slot_head_q) != '0)
  else $error("pd_haz: pending head on a slot that was not parked");

  a_slot_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_wait_q & slot_ready_q) == '0)
  else $error("pd_haz: park slot both waiting and ready");

  // R5: the park buffer never overflows
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_vld |-> slot_free != '0)
  else $error("pd_haz: park buffer overflow");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupied <= 64)
  else $error("pd_haz: park occupancy %0d", occupied);

  a_tail_unique :
  assert property (@(posedge clk) disable iff (!rst_n) park_vld && !park_ready |-> $onehot0(
      tail_hit
  ))
  else $error("pd_haz: two tails for one entry");

  a_head_rd_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_rd_hit))
  else $error("pd_haz: two heads for one entry");

  a_head_wr_unique :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_wr_hit))
  else $error("pd_haz: two heads for one entry");

  a_pick_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pick_vld |-> $onehot(
      pick_onehot
  ) && (pick_onehot & slot_ready_q) != '0)
  else $error("pd_haz: pick of a slot that is not ready");

  a_reinj_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n) reinj_vld |-> $past(pick_vld, 2))
  else $error("pd_haz: re-injection without a pick");

endmodule

bind pd_haz pd_haz_sva u_pd_haz_sva (.*);
bind pd_haz_tbl pd_haz_tbl_sva u_pd_haz_tbl_sva (.*);
bind pd_haz_park pd_haz_park_sva u_pd_haz_park_sva (.*);
