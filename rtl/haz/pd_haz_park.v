module pd_haz_park (
    clk,
    rst_n,
    park_vld,
    park_ready,
    park_queue,
    park_way,
    park_desc,
    check_set,
    row_set,
    check_waiting,
    check_queued,
    reuse_vld,
    reuse_slot,
    unlink_vld,
    requeue_vld,
    unlink_room,
    retire_rd_vld,
    retire_rd_hidx,
    retire_wr_vld,
    retire_wr_hidx,
    promote_rd,
    promote_wr,
    wake_rd_vld,
    wake_rd_set,
    wake_wr_vld,
    wake_wr_set,
    pick_hold,
    reinj_vld,
    reinj_desc,
    reinj_hidx,
    chk_vld,
    chk_set,
    chk_slot
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  `include "pd_haz.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire park_vld;
  input wire park_ready;
  input wire park_queue;
  input wire [HAZ_WAY_W-1:0] park_way;
  input wire [PD_LD_W-1:0] park_desc;
  input wire [HAZ_SET_W-1:0] check_set;
  input wire [HAZ_SET_W-1:0] row_set;
  output reg [HAZ_WAYS-1:0] check_waiting;
  output reg check_queued;
  input wire reuse_vld;
  input wire [PD_PARK_W-1:0] reuse_slot;
  input wire unlink_vld;
  input wire requeue_vld;
  input wire unlink_room;
  input wire retire_rd_vld;
  input wire [PD_HAZ_W-1:0] retire_rd_hidx;
  input wire retire_wr_vld;
  input wire [PD_HAZ_W-1:0] retire_wr_hidx;
  output wire promote_rd;
  output wire promote_wr;
  input wire wake_rd_vld;
  input wire [HAZ_SET_W-1:0] wake_rd_set;
  input wire wake_wr_vld;
  input wire [HAZ_SET_W-1:0] wake_wr_set;
  input wire pick_hold;
  output reg reinj_vld;
  output wire [PD_LD_W-1:0] reinj_desc;
  output reg [PD_HAZ_W-1:0] reinj_hidx;
  output reg chk_vld;
  output reg [HAZ_SET_W-1:0] chk_set;
  output reg [PD_PARK_W-1:0] chk_slot;

  // A slot is free, a waiter linked behind the holder of its entry, ready (the
  // holder of its entry, waiting for the issue port), or queued on a full set.
  // A queued slot at the head of its set list is sent back to the lookup when
  // a way of the set frees (go), and stays queued until its recheck is decided
  // (fly), so later requests to the set still queue behind it.
  reg  [PD_PARK_DEPTH-1:0] slot_wait_q;
  reg  [PD_PARK_DEPTH-1:0] slot_ready_q;
  reg  [PD_PARK_DEPTH-1:0] slot_queue_q;
  reg  [PD_PARK_DEPTH-1:0] slot_go_q;
  reg  [PD_PARK_DEPTH-1:0] slot_fly_q;
  reg  [PD_PARK_DEPTH-1:0] slot_head_q;
  reg  [PD_PARK_DEPTH-1:0] slot_tail_q;
  reg  [PD_PARK_DEPTH-1:0] queue_head_q;
  reg  [PD_PARK_DEPTH-1:0] queue_tail_q;
  reg  [     PD_HAZ_W-1:0] slot_hidx_q     [0:PD_PARK_DEPTH-1];
  reg  [    PD_PARK_W-1:0] slot_next_q     [0:PD_PARK_DEPTH-1];
  reg  [PD_PARK_DEPTH-1:0] pick_above_q;
  reg                      park_head_q;
  reg  [PD_PARK_DEPTH-1:0] park_onehot_q;
  wire [PD_PARK_DEPTH-1:0] slot_head;

  reg  [     HAZ_WAYS-1:0] waiting_next;
  reg                      queued_next;
  reg  [PD_PARK_DEPTH-1:0] row_match;
  reg  [PD_PARK_DEPTH-1:0] check_match;
  reg  [PD_PARK_DEPTH-1:0] set_match;
  reg  [PD_PARK_DEPTH-1:0] tail_hit;
  reg  [PD_PARK_DEPTH-1:0] queue_tail_hit;
  reg  [PD_PARK_DEPTH-1:0] head_rd_hit;
  reg  [PD_PARK_DEPTH-1:0] head_wr_hit;
  reg  [PD_PARK_DEPTH-1:0] wake_hit;
  reg  [PD_PARK_DEPTH-1:0] successor;
  reg  [PD_PARK_DEPTH-1:0] queue_successor;
  reg  [PD_PARK_DEPTH-1:0] reuse_onehot;
  wire [PD_PARK_DEPTH-1:0] pick_above_next;
  reg  [     PD_HAZ_W-1:0] pick_hidx;
  reg  [    HAZ_SET_W-1:0] chk_pick_set;
  reg  [    PD_PARK_W-1:0] head_rd_next;
  reg  [    PD_PARK_W-1:0] head_wr_next;
  reg  [    PD_PARK_W-1:0] unlink_next;
  reg                      reinj_vld_s1;
  reg  [     PD_HAZ_W-1:0] reinj_hidx_s1;
  reg                      chk_vld_s1;
  reg  [    HAZ_SET_W-1:0] chk_set_s1;
  reg  [    PD_PARK_W-1:0] chk_slot_s1;

  wire [PD_PARK_DEPTH-1:0] slot_free;
  wire [PD_PARK_DEPTH-1:0] park_onehot;
  wire [    PD_PARK_W-1:0] park_slot;
  wire [PD_PARK_DEPTH-1:0] ready_above;
  wire [PD_PARK_DEPTH-1:0] pick_onehot;
  wire [    PD_PARK_W-1:0] pick_slot;
  wire                     pick_vld;
  wire [PD_PARK_DEPTH-1:0] chk_pick_onehot;
  wire [    PD_PARK_W-1:0] chk_pick_slot;
  wire                     chk_pick_vld;
  wire [     PD_HAZ_W-1:0] park_hidx;
  reg  [     HAZ_WAYS-1:0] tail_promoted;
  wire                     append;
  wire                     queue_append;
  wire                     new_head;
  wire                     new_queue_head;
  wire                     head_rd_last;
  wire                     head_wr_last;
  wire                     unlink_last;
  wire                     ram_read;
  wire [    PD_PARK_W-1:0] ram_raddr;


  // bit k of the result is set when any bit below k is set
  function [PD_PARK_DEPTH-1:0] any_below;
    input [PD_PARK_DEPTH-1:0] vec;
    integer step;
    begin
      any_below = vec << 1;
      for (step = 1; step < PD_PARK_DEPTH; step = step * 2) begin
        any_below = any_below | (any_below << step);
      end
    end
  endfunction

  function [PD_PARK_DEPTH-1:0] lowest_onehot;
    input [PD_PARK_DEPTH-1:0] vec;
    reg [PD_PARK_DEPTH-1:0] below;
    begin
      below = any_below(vec);
      lowest_onehot = vec & ~below;
    end
  endfunction

  function [PD_PARK_W-1:0] onehot_index;
    input [PD_PARK_DEPTH-1:0] vec;
    integer k;
    begin
      onehot_index = {PD_PARK_W{1'b0}};
      for (k = 0; k < PD_PARK_DEPTH; k = k + 1) begin
        if (vec[k]) begin
          onehot_index = onehot_index | k[PD_PARK_W-1:0];
        end
      end
    end
  endfunction

  // slot allocation
  // a recheck parks again in the slot it came from, which it still holds
  always @* begin : reuse_decode
    integer i;
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      reuse_onehot[i] = reuse_vld && (reuse_slot == i[PD_PARK_W-1:0]);
    end
  end

  assign slot_free = ~(slot_wait_q | slot_ready_q | slot_queue_q);
  assign park_onehot = reuse_vld ? reuse_onehot : lowest_onehot(slot_free);
  assign park_slot = reuse_vld ? reuse_slot : onehot_index(park_onehot);
  assign park_hidx = {check_set, park_way};
  assign append = park_vld && !park_ready && !park_queue;
  assign queue_append = park_vld && park_queue;

  // list searches
  // waiters on the ways of the next check's set, and whether that set has a
  // queue, are found one stage early. They leave out the slots promoted or
  // unlinked this cycle and add the request parked now.
  always @* begin : list_search
    integer i;
    waiting_next = {HAZ_WAYS{1'b0}};
    queued_next  = 1'b0;
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      row_match[i] = slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W] == row_set;
      check_match[i] = slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W] == check_set;
      set_match[i] = slot_wait_q[i] && check_match[i];
      tail_hit[i] = set_match[i] && slot_tail_q[i] && (slot_hidx_q[i][HAZ_WAY_W-1:0] == park_way);
      queue_tail_hit[i] = slot_queue_q[i] && queue_tail_q[i] && check_match[i];
      head_rd_hit[i] = retire_rd_vld && slot_wait_q[i] && slot_head[i] &&
          (slot_hidx_q[i] == retire_rd_hidx);
      head_wr_hit[i] = retire_wr_vld && slot_wait_q[i] && slot_head[i] &&
          (slot_hidx_q[i] == retire_wr_hidx);
      if (slot_wait_q[i] && !head_rd_hit[i] && !head_wr_hit[i] && row_match[i]) begin
        waiting_next[slot_hidx_q[i][HAZ_WAY_W-1:0]] = 1'b1;
      end
      if (slot_queue_q[i] && !(unlink_vld && reuse_onehot[i]) && row_match[i]) begin
        queued_next = 1'b1;
      end
    end
    if (append && (check_set == row_set)) begin
      waiting_next[park_way] = 1'b1;
    end
    if (queue_append && (check_set == row_set)) begin
      queued_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_waiting <= {HAZ_WAYS{1'b0}};
      check_queued  <= 1'b0;
    end else begin
      check_waiting <= waiting_next;
      check_queued  <= queued_next;
    end
  end

  always @* begin : list_links
    integer i;
    head_rd_next = {PD_PARK_W{1'b0}};
    head_wr_next = {PD_PARK_W{1'b0}};
    unlink_next = {PD_PARK_W{1'b0}};
    pick_hidx = {PD_HAZ_W{1'b0}};
    chk_pick_set = {HAZ_SET_W{1'b0}};
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      if (head_rd_hit[i]) begin
        head_rd_next = head_rd_next | slot_next_q[i];
      end
      if (head_wr_hit[i]) begin
        head_wr_next = head_wr_next | slot_next_q[i];
      end
      if (reuse_onehot[i]) begin
        unlink_next = unlink_next | slot_next_q[i];
      end
      if (pick_onehot[i]) begin
        pick_hidx = pick_hidx | slot_hidx_q[i];
      end
      if (chk_pick_onehot[i]) begin
        chk_pick_set = chk_pick_set | slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W];
      end
    end
  end

  assign promote_rd   = |head_rd_hit;
  assign promote_wr   = |head_wr_hit;
  assign head_rd_last = |(head_rd_hit & slot_tail_q);
  assign head_wr_last = |(head_wr_hit & slot_tail_q);
  assign unlink_last  = |(reuse_onehot & queue_tail_q);

  // a waiter appended behind a tail that is promoted in the same cycle
  // becomes the head of its list.
  always @* begin : tail_search
    integer i;
    tail_promoted = {HAZ_WAYS{1'b0}};
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      if (set_match[i] && slot_tail_q[i] && (head_rd_hit[i] || head_wr_hit[i])) begin
        tail_promoted[slot_hidx_q[i][HAZ_WAY_W-1:0]] = 1'b1;
      end
    end
  end

  assign new_head = !check_waiting[park_way] || tail_promoted[park_way];

  // a queue is unlinked only by its own recheck, which never meets an append
  // to the same set in one cycle, so the queued flag alone picks the head.
  assign new_queue_head = !check_queued;

  always @* begin : successors
    integer i;
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      successor[i] = (promote_rd && !head_rd_last && (head_rd_next == i[PD_PARK_W-1:0])) ||
          (promote_wr && !head_wr_last && (head_wr_next == i[PD_PARK_W-1:0]));
      queue_successor[i] = unlink_vld && !unlink_last && (unlink_next == i[PD_PARK_W-1:0]);
    end
  end

  // wake-ups
  // a way freed in the previous cycle sends the head of its set's queue back
  // to the lookup. A head already on its way saw that way in its check.
  always @* begin : wake_search
    integer i;
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      wake_hit[i] = slot_queue_q[i] && queue_head_q[i] && !slot_go_q[i] && !slot_fly_q[i] &&
          ((wake_rd_vld && (slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W] == wake_rd_set)) ||
           (wake_wr_vld && (slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W] == wake_wr_set)));
    end
  end

  // descriptor reads
  // a recheck takes the read port ahead of a re-injection; rechecks are
  // bounded by frees and queue length, so issue is never starved.
  assign chk_pick_onehot = lowest_onehot(slot_go_q);
  assign chk_pick_slot = onehot_index(chk_pick_onehot);
  assign chk_pick_vld = |slot_go_q;

  assign ready_above = slot_ready_q & pick_above_q;
  assign pick_onehot = (|ready_above) ? lowest_onehot(ready_above) : lowest_onehot(slot_ready_q);
  assign pick_slot = onehot_index(pick_onehot);
  assign pick_vld = !pick_hold && !chk_pick_vld && (|slot_ready_q);

  assign pick_above_next = any_below(pick_onehot);
  assign ram_read = pick_vld || chk_pick_vld;
  assign ram_raddr = chk_pick_vld ? chk_pick_slot : pick_slot;

  // head flags
  // a new head is marked through park_head_q and folded into slot_head_q a
  // cycle later, which keeps the tag check off the 64 head flops. A free slot
  // always has its head flag clear, so parking does not write it.
  assign slot_head = slot_head_q | (park_onehot_q & {PD_PARK_DEPTH{park_head_q}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_head_q   <= 1'b0;
      park_onehot_q <= {PD_PARK_DEPTH{1'b0}};
    end else begin
      park_head_q   <= append && new_head;
      park_onehot_q <= park_onehot;
    end
  end

  always @(posedge clk or negedge rst_n) begin : head_state
    integer i;
    if (!rst_n) begin
      slot_head_q <= {PD_PARK_DEPTH{1'b0}};
    end else begin
      for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
        slot_head_q[i] <= !head_rd_hit[i] && !head_wr_hit[i] && (slot_head[i] || successor[i]);
      end
    end
  end

  // slot state
  always @(posedge clk or negedge rst_n) begin : slot_state
    integer i;
    if (!rst_n) begin
      slot_wait_q  <= {PD_PARK_DEPTH{1'b0}};
      slot_ready_q <= {PD_PARK_DEPTH{1'b0}};
      slot_queue_q <= {PD_PARK_DEPTH{1'b0}};
      slot_go_q    <= {PD_PARK_DEPTH{1'b0}};
      slot_fly_q   <= {PD_PARK_DEPTH{1'b0}};
      slot_tail_q  <= {PD_PARK_DEPTH{1'b0}};
      queue_head_q <= {PD_PARK_DEPTH{1'b0}};
      queue_tail_q <= {PD_PARK_DEPTH{1'b0}};
      pick_above_q <= {PD_PARK_DEPTH{1'b1}};
    end else begin
      for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
        if (park_vld && park_onehot[i]) begin
          slot_wait_q[i]  <= append;
          slot_ready_q[i] <= park_ready;
          slot_queue_q[i] <= park_queue;
          slot_go_q[i]    <= 1'b0;
          slot_fly_q[i]   <= 1'b0;
          slot_tail_q[i]  <= append;
          queue_head_q[i] <= park_queue && new_queue_head;
          queue_tail_q[i] <= park_queue;
        end else if (unlink_vld && reuse_onehot[i]) begin
          slot_queue_q[i] <= 1'b0;
          slot_fly_q[i]   <= 1'b0;
          queue_head_q[i] <= 1'b0;
          queue_tail_q[i] <= 1'b0;
        end else if (head_rd_hit[i] || head_wr_hit[i]) begin
          slot_wait_q[i]  <= 1'b0;
          slot_ready_q[i] <= 1'b1;
          slot_tail_q[i]  <= 1'b0;
        end else if (pick_vld && pick_onehot[i]) begin
          slot_ready_q[i] <= 1'b0;
        end else begin
          if (append && tail_hit[i]) begin
            slot_tail_q[i] <= 1'b0;
          end
          if (queue_append && queue_tail_hit[i]) begin
            queue_tail_q[i] <= 1'b0;
          end
          if (queue_successor[i]) begin
            queue_head_q[i] <= 1'b1;
            slot_go_q[i]    <= unlink_room;
          end
          if (wake_hit[i]) begin
            slot_go_q[i] <= 1'b1;
          end
          if (chk_pick_vld && chk_pick_onehot[i]) begin
            slot_go_q[i]  <= 1'b0;
            slot_fly_q[i] <= 1'b1;
          end
          if (requeue_vld && reuse_onehot[i]) begin
            slot_fly_q[i] <= 1'b0;
          end
        end
      end
      if (pick_vld) begin
        pick_above_q <= pick_above_next;
      end
    end
  end

  always @(posedge clk) begin : slot_data
    integer i;
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      if (park_vld && park_onehot[i]) begin
        slot_hidx_q[i] <= park_hidx;
      end
      if ((append && tail_hit[i]) || (queue_append && queue_tail_hit[i])) begin
        slot_next_q[i] <= park_slot;
      end
    end
  end

  // re-injection and recheck
  pd_ram_1r1w #(
      .DEPTH(PD_PARK_DEPTH),
      .WIDTH(PD_LD_W)
  ) u_desc (
      .clk  (clk),
      .we   (park_vld),
      .waddr(park_slot),
      .wdata(park_desc),
      .re   (ram_read),
      .raddr(ram_raddr),
      .rdata(reinj_desc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinj_vld_s1 <= 1'b0;
      reinj_vld    <= 1'b0;
      chk_vld_s1   <= 1'b0;
      chk_vld      <= 1'b0;
    end else begin
      reinj_vld_s1 <= pick_vld;
      reinj_vld    <= reinj_vld_s1;
      chk_vld_s1   <= chk_pick_vld;
      chk_vld      <= chk_vld_s1;
    end
  end

  always @(posedge clk) begin
    reinj_hidx_s1 <= pick_hidx;
    reinj_hidx    <= reinj_hidx_s1;
    chk_set_s1    <= chk_pick_set;
    chk_set       <= chk_set_s1;
    chk_slot_s1   <= chk_pick_slot;
    chk_slot      <= chk_slot_s1;
  end

endmodule
