module pd_haz (
    clk,
    rst_n,
    qos_gnt_vld,
    qos_gnt_desc,
    haz_stop,
    haz_iss_vld,
    haz_iss_desc,
    haz_iss_hidx,
    mem_stop,
    haz_pass_vld,
    haz_pass_src,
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
  localparam [INQ_CNT_W-1:0] INQ_STOP_LEVEL = INQ_DEPTH - PD_STOP_SLACK;

  input wire clk;
  input wire rst_n;
  input wire qos_gnt_vld;
  input wire [PD_LD_W-1:0] qos_gnt_desc;
  output reg haz_stop;
  output reg haz_iss_vld;
  output reg [PD_LD_W-1:0] haz_iss_desc;
  output reg [PD_HAZ_W-1:0] haz_iss_hidx;
  input wire mem_stop;
  output reg haz_pass_vld;
  output reg [PD_SRC_W-1:0] haz_pass_src;
  input wire mem_r_vld;
  input wire [PD_HAZ_W-1:0] mem_r_hidx;
  input wire mem_b_vld;
  input wire [PD_HAZ_W-1:0] mem_b_hidx;

  reg                    req_vld_s1;
  reg                    req_blocker_s1;
  reg  [    PD_LD_W-1:0] req_desc_s1;
  reg  [  HAZ_SET_W-1:0] set_s1;
  reg                    req_vld_s2;
  reg                    req_blocker_s2;
  reg  [    PD_LD_W-1:0] req_desc_s2;
  reg                    retry_vld_q;
  reg                    retry_blocker_q;
  reg  [    PD_LD_W-1:0] retry_desc_q;
  reg                    blocked_q;

  wire                   inq_push;
  wire                   inq_pop;
  wire [    PD_LD_W-1:0] inq_head;
  wire                   inq_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire                   inq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  INQ_CNT_W-1:0] inq_count;
  wire [  INQ_CNT_W-1:0] inq_count_next;

  wire                   lookup_open;
  wire                   grant_direct;
  wire                   lookup_vld;
  wire                   lookup_blocker;
  wire [    PD_LD_W-1:0] lookup_desc;
  wire [2*HAZ_SET_W-1:0] lookup_line;
  wire [  HAZ_SET_W-1:0] lookup_set;

  reg  [  HAZ_SET_W-1:0] set_s2;
  wire [  HAZ_TAG_W-1:0] tag_s2;
  wire                   hit_s2;
  wire [  HAZ_WAY_W-1:0] hit_way_s2;
  wire                   full_s2;
  wire [  HAZ_WAY_W-1:0] free_way_s2;
  wire [   HAZ_WAYS-1:0] waiting_s2;
  wire [  HAZ_WAY_W-1:0] way_s2;
  wire [   PD_HAZ_W-1:0] hidx_s2;
  wire                   decide_s2;
  wire [   HAZ_WAYS-1:0] handover_rd_way;
  wire [   HAZ_WAYS-1:0] handover_wr_way;
  wire                   handover_rd_s2;
  wire                   handover_wr_s2;
  wire                   join_s2;
  wire                   first_wait_s2;
  wire                   takeover_s2;
  wire                   alloc_s2;
  wire                   set_full_s2;
  wire                   holder_s2;
  wire                   direct_s2;
  wire                   retry_s2;
  wire                   blocked_next;

  wire                   park_vld;
  wire                   promote_rd;
  wire                   promote_wr;
  wire                   free_rd;
  wire                   free_wr;
  wire                   reinj_vld;
  wire [    PD_LD_W-1:0] reinj_desc;
  wire [   PD_HAZ_W-1:0] reinj_hidx;

  // input queue
  // grants queue here only while a retry holds the lookup slot or a full set
  // blocks the lane, and haz_stop bounds how many arrive.
  pd_fifo #(
      .DEPTH(INQ_DEPTH),
      .WIDTH(PD_LD_W)
  ) u_inq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inq_push),
      .push_data(qos_gnt_desc),
      .pop      (inq_pop),
      .pop_data (inq_head),
      .empty    (inq_empty),
      .full     (inq_full),
      .count    (inq_count)
  );

  // lookup select
  assign lookup_open = !retry_vld_q && !blocked_q;
  assign inq_pop = lookup_open && !inq_empty;
  assign grant_direct = lookup_open && inq_empty && qos_gnt_vld;
  assign inq_push = qos_gnt_vld && !grant_direct;
  assign lookup_vld = retry_vld_q || inq_pop || grant_direct;
  assign lookup_blocker = retry_vld_q && retry_blocker_q;
  assign lookup_desc = retry_vld_q ? retry_desc_q : !inq_empty ? inq_head : qos_gnt_desc;
  assign lookup_line = lookup_desc[PD_LD_CLINE_LSB+:2*HAZ_SET_W];
  assign lookup_set = lookup_line[HAZ_SET_W-1:0] ^ lookup_line[2*HAZ_SET_W-1:HAZ_SET_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_vld_s1     <= 1'b0;
      req_blocker_s1 <= 1'b0;
      req_vld_s2     <= 1'b0;
      req_blocker_s2 <= 1'b0;
    end else begin
      req_vld_s1     <= lookup_vld;
      req_blocker_s1 <= lookup_blocker;
      req_vld_s2     <= req_vld_s1;
      req_blocker_s2 <= req_blocker_s1;
    end
  end

  always @(posedge clk) begin
    req_desc_s1 <= lookup_desc;
    set_s1      <= lookup_set;
    req_desc_s2 <= req_desc_s1;
    set_s2      <= set_s1;
  end

  // tag check
  assign tag_s2 = req_desc_s2[PD_LD_CLINE_LSB+HAZ_SET_W+:HAZ_TAG_W];

  pd_haz_tbl u_tbl (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_vld    (lookup_vld),
      .lookup_set    (lookup_set),
      .row_set       (set_s1),
      .check_vld     (decide_s2),
      .check_set     (set_s2),
      .check_tag     (tag_s2),
      .check_hit     (hit_s2),
      .check_hit_way (hit_way_s2),
      .check_full    (full_s2),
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

  // while a full set blocks the lane, only the blocked request is decided and
  // every other one goes round the retry loop, which keeps arrival order.
  assign decide_s2 = req_vld_s2 && (!blocked_q || req_blocker_s2);
  assign handover_rd_s2 = handover_rd_way[hit_way_s2];
  assign handover_wr_s2 = handover_wr_way[hit_way_s2];
  assign join_s2 = decide_s2 && hit_s2 && waiting_s2[hit_way_s2];
  assign takeover_s2 = decide_s2 && hit_s2 && !waiting_s2[hit_way_s2] &&
      (handover_rd_s2 || handover_wr_s2);
  assign first_wait_s2 = decide_s2 && hit_s2 && !waiting_s2[hit_way_s2] &&
      !handover_rd_s2 && !handover_wr_s2;
  assign alloc_s2 = decide_s2 && !hit_s2 && !full_s2;
  assign set_full_s2 = decide_s2 && !hit_s2 && full_s2;
  assign holder_s2 = takeover_s2 || alloc_s2;
  assign direct_s2 = holder_s2 && !mem_stop && !reinj_vld;
  assign park_vld = join_s2 || first_wait_s2 || (holder_s2 && !direct_s2);
  assign way_s2 = hit_s2 ? hit_way_s2 : free_way_s2;
  assign hidx_s2 = {set_s2, way_s2};
  assign retry_s2 = (req_vld_s2 && !decide_s2) || set_full_s2;
  assign blocked_next = set_full_s2 || (blocked_q && !(decide_s2 && req_blocker_s2));

  // retirement
  // a retiring entry with no waiter is freed, unless the request in the check
  // stage hit it this cycle and takes it over.
  assign free_rd = mem_r_vld && !promote_rd && !(takeover_s2 && handover_rd_s2);
  assign free_wr = mem_b_vld && !promote_wr && !(takeover_s2 && handover_wr_s2);

  pd_haz_park u_park (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_vld      (park_vld),
      .park_ready    (holder_s2),
      .park_way      (way_s2),
      .park_desc     (req_desc_s2),
      .check_set     (set_s2),
      .row_set       (set_s1),
      .check_waiting (waiting_s2),
      .retire_rd_vld (mem_r_vld),
      .retire_rd_hidx(mem_r_hidx),
      .retire_wr_vld (mem_b_vld),
      .retire_wr_hidx(mem_b_hidx),
      .promote_rd    (promote_rd),
      .promote_wr    (promote_wr),
      .mem_stop      (mem_stop),
      .reinj_vld     (reinj_vld),
      .reinj_desc    (reinj_desc),
      .reinj_hidx    (reinj_hidx)
  );

  // retry loop and stop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_vld_q     <= 1'b0;
      retry_blocker_q <= 1'b0;
      blocked_q       <= 1'b0;
      haz_stop        <= 1'b0;
    end else begin
      retry_vld_q     <= retry_s2;
      retry_blocker_q <= set_full_s2;
      blocked_q       <= blocked_next;
      haz_stop        <= blocked_next || (inq_count_next >= INQ_STOP_LEVEL);
    end
  end

  always @(posedge clk) begin
    retry_desc_q <= req_desc_s2;
  end

  assign inq_count_next = inq_count + {{(INQ_CNT_W - 1) {1'b0}}, inq_push} -
      {{(INQ_CNT_W - 1) {1'b0}}, inq_pop};

  // issue
  // re-injected requests own the issue port. The request in the check stage
  // is parked as ready when it loses.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_iss_vld <= 1'b0;
    end else begin
      haz_iss_vld <= reinj_vld || direct_s2;
    end
  end

  always @(posedge clk) begin
    haz_iss_desc <= reinj_vld ? reinj_desc : req_desc_s2;
    haz_iss_hidx <= reinj_vld ? reinj_hidx : hidx_s2;
  end

  // pass marks
  // the pass follows the issue by a cycle on flops of its own, because the
  // park counters in pd_qos are too far from the check stage. A later release
  // of a reservation keeps the park quota safe.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_pass_vld <= 1'b0;
    end else begin
      haz_pass_vld <= haz_iss_vld;
    end
  end

  always @(posedge clk) begin
    haz_pass_src <= haz_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W];
  end

endmodule
