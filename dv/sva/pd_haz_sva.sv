module pd_haz_sva (
    clk,
    rst_n,
    qos_gnt_vld,
    haz_stop,
    haz_nxt_vld,
    haz_nxt_shared,
    haz_nxt_line,
    haz_iss_vld,
    haz_iss_desc,
    haz_iss_hidx,
    sf_stop,
    bg_wb_vld,
    bg_wb_desc,
    bg_wb_hidx,
    haz_wb_take,
    mem_r_vld,
    mem_r_hidx,
    mem_b_vld,
    mem_b_hidx,
    inq_push,
    inq_pop,
    inq_full,
    inq_empty,
    reinj_vld,
    direct_s2,
    chk_vld,
    req_vld_s2,
    recheck_s2,
    queue_s2,
    requeue_s2
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam int WB_WAIT_BOUND = 3;

  input logic clk;
  input logic rst_n;
  input logic qos_gnt_vld;
  input logic haz_stop;
  input logic haz_nxt_vld;
  input logic haz_nxt_shared;
  input logic [PD_CLINE_W-1:0] haz_nxt_line;
  input logic haz_iss_vld;
  input logic [PD_LD_W-1:0] haz_iss_desc;
  input logic [PD_HAZ_W-1:0] haz_iss_hidx;
  input logic sf_stop;
  input logic bg_wb_vld;
  input logic [PD_LD_W-1:0] bg_wb_desc;
  input logic [PD_HAZ_W-1:0] bg_wb_hidx;
  input logic haz_wb_take;
  input logic mem_r_vld;
  input logic [PD_HAZ_W-1:0] mem_r_hidx;
  input logic mem_b_vld;
  input logic [PD_HAZ_W-1:0] mem_b_hidx;
  input logic inq_push;
  input logic inq_pop;
  input logic inq_full;
  input logic inq_empty;
  input logic reinj_vld;
  input logic direct_s2;
  input logic chk_vld;
  input logic req_vld_s2;
  input logic recheck_s2;
  input logic queue_s2;
  input logic requeue_s2;

  int                      grants_since_stop;
  int                      issues_since_stop;
  int                      lane_count;
  logic [PD_HAZ_LINES-1:0] in_memory;
  logic                    wb_issue;
  logic [PD_HAZ_LINES-1:0] wb_in_memory;
  logic [     PD_LD_W-1:0] wb_desc_q;
  logic [    PD_HAZ_W-1:0] wb_hidx_q;
  int                      wb_wait_cycles;

  // a write-back issues in the cycle after it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_issue <= 1'b0;
    end else begin
      wb_issue <= haz_wb_take;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_in_memory <= '0;
    end else begin
      if (mem_b_vld) wb_in_memory[mem_b_hidx] <= 1'b0;
      if (haz_wb_take) wb_in_memory[bg_wb_hidx] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    wb_desc_q <= bg_wb_desc;
    wb_hidx_q <= bg_wb_hidx;
  end

  // write-back wait
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wait_cycles <= 0;
    end else begin
      wb_wait_cycles <= bg_wb_vld && !haz_wb_take && !sf_stop ? wb_wait_cycles + 1 : 0;
    end
  end

  // stop slack and lane occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants_since_stop <= 0;
      issues_since_stop <= 0;
      lane_count <= 0;
    end else begin
      grants_since_stop <= !haz_stop ? 0 : grants_since_stop + int'(qos_gnt_vld);
      issues_since_stop <= !sf_stop ? 0 : issues_since_stop + int'(haz_iss_vld);
      lane_count <= lane_count + int'(qos_gnt_vld) - int'(haz_iss_vld && !wb_issue);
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
      sf_stop && haz_iss_vld |-> issues_since_stop < PD_STOP_SLACK - 1)
  else $error("pd_haz: more than PD_STOP_SLACK-1 issues after sf_stop");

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

  // the filter reads its row from the candidate one cycle ahead of the issue
  a_next_before_issue :
  assert property (@(posedge clk) disable iff (!rst_n) haz_iss_vld |-> $past(
      haz_nxt_vld
  ) && $past(
      haz_nxt_line
  ) == haz_iss_desc[PD_LD_CLINE_LSB+:PD_CLINE_W] && $past(
      haz_nxt_shared
  ) == haz_iss_desc[PD_LD_SHARED])
  else $error("pd_haz: issue without a matching candidate in the previous cycle");

  a_next_known :
  assert property (@(posedge clk) disable iff (!rst_n) haz_nxt_vld |-> !$isunknown(
      {haz_nxt_line, haz_nxt_shared}
  ))
  else $error("pd_haz: unknown candidate");

  a_issue_known :
  assert property (@(posedge clk) disable iff (!rst_n) haz_iss_vld |-> !$isunknown(
      {haz_iss_desc, haz_iss_hidx}
  ))
  else $error("pd_haz: unknown issue");

  a_issue_one_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(reinj_vld && direct_s2) && !(haz_wb_take && direct_s2))
  else $error("pd_haz: two issues in one cycle");

  // scrub write-back: below re-injection, held while the filter stops
  a_wb_take_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_wb_take |-> bg_wb_vld && !sf_stop && !reinj_vld)
  else $error("pd_haz: write-back taken against the issue order");

  a_wb_take_given :
  assert property (@(posedge clk) disable iff (!rst_n)
      bg_wb_vld && !sf_stop && !reinj_vld |-> haz_wb_take)
  else $error("pd_haz: write-back not taken on a free issue port");

  // a waiting write-back holds the pick, so only the two re-injections
  // already picked can pass it
  a_wb_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wb_wait_cycles <= WB_WAIT_BOUND)
  else $error("pd_haz: write-back waited %0d cycles with sf_stop low", wb_wait_cycles);

  // its entry is the one its scrub read still holds
  a_wb_entry_busy :
  assert property (@(posedge clk) disable iff (!rst_n) haz_wb_take |-> in_memory[bg_wb_hidx])
  else $error("pd_haz: write-back on idle entry %0d", bg_wb_hidx);

  a_wb_once :
  assert property (@(posedge clk) disable iff (!rst_n) haz_wb_take |-> !wb_in_memory[bg_wb_hidx])
  else $error("pd_haz: second write-back on entry %0d", bg_wb_hidx);

  a_wb_no_read_retire :
  assert property (@(posedge clk) disable iff (!rst_n) mem_r_vld |-> !wb_in_memory[mem_r_hidx])
  else $error("pd_haz: read retire of entry %0d with a write-back in memory", mem_r_hidx);

  a_wb_issue :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_issue |-> haz_iss_vld && haz_iss_desc == wb_desc_q && haz_iss_hidx == wb_hidx_q)
  else $error("pd_haz: write-back not issued as taken");

  a_lookup_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) !(reinj_vld && chk_vld))
  else $error("pd_haz: recheck and re-injection in one cycle");

  // one request per entry in memory
  a_issue_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      haz_iss_vld && !wb_issue |-> !in_memory[haz_iss_hidx] ||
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

  // set queues
  // a queue head is sent back only once a way of its set is free, and nothing
  // else allocates in a set with a queue, so a recheck always finds a way.
  a_recheck_finds_room :
  assert property (@(posedge clk) disable iff (!rst_n) !requeue_s2)
  else $error("pd_haz: recheck found its set full");

  a_queue_from_check :
  assert property (@(posedge clk) disable iff (!rst_n) queue_s2 |-> req_vld_s2)
  else $error("pd_haz: queue without a request");

  a_recheck_valid :
  assert property (@(posedge clk) disable iff (!rst_n) recheck_s2 |-> req_vld_s2)
  else $error("pd_haz: recheck flag without a request");

endmodule

module pd_haz_tbl_sva (
    clk,
    rst_n,
    row_set,
    check_vld,
    check_set,
    check_tag,
    way_hit,
    set_busy,
    check_spare,
    alloc_vld,
    alloc_way,
    free_rd_vld,
    free_rd_hidx,
    free_wr_vld,
    free_wr_hidx,
    busy_q
);

  `include "pd_params.vh"
  `include "pd_haz.vh"

  input logic clk;
  input logic rst_n;
  input logic [HAZ_SET_W-1:0] row_set;
  input logic check_vld;
  input logic [HAZ_SET_W-1:0] check_set;
  input logic [HAZ_TAG_W-1:0] check_tag;
  input logic [HAZ_WAYS-1:0] way_hit;
  input logic [HAZ_WAYS-1:0] set_busy;
  input logic check_spare;
  input logic alloc_vld;
  input logic [HAZ_WAY_W-1:0] alloc_way;
  input logic free_rd_vld;
  input logic [PD_HAZ_W-1:0] free_rd_hidx;
  input logic free_wr_vld;
  input logic [PD_HAZ_W-1:0] free_wr_hidx;
  input logic [PD_HAZ_LINES-1:0] busy_q;

  logic [HAZ_TAG_W-1:0] shadow_tag [PD_HAZ_LINES];
  logic                 duplicate;
  logic [HAZ_SET_W-1:0] row_set_d1;

  always_ff @(posedge clk) row_set_d1 <= row_set;

  // the early busy row matches the flags
  a_row_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_vld |-> set_busy == busy_q[{row_set_d1, {HAZ_WAY_W{1'b0}}}+:HAZ_WAYS] &&
      row_set_d1 == check_set)
  else $error("pd_haz: stale busy row for set %0d", check_set);

  always_ff @(posedge clk) begin
    if (alloc_vld) shadow_tag[{check_set, alloc_way}] <= check_tag;
  end

  always_comb begin
    duplicate = 1'b0;
    for (int w = 0; w < HAZ_WAYS; w++) begin
      if (set_busy[w] && shadow_tag[{check_set, w[HAZ_WAY_W-1:0]}] == check_tag) duplicate = 1'b1;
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

  a_spare_ways :
  assert property (@(posedge clk) disable iff (!rst_n) check_spare == ($countones(set_busy) <= 2))
  else $error("pd_haz: spare flag wrong for busy row %b", set_busy);

  a_free_rd_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_rd_vld |-> busy_q[free_rd_hidx])
  else $error("pd_haz: free of idle entry %0d", free_rd_hidx);

  a_free_wr_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_wr_vld |-> busy_q[free_wr_hidx])
  else $error("pd_haz: free of idle entry %0d", free_wr_hidx);

endmodule

module pd_haz_park_sva (
    clk,
    rst_n,
    park_vld,
    park_ready,
    park_queue,
    slot_free,
    slot_wait_q,
    slot_ready_q,
    slot_queue_q,
    slot_go_q,
    slot_fly_q,
    slot_head_q,
    slot_head,
    park_head_q,
    park_onehot_q,
    slot_tail_q,
    queue_head_q,
    queue_tail_q,
    slot_hidx_q,
    slot_next_q,
    tail_hit,
    queue_tail_hit,
    head_rd_hit,
    head_wr_hit,
    pick_vld,
    pick_onehot,
    chk_pick_vld,
    row_set,
    check_waiting,
    check_queued,
    reuse_vld,
    reuse_slot,
    reinj_vld,
    chk_vld
);

  `include "pd_params.vh"
  `include "pd_haz.vh"

  localparam D = PD_PARK_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic park_vld;
  input logic park_ready;
  input logic park_queue;
  input logic [D-1:0] slot_free;
  input logic [D-1:0] slot_wait_q;
  input logic [D-1:0] slot_ready_q;
  input logic [D-1:0] slot_queue_q;
  input logic [D-1:0] slot_go_q;
  input logic [D-1:0] slot_fly_q;
  input logic [D-1:0] slot_head_q;
  input logic [D-1:0] slot_head;
  input logic park_head_q;
  input logic [D-1:0] park_onehot_q;
  input logic [D-1:0] slot_tail_q;
  input logic [D-1:0] queue_head_q;
  input logic [D-1:0] queue_tail_q;
  input logic [PD_HAZ_W-1:0] slot_hidx_q[D];
  input logic [PD_PARK_W-1:0] slot_next_q[D];
  input logic [D-1:0] tail_hit;
  input logic [D-1:0] queue_tail_hit;
  input logic [D-1:0] head_rd_hit;
  input logic [D-1:0] head_wr_hit;
  input logic pick_vld;
  input logic [D-1:0] pick_onehot;
  input logic chk_pick_vld;
  input logic [HAZ_SET_W-1:0] row_set;
  input logic [HAZ_WAYS-1:0] check_waiting;
  input logic check_queued;
  input logic reuse_vld;
  input logic [PD_PARK_W-1:0] reuse_slot;
  input logic reinj_vld;
  input logic chk_vld;

  logic                 list_error;
  logic                 queue_error;
  int                   occupied;
  logic [HAZ_SET_W-1:0] row_set_d1;
  logic [ HAZ_WAYS-1:0] waiting_now;
  logic                 queued_now;

  always_ff @(posedge clk) row_set_d1 <= row_set;

  function automatic logic [HAZ_SET_W-1:0] set_of_slot(int i);
    return slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W];
  endfunction

  always_comb begin
    waiting_now = '0;
    queued_now  = 1'b0;
    for (int i = 0; i < D; i++) begin
      if (slot_wait_q[i] && set_of_slot(i) == row_set_d1)
        waiting_now[slot_hidx_q[i][HAZ_WAY_W-1:0]] = 1'b1;
      if (slot_queue_q[i] && set_of_slot(i) == row_set_d1) queued_now = 1'b1;
    end
  end

  // the early waiter and queue flags match the lists
  a_waiting_current :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> check_waiting == waiting_now)
  else $error("pd_haz: stale waiter flags for set %0d", row_set_d1);

  a_queued_current :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> check_queued == queued_now)
  else $error("pd_haz: stale queue flag for set %0d", row_set_d1);

  // waiter lists: one head and one tail per entry, links stay in the list
  always_comb begin
    list_error = 1'b0;
    occupied   = 0;
    for (int i = 0; i < D; i++) begin
      int heads;
      int tails;
      heads = 0;
      tails = 0;
      occupied += int'(slot_wait_q[i] || slot_ready_q[i] || slot_queue_q[i]);
      if (slot_wait_q[i]) begin
        for (int j = 0; j < D; j++) begin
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

  // set queues: one head and one tail per set, links stay in the queue, and
  // only the head is sent back to the lookup
  always_comb begin
    queue_error = 1'b0;
    for (int i = 0; i < D; i++) begin
      int heads;
      int tails;
      int sent;
      heads = 0;
      tails = 0;
      sent  = 0;
      if (slot_queue_q[i]) begin
        for (int j = 0; j < D; j++) begin
          if (slot_queue_q[j] && set_of_slot(j) == set_of_slot(i)) begin
            heads += int'(queue_head_q[j]);
            tails += int'(queue_tail_q[j]);
            sent += int'(slot_go_q[j] || slot_fly_q[j]);
          end
        end
        if (heads != 1 || tails != 1 || sent > 1) queue_error = 1'b1;
        if ((slot_go_q[i] || slot_fly_q[i]) && !queue_head_q[i]) queue_error = 1'b1;
        if (!queue_tail_q[i] && (!slot_queue_q[slot_next_q[i]] || queue_head_q[slot_next_q[i]] ||
            set_of_slot(
                slot_next_q[i]
            ) != set_of_slot(
                i
            ))) begin
          queue_error = 1'b1;
        end
      end
    end
  end

  a_lists_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !list_error)
  else $error("pd_haz: broken waiter list");

  a_queues_consistent :
  assert property (@(posedge clk) disable iff (!rst_n) !queue_error)
  else $error("pd_haz: broken set queue");

  a_queue_flags_on_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((slot_go_q | slot_fly_q | queue_head_q | queue_tail_q) & ~slot_queue_q) == '0)
  else $error("pd_haz: queue flag on a slot that is not queued");

  a_go_fly_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_go_q & slot_fly_q) == '0)
  else $error("pd_haz: queued slot both sent and waiting to be sent");

  // a recheck comes back to the slot it left
  a_reuse_flying :
  assert property (@(posedge clk) disable iff (!rst_n) reuse_vld |-> slot_fly_q[reuse_slot])
  else $error("pd_haz: recheck of slot %0d that was not sent", reuse_slot);

  // head flags stay on waiting slots, so parking does not need to clear them
  a_head_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (slot_head & ~slot_wait_q) == '0)
  else $error("pd_haz: head flag on a slot that is not waiting");

  a_head_pending_parked :
  assert property (@(posedge clk) disable iff (!rst_n) park_head_q |-> $past(
      park_vld
  ) && (park_onehot_q & slot_wait_q & ~slot_head_q) != '0)
  else $error("pd_haz: pending head on a slot that was not parked");

  a_slot_one_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_wait_q & slot_ready_q) == '0 && (slot_wait_q & slot_queue_q) == '0 &&
      (slot_ready_q & slot_queue_q) == '0)
  else $error("pd_haz: park slot in two states");

  // R5: the park buffer never overflows
  a_park_room :
  assert property (@(posedge clk) disable iff (!rst_n) park_vld && !reuse_vld |-> slot_free != '0)
  else $error("pd_haz: park buffer overflow");

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) occupied <= D)
  else $error("pd_haz: park occupancy %0d", occupied);

  a_tail_unique :
  assert property (@(posedge clk) disable iff (!rst_n)
      park_vld && !park_ready && !park_queue |-> $onehot0(
      tail_hit
  ))
  else $error("pd_haz: two tails for one entry");

  a_queue_tail_unique :
  assert property (@(posedge clk) disable iff (!rst_n) park_vld && park_queue |-> $onehot0(
      queue_tail_hit
  ))
  else $error("pd_haz: two tails for one set queue");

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

  a_read_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(pick_vld && chk_pick_vld))
  else $error("pd_haz: two descriptor reads in one cycle");

  a_reinj_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n) reinj_vld |-> $past(pick_vld, 2))
  else $error("pd_haz: re-injection without a pick");

  a_chk_follows_pick :
  assert property (@(posedge clk) disable iff (!rst_n) chk_vld |-> $past(chk_pick_vld, 2))
  else $error("pd_haz: recheck without a pick");

endmodule

bind pd_haz pd_haz_sva u_pd_haz_sva (.*);
bind pd_haz_tbl pd_haz_tbl_sva u_pd_haz_tbl_sva (.*);
bind pd_haz_park pd_haz_park_sva u_pd_haz_park_sva (.*);
