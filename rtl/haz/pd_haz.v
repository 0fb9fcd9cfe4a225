module pd_haz (
    clk,
    rst_n,
    qos_gnt_vld,
    qos_gnt_desc,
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
    mem_b_hidx
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  `include "pd_haz.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam INQ_DEPTH = 8;
  localparam INQ_CNT_W = 4;
  localparam INQ_W = PD_LD_W + HAZ_SET_W;
  localparam [INQ_CNT_W-1:0] INQ_STOP_LEVEL = INQ_DEPTH - PD_STOP_SLACK;
  localparam FOLD_W = HAZ_FOLDS * HAZ_SET_W;

  input wire clk;
  input wire rst_n;
  input wire qos_gnt_vld;
  input wire [PD_LD_W-1:0] qos_gnt_desc;
  output reg haz_stop;
  output wire haz_nxt_vld;
  output wire haz_nxt_shared;
  output wire [PD_CLINE_W-1:0] haz_nxt_line;
  output reg haz_iss_vld;
  output reg [PD_LD_W-1:0] haz_iss_desc;
  output reg [PD_HAZ_W-1:0] haz_iss_hidx;
  input wire sf_stop;
  input wire bg_wb_vld;
  input wire [PD_LD_W-1:0] bg_wb_desc;
  input wire [PD_HAZ_W-1:0] bg_wb_hidx;
  output wire haz_wb_take;
  input wire mem_r_vld;
  input wire [PD_HAZ_W-1:0] mem_r_hidx;
  input wire mem_b_vld;
  input wire [PD_HAZ_W-1:0] mem_b_hidx;

  reg                  req_vld_s1;
  reg                  recheck_s1;
  reg  [PD_PARK_W-1:0] slot_s1;
  reg  [  PD_LD_W-1:0] req_desc_s1;
  reg  [HAZ_SET_W-1:0] set_s1;
  reg                  req_vld_s2;
  reg                  recheck_s2;
  reg  [PD_PARK_W-1:0] slot_s2;
  reg  [  PD_LD_W-1:0] req_desc_s2;
  reg  [HAZ_SET_W-1:0] set_s2;

  wire [HAZ_SET_W-1:0] gnt_set;
  wire                 inq_push;
  wire                 inq_pop;
  wire [    INQ_W-1:0] inq_head;
  wire                 inq_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire                 inq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [INQ_CNT_W-1:0] inq_count;
  wire [INQ_CNT_W-1:0] inq_count_next;

  wire                 lookup_open;
  wire                 grant_direct;
  wire                 lookup_vld;
  wire [  PD_LD_W-1:0] lookup_desc;
  wire [HAZ_SET_W-1:0] lookup_set;

  wire [HAZ_TAG_W-1:0] tag_s2;
  wire                 hit_s2;
  wire [HAZ_WAY_W-1:0] hit_way_s2;
  wire                 full_s2;
  wire                 spare_s2;
  wire [HAZ_WAY_W-1:0] free_way_s2;
  wire [ HAZ_WAYS-1:0] waiting_s2;
  wire                 queued_s2;
  wire [HAZ_WAY_W-1:0] way_s2;
  wire [ PD_HAZ_W-1:0] hidx_s2;
  wire [ HAZ_WAYS-1:0] handover_rd_way;
  wire [ HAZ_WAYS-1:0] handover_wr_way;
  wire                 handover_rd_s2;
  wire                 handover_wr_s2;
  wire                 queue_s2;
  wire                 decide_s2;
  wire                 join_s2;
  wire                 first_wait_s2;
  wire                 takeover_s2;
  wire                 alloc_s2;
  wire                 holder_s2;
  wire                 direct_s2;
  wire                 enqueue_s2;
  wire                 requeue_s2;
  wire                 unlink_s2;
  wire                 room_s2;

  wire                 park_vld;
  wire                 promote_rd;
  wire                 promote_wr;
  wire                 free_rd;
  wire                 free_wr;
  reg                  wake_rd_q;
  reg                  wake_wr_q;
  reg  [HAZ_SET_W-1:0] wake_rd_set_q;
  reg  [HAZ_SET_W-1:0] wake_wr_set_q;
  wire                 reinj_vld;
  wire [  PD_LD_W-1:0] reinj_desc;
  wire [ PD_HAZ_W-1:0] reinj_hidx;
  wire                 chk_vld;
  wire [HAZ_SET_W-1:0] chk_set;
  wire [PD_PARK_W-1:0] chk_slot;
  wire [  PD_LD_W-1:0] nxt_desc;
  reg                  wb_wait_q;
  wire                 pick_hold;

  function [HAZ_SET_W-1:0] set_of;
    input [PD_CLINE_W-1:0] line;
    reg [FOLD_W-1:0] padded;
    integer k;
    begin
      padded = {FOLD_W{1'b0}};
      padded[PD_CLINE_W-1:0] = line;
      set_of = {HAZ_SET_W{1'b0}};
      for (k = 0; k < HAZ_FOLDS; k = k + 1) begin
        set_of = set_of ^ padded[k*HAZ_SET_W+:HAZ_SET_W];
      end
    end
  endfunction

  // input queue
  // the set is folded as a grant arrives and travels with it, so the tag read
  // address is a select of registered sets.
  assign gnt_set = set_of(qos_gnt_desc[PD_LD_CLINE_LSB+:PD_CLINE_W]);

  pd_fifo #(
      .DEPTH(INQ_DEPTH),
      .WIDTH(INQ_W)
  ) u_inq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inq_push),
      .push_data({gnt_set, qos_gnt_desc}),
      .pop      (inq_pop),
      .pop_data (inq_head),
      .empty    (inq_empty),
      .full     (inq_full),
      .count    (inq_count)
  );

  // lookup select
  // a set waiter coming back from the park buffer goes ahead of new grants
  assign lookup_open = !chk_vld;
  assign inq_pop = lookup_open && !inq_empty;
  assign grant_direct = lookup_open && inq_empty && qos_gnt_vld;
  assign inq_push = qos_gnt_vld && !grant_direct;
  assign lookup_vld = chk_vld || inq_pop || grant_direct;
  assign lookup_desc = chk_vld ? reinj_desc : !inq_empty ? inq_head[PD_LD_W-1:0] : qos_gnt_desc;
  assign lookup_set = chk_vld ? chk_set : !inq_empty ? inq_head[INQ_W-1:PD_LD_W] : gnt_set;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_vld_s1 <= 1'b0;
      recheck_s1 <= 1'b0;
      req_vld_s2 <= 1'b0;
      recheck_s2 <= 1'b0;
    end else begin
      req_vld_s1 <= lookup_vld;
      recheck_s1 <= chk_vld;
      req_vld_s2 <= req_vld_s1;
      recheck_s2 <= recheck_s1;
    end
  end

  always @(posedge clk) begin
    req_desc_s1 <= lookup_desc;
    set_s1      <= lookup_set;
    slot_s1     <= chk_slot;
    req_desc_s2 <= req_desc_s1;
    set_s2      <= set_s1;
    slot_s2     <= slot_s1;
  end

  // tag check
  assign tag_s2 = req_desc_s2[PD_LD_CLINE_LSB+HAZ_SET_W+:HAZ_TAG_W];

  pd_haz_tbl u_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_vld    (lookup_vld),
      .lookup_set    (lookup_set),
      .row_set       (set_s1),
      .check_vld     (req_vld_s2),
      .check_set     (set_s2),
      .check_tag     (tag_s2),
      .check_hit     (hit_s2),
      .check_hit_way (hit_way_s2),
      .check_full    (full_s2),
      .check_spare   (spare_s2),
      .check_free_way(free_way_s2),
      .alloc_vld     (alloc_s2),
      .alloc_way     (free_way_s2),
      .free_rd_vld   (free_rd),
      .free_rd_hidx  (mem_r_hidx),
      .free_wr_vld   (free_wr),
      .free_wr_hidx  (mem_b_hidx)
  );

  // decision
  genvar way;
  generate
    for (way = 0; way < HAZ_WAYS; way = way + 1) begin : g_handover
      localparam [HAZ_WAY_W-1:0] WAY_ID = way;
      assign handover_rd_way[way] = mem_r_vld && (mem_r_hidx == {set_s2, WAY_ID});
      assign handover_wr_way[way] = mem_b_vld && (mem_b_hidx == {set_s2, WAY_ID});
    end
  endgenerate

  // a new request to a set that has waiters queues behind them even when it
  // hits, so requests to one set leave the queue in arrival order.
  assign queue_s2 = req_vld_s2 && ((queued_s2 && !recheck_s2) || (!hit_s2 && full_s2));
  assign decide_s2 = req_vld_s2 && !queue_s2;
  assign handover_rd_s2 = handover_rd_way[hit_way_s2];
  assign handover_wr_s2 = handover_wr_way[hit_way_s2];
  assign join_s2 = decide_s2 && hit_s2 && waiting_s2[hit_way_s2];
  assign takeover_s2 = decide_s2 && hit_s2 && !waiting_s2[hit_way_s2] &&
      (handover_rd_s2 || handover_wr_s2);
  assign first_wait_s2 = decide_s2 && hit_s2 && !waiting_s2[hit_way_s2] &&
      !handover_rd_s2 && !handover_wr_s2;
  assign alloc_s2 = decide_s2 && !hit_s2;
  assign holder_s2 = takeover_s2 || alloc_s2;
  assign direct_s2 = holder_s2 && !sf_stop && !reinj_vld && !haz_wb_take;
  assign enqueue_s2 = queue_s2 && !recheck_s2;
  assign requeue_s2 = queue_s2 && recheck_s2;
  assign unlink_s2 = decide_s2 && recheck_s2;
  assign park_vld = join_s2 || first_wait_s2 || (holder_s2 && !direct_s2) || enqueue_s2;
  assign way_s2 = hit_s2 ? hit_way_s2 : free_way_s2;
  assign hidx_s2 = {set_s2, way_s2};

  // the next set waiter is sent for a recheck when a way stays free
  assign room_s2 = hit_s2 ? !full_s2 : spare_s2;

  // retirement
  // a retiring entry with no waiter is freed, unless the request in the check
  // stage hit it this cycle and takes it over.
  assign free_rd = mem_r_vld && !promote_rd && !(takeover_s2 && handover_rd_s2);
  assign free_wr = mem_b_vld && !promote_wr && !(takeover_s2 && handover_wr_s2);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wake_rd_q <= 1'b0;
      wake_wr_q <= 1'b0;
    end else begin
      wake_rd_q <= free_rd;
      wake_wr_q <= free_wr;
    end
  end

  always @(posedge clk) begin
    wake_rd_set_q <= mem_r_hidx[PD_HAZ_W-1:HAZ_WAY_W];
    wake_wr_set_q <= mem_b_hidx[PD_HAZ_W-1:HAZ_WAY_W];
  end

  pd_haz_park u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_vld      (park_vld),
      .park_ready    (holder_s2),
      .park_queue    (enqueue_s2),
      .park_way      (way_s2),
      .park_desc     (req_desc_s2),
      .check_set     (set_s2),
      .row_set       (set_s1),
      .check_waiting (waiting_s2),
      .check_queued  (queued_s2),
      .reuse_vld     (recheck_s2),
      .reuse_slot    (slot_s2),
      .unlink_vld    (unlink_s2),
      .requeue_vld   (requeue_s2),
      .unlink_room   (room_s2),
      .retire_rd_vld (mem_r_vld),
      .retire_rd_hidx(mem_r_hidx),
      .retire_wr_vld (mem_b_vld),
      .retire_wr_hidx(mem_b_hidx),
      .promote_rd    (promote_rd),
      .promote_wr    (promote_wr),
      .wake_rd_vld   (wake_rd_q),
      .wake_rd_set   (wake_rd_set_q),
      .wake_wr_vld   (wake_wr_q),
      .wake_wr_set   (wake_wr_set_q),
      .pick_hold     (pick_hold),
      .reinj_vld     (reinj_vld),
      .reinj_desc    (reinj_desc),
      .reinj_hidx    (reinj_hidx),
      .chk_vld       (chk_vld),
      .chk_set       (chk_set),
      .chk_slot      (chk_slot)
  );

  // stop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_stop <= 1'b0;
    end else begin
      haz_stop <= inq_count_next >= INQ_STOP_LEVEL;
    end
  end

  assign inq_count_next = inq_count + {{(INQ_CNT_W - 1) {1'b0}}, inq_push} -
      {{(INQ_CNT_W - 1) {1'b0}}, inq_pop};

  // issue
  // re-injected requests own the issue port, then a scrub write-back. The
  // request in the check stage is parked as ready when it loses. A write-back
  // is issued on the entry its scrub read still holds, so it needs no lookup
  // and no park slot.
  assign haz_wb_take = bg_wb_vld && !sf_stop && !reinj_vld;

  // a write-back that lost the issue port holds the pick of ready slots, so
  // the two re-injections already picked drain and it goes within 3 cycles.
  // Without this, displaced holders re-parked as ready keep re-injection busy
  // every cycle of a saturated lane.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_wait_q <= 1'b0;
    end else begin
      wb_wait_q <= bg_wb_vld && !haz_wb_take;
    end
  end

  assign pick_hold = sf_stop || wb_wait_q;

  assign nxt_desc = reinj_vld ? reinj_desc : haz_wb_take ? bg_wb_desc : req_desc_s2;
  assign haz_nxt_vld = reinj_vld || haz_wb_take || req_vld_s2;
  assign haz_nxt_shared = nxt_desc[PD_LD_SHARED];
  assign haz_nxt_line = nxt_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_iss_vld <= 1'b0;
    end else begin
      haz_iss_vld <= reinj_vld || haz_wb_take || direct_s2;
    end
  end

  always @(posedge clk) begin
    haz_iss_desc <= nxt_desc;
    haz_iss_hidx <= reinj_vld ? reinj_hidx : haz_wb_take ? bg_wb_hidx : hidx_s2;
  end

endmodule
