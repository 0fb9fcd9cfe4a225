module pd_haz_park (
    clk,
    rst_n,
    park_vld,
    park_ready,
    park_way,
    park_desc,
    check_set,
    row_set,
    check_waiting,
    retire_rd_vld,
    retire_rd_hidx,
    retire_wr_vld,
    retire_wr_hidx,
    promote_rd,
    promote_wr,
    mem_stop,
    reinj_vld,
    reinj_desc,
    reinj_hidx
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
  input wire [HAZ_WAY_W-1:0] park_way;
  input wire [PD_LD_W-1:0] park_desc;
  input wire [HAZ_SET_W-1:0] check_set;
  input wire [HAZ_SET_W-1:0] row_set;
  output reg [HAZ_WAYS-1:0] check_waiting;
  input wire retire_rd_vld;
  input wire [PD_HAZ_W-1:0] retire_rd_hidx;
  input wire retire_wr_vld;
  input wire [PD_HAZ_W-1:0] retire_wr_hidx;
  output wire promote_rd;
  output wire promote_wr;
  input wire mem_stop;
  output reg reinj_vld;
  output wire [PD_LD_W-1:0] reinj_desc;
  output reg [PD_HAZ_W-1:0] reinj_hidx;

  // a slot is free, a waiter linked behind the holder of its entry, or ready:
  // the holder of its entry, waiting for the issue port.
  reg  [PD_PARK_DEPTH-1:0] slot_wait_q;
  reg  [PD_PARK_DEPTH-1:0] slot_ready_q;
  reg  [PD_PARK_DEPTH-1:0] slot_head_q;
  reg  [PD_PARK_DEPTH-1:0] slot_tail_q;
  reg  [     PD_HAZ_W-1:0] slot_hidx_q     [0:PD_PARK_DEPTH-1];
  reg  [    PD_PARK_W-1:0] slot_next_q     [0:PD_PARK_DEPTH-1];
  reg  [PD_PARK_DEPTH-1:0] pick_above_q;
  reg                      park_head_q;
  reg  [PD_PARK_DEPTH-1:0] park_onehot_q;
  wire [PD_PARK_DEPTH-1:0] slot_head;

  reg  [     HAZ_WAYS-1:0] waiting_next;
  reg  [PD_PARK_DEPTH-1:0] tail_hit;
  reg  [PD_PARK_DEPTH-1:0] head_rd_hit;
  reg  [PD_PARK_DEPTH-1:0] head_wr_hit;
  reg  [PD_PARK_DEPTH-1:0] successor;
  wire [PD_PARK_DEPTH-1:0] pick_above_next;
  reg  [     PD_HAZ_W-1:0] pick_hidx;
  reg  [    PD_PARK_W-1:0] head_rd_next;
  reg  [    PD_PARK_W-1:0] head_wr_next;
  reg                      reinj_vld_s1;
  reg  [     PD_HAZ_W-1:0] reinj_hidx_s1;

  wire [PD_PARK_DEPTH-1:0] slot_free;
  wire [PD_PARK_DEPTH-1:0] park_onehot;
  wire [    PD_PARK_W-1:0] park_slot;
  wire [PD_PARK_DEPTH-1:0] ready_above;
  wire [PD_PARK_DEPTH-1:0] pick_onehot;
  wire [    PD_PARK_W-1:0] pick_slot;
  wire                     pick_vld;
  wire [     PD_HAZ_W-1:0] park_hidx;
  reg  [PD_PARK_DEPTH-1:0] set_match;
  reg  [     HAZ_WAYS-1:0] tail_promoted;
  wire                     append;
  wire                     new_head;
  wire                     head_rd_last;
  wire                     head_wr_last;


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
  assign slot_free = ~(slot_wait_q | slot_ready_q);
  assign park_onehot = lowest_onehot(slot_free);
  assign park_slot = onehot_index(park_onehot);
  assign park_hidx = {check_set, park_way};
  assign append = park_vld && !park_ready;

  // list searches
  // waiters on the ways of the next check's set are found one stage early,
  // without the slots promoted this cycle and with the waiter parked now.
  always @* begin : list_search
    integer i;
    waiting_next = {HAZ_WAYS{1'b0}};
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      set_match[i] = slot_wait_q[i] && (slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W] == check_set);
      tail_hit[i] = set_match[i] && slot_tail_q[i] && (slot_hidx_q[i][HAZ_WAY_W-1:0] == park_way);
      head_rd_hit[i] = retire_rd_vld && slot_wait_q[i] && slot_head[i] &&
          (slot_hidx_q[i] == retire_rd_hidx);
      head_wr_hit[i] = retire_wr_vld && slot_wait_q[i] && slot_head[i] &&
          (slot_hidx_q[i] == retire_wr_hidx);
      if (slot_wait_q[i] && !head_rd_hit[i] && !head_wr_hit[i] &&
          (slot_hidx_q[i][PD_HAZ_W-1:HAZ_WAY_W] == row_set)) begin
        waiting_next[slot_hidx_q[i][HAZ_WAY_W-1:0]] = 1'b1;
      end
    end
    if (append && (check_set == row_set)) begin
      waiting_next[park_way] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_waiting <= {HAZ_WAYS{1'b0}};
    end else begin
      check_waiting <= waiting_next;
    end
  end

  always @* begin : list_links
    integer i;
    head_rd_next = {PD_PARK_W{1'b0}};
    head_wr_next = {PD_PARK_W{1'b0}};
    pick_hidx = {PD_HAZ_W{1'b0}};
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      if (head_rd_hit[i]) begin
        head_rd_next = head_rd_next | slot_next_q[i];
      end
      if (head_wr_hit[i]) begin
        head_wr_next = head_wr_next | slot_next_q[i];
      end
      if (pick_onehot[i]) begin
        pick_hidx = pick_hidx | slot_hidx_q[i];
      end
    end
  end

  assign promote_rd   = |head_rd_hit;
  assign promote_wr   = |head_wr_hit;
  assign head_rd_last = |(head_rd_hit & slot_tail_q);
  assign head_wr_last = |(head_wr_hit & slot_tail_q);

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

  always @* begin : successors
    integer i;
    for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
      successor[i] = (promote_rd && !head_rd_last && (head_rd_next == i[PD_PARK_W-1:0])) ||
          (promote_wr && !head_wr_last && (head_wr_next == i[PD_PARK_W-1:0]));
    end
  end

  // round-robin pick of ready slots
  assign ready_above = slot_ready_q & pick_above_q;
  assign pick_onehot = (|ready_above) ? lowest_onehot(ready_above) : lowest_onehot(slot_ready_q);
  assign pick_slot = onehot_index(pick_onehot);
  assign pick_vld = !mem_stop && (|slot_ready_q);

  assign pick_above_next = any_below(pick_onehot);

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
      park_head_q   <= park_vld && !park_ready && new_head;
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
      slot_tail_q  <= {PD_PARK_DEPTH{1'b0}};
      pick_above_q <= {PD_PARK_DEPTH{1'b1}};
    end else begin
      for (i = 0; i < PD_PARK_DEPTH; i = i + 1) begin
        if (park_vld && park_onehot[i]) begin
          slot_wait_q[i]  <= !park_ready;
          slot_ready_q[i] <= park_ready;
          slot_tail_q[i]  <= !park_ready;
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
      if (append && tail_hit[i]) begin
        slot_next_q[i] <= park_slot;
      end
    end
  end

  // re-injection
  pd_ram_1r1w #(
      .DEPTH(PD_PARK_DEPTH),
      .WIDTH(PD_LD_W)
  ) u_desc (
      .clk  (clk),
      .we   (park_vld),
      .waddr(park_slot),
      .wdata(park_desc),
      .re   (pick_vld),
      .raddr(pick_slot),
      .rdata(reinj_desc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reinj_vld_s1 <= 1'b0;
      reinj_vld    <= 1'b0;
    end else begin
      reinj_vld_s1 <= pick_vld;
      reinj_vld    <= reinj_vld_s1;
    end
  end

  always @(posedge clk) begin
    reinj_hidx_s1 <= pick_hidx;
    reinj_hidx    <= reinj_hidx_s1;
  end

endmodule
