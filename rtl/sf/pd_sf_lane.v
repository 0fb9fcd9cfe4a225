module pd_sf_lane (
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
    hin_port_rst,
    walk_go,
    walk_kind,
    walk_block,
    walk_hosts,
    walk_done,
    walk_held,
    sweep_hold,
    sweep_hold_end
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SET_W = PD_SF_SET_W;
  localparam WAYS = PD_SF_WAYS;
  localparam WAY_W = PD_SF_WAY_W;
  localparam ROW_W = PD_SF_ROW_W;
  localparam LOP_W = 3;
  localparam INQ_DEPTH = 8;
  localparam INQ_CNT_W = 4;
  localparam INQ_W = PD_LD_W + PD_HAZ_W;
  localparam [31:0] LAST_SET = PD_SF_SETS - 1;
  localparam KIND_W = PD_SF_WALK_W;
  localparam [KIND_W-1:0] KIND_CLEAR = PD_SF_WALK_CLEAR;
  localparam WAIT_W = PD_SF_WALK_WAIT_W;
  localparam [WAIT_W-1:0] WALK_WAIT = PD_SF_WALK_WAIT;
  // pd_haz issues up to three requests after sf_stop rises
  localparam [INQ_CNT_W-1:0] INQ_STOP_LEVEL = INQ_DEPTH - 3;

  input wire clk;
  input wire rst_n;
  input wire haz_nxt_vld;
  input wire haz_nxt_shared;
  input wire [PD_CLINE_W-1:0] haz_nxt_line;
  input wire haz_iss_vld;
  input wire [PD_LD_W-1:0] haz_iss_desc;
  input wire [PD_HAZ_W-1:0] haz_iss_hidx;
  output reg sf_stop;
  output wire sf_iss_vld;
  output wire [PD_LD_W-1:0] sf_iss_desc;
  output wire [PD_HAZ_W-1:0] sf_iss_hidx;
  input wire mem_stop;
  output reg sf_pass_vld;
  output reg [PD_SRC_W-1:0] sf_pass_src;
  output wire lane_q_vld;
  output wire [PD_CLINE_W-1:0] lane_q_line;
  output wire [SET_W-1:0] lane_q_set;
  input wire trk_hit;
  input wire [PD_TRK_ID_W-1:0] trk_hit_id;
  input wire [WAYS-1:0] trk_way_pend;
  input wire trk_free_ok;
  input wire [PD_TRK_ID_W-1:0] trk_free_id;
  output wire lane_alloc_vld;
  output wire [PD_CLINE_W-1:0] lane_alloc_line;
  output wire [SET_W-1:0] lane_alloc_set;
  output wire [WAY_W-1:0] lane_alloc_way;
  output wire lane_alloc_wr;
  output wire [PD_HOSTS-1:0] lane_alloc_mask;
  input wire trk_rel_vld;
  input wire [PD_TRK_ID_W-1:0] trk_rel_id;
  output wire lane_alloc_sweep;
  input wire [PD_HOSTS-1:0] hin_port_rst;
  input wire walk_go;
  input wire [KIND_W-1:0] walk_kind;
  input wire [PD_BLK_W-1:0] walk_block;
  input wire [PD_HOSTS-1:0] walk_hosts;
  output reg walk_done;
  output wire walk_held;
  input wire sweep_hold;
  input wire sweep_hold_end;

  reg                    sweep_q;
  reg  [      SET_W-1:0] sweep_set_q;

  reg                    walk_act_q;
  reg  [      SET_W-1:0] walk_set_q;
  reg                    walk_fly_q;
  reg  [     WAIT_W-1:0] walk_wait_q;
  reg                    walk_f1_q;
  reg                    walk_s2;
  reg  [       WAYS-1:0] walk_todo_q;
  wire [       WAYS-1:0] walk_left;
  wire                   walk_want;
  wire                   walk_force;
  wire                   walk_read;
  wire                   walk_next;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire                   walk_blocked;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   walk_we;
  wire [      ROW_W-1:0] walk_wdata;
  wire                   walk_alloc_vld;
  wire [ PD_CLINE_W-1:0] walk_alloc_line;
  wire [      WAY_W-1:0] walk_alloc_way;
  wire                   walk_alloc_wr;
  wire [   PD_HOSTS-1:0] walk_alloc_mask;
  wire                   next_shared;
  wire [   PD_HOSTS-1:0] walk_hosts_now;
  wire                   filter_we;
  wire [      ROW_W-1:0] filter_wdata;

  wire                   inq_push;
  wire                   inq_pop;
  wire [      INQ_W-1:0] inq_head;
  wire                   inq_empty;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire                   inq_full;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  INQ_CNT_W-1:0] inq_count;
  wire [  INQ_CNT_W-1:0] inq_count_next;
  wire [    PD_LD_W-1:0] head_desc;
  wire [   PD_HAZ_W-1:0] head_hidx;
  wire                   head_shared;
  wire                   head_private;
  wire                   arr_shared;
  wire                   arr_private;

  wire                   reinj_vld;
  wire                   reinj_decided;
  wire                   reinj_retry;
  wire                   reinj_acked;
  wire [    PD_LD_W-1:0] reinj_desc;
  wire [   PD_HAZ_W-1:0] reinj_hidx;
  wire                   reinj_filter;
  wire                   reinj_issue;

  wire                   read_reinj;
  wire                   read_head;
  wire                   read_next;
  wire [ PD_CLINE_W-1:0] read_line;
  wire [      SET_W-1:0] read_set;
  wire [      ROW_W-1:0] ram_rdata;
  wire                   ram_we;

  reg                    f1r_vld_q;
  reg  [    PD_LD_W-1:0] f1r_desc_q;
  reg  [   PD_HAZ_W-1:0] f1r_hidx_q;
  reg                    f1r_acked_q;
  reg                    next_read_q;
  wire                   arr_filter;
  wire                   f1_vld;
  wire [    PD_LD_W-1:0] f1_desc;
  wire [   PD_HAZ_W-1:0] f1_hidx;
  wire                   f1_acked;
  wire [ PD_CLINE_W-1:0] f1_line;
  wire [      SET_W-1:0] f1_set;
  wire [   PD_SRC_W-1:0] f1_src;
  wire [  PD_HOST_W-1:0] f1_owner_id;
  wire [      LOP_W-1:0] f1_op;
  wire                   f1_host_req;
  wire                   f1_rd;
  wire                   f1_wr;
  wire [   PD_HOSTS-1:0] f1_host;
  wire [   PD_HOSTS-1:0] f1_owner;

  reg                    req_vld_s2;
  reg  [    PD_LD_W-1:0] desc_s2;
  reg  [   PD_HAZ_W-1:0] hidx_s2;
  reg  [ PD_CLINE_W-1:0] line_s2;
  reg  [      SET_W-1:0] set_s2;
  reg                    rd_s2;
  reg                    wr_s2;
  reg  [   PD_HOSTS-1:0] host_s2;
  reg  [   PD_HOSTS-1:0] owner_s2;
  reg  [   PD_HOSTS-1:0] install_s2;
  reg                    owner_snoop_s2;
  reg                    same_set_s2;
  reg                    bypass_s2;
  reg  [      ROW_W-1:0] bypass_row_s2;
  wire [      ROW_W-1:0] row_s2;

  reg                    wr1_vld_q;
  reg  [      SET_W-1:0] wr1_set_q;
  reg  [      ROW_W-1:0] wr1_row_q;
  reg                    alloc_vld_q;
  reg  [PD_TRK_ID_W-1:0] alloc_id_q;
  reg  [ PD_CLINE_W-1:0] alloc_line_q;
  reg  [      WAY_W-1:0] alloc_way_q;
  reg                    alloc_wr_q;
  reg                    rel_vld_q;
  reg  [PD_TRK_ID_W-1:0] rel_id_q;

  wire                   hit_fresh;
  wire                   prev_hit;
  wire                   match;
  wire [PD_TRK_ID_W-1:0] match_id;
  wire [       WAYS-1:0] way_pend;
  wire                   pass;
  wire                   park_entry;
  wire                   park_full;
  wire                   park_own;
  wire [PD_TRK_ID_W-1:0] park_id;
  wire                   row_we;
  wire [      ROW_W-1:0] row_wdata;
  wire                   req_alloc_vld;
  wire [ PD_CLINE_W-1:0] req_alloc_line;
  wire [      WAY_W-1:0] req_alloc_way;
  wire                   req_alloc_wr;
  wire [   PD_HOSTS-1:0] req_alloc_mask;
  wire                   out_open;
  wire                   to_out;
  wire                   park_decided;
  wire                   park_vld;
  wire                   park_ready;
  wire                   req_free_ok;

  reg                    out_vld_q;
  reg  [    PD_LD_W-1:0] out_desc_q;
  reg  [   PD_HAZ_W-1:0] out_hidx_q;
  wire                   iss_head;
  wire                   iss_arr;

  function [SET_W-1:0] set_of;
    input [PD_CLINE_W-1:0] line;
    begin
      set_of = line[SET_W-1:0] ^ line[2*SET_W-1:SET_W] ^ line[3*SET_W-1:2*SET_W] ^
          {{(SET_W - 1) {1'b0}}, line[PD_CLINE_W-1]};
    end
  endfunction

  // filter clear after reset
  // The sweep owns the write port, so no read is granted and sf_stop stays
  // high until every row is zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q     <= 1'b1;
      sweep_set_q <= {SET_W{1'b0}};
    end else if (sweep_q) begin
      sweep_set_q <= sweep_set_q + 1'b1;
      sweep_q     <= (sweep_set_q != LAST_SET[SET_W-1:0]);
    end
  end

  // input queue
  pd_fifo #(
      .DEPTH(INQ_DEPTH),
      .WIDTH(INQ_W)
  ) u_inq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (inq_push),
      .push_data({haz_iss_hidx, haz_iss_desc}),
      .pop      (inq_pop),
      .pop_data (inq_head),
      .empty    (inq_empty),
      .full     (inq_full),
      .count    (inq_count)
  );

  assign head_desc = inq_head[PD_LD_W-1:0];
  assign head_hidx = inq_head[PD_LD_W+:PD_HAZ_W];
  assign head_shared = !inq_empty && head_desc[PD_LD_SHARED];
  assign head_private = !inq_empty && !head_desc[PD_LD_SHARED];
  assign arr_shared = haz_iss_vld && haz_iss_desc[PD_LD_SHARED];
  assign arr_private = haz_iss_vld && !haz_iss_desc[PD_LD_SHARED];

  // walk steps
  // A step reads the set, decides at f2 and only then lets the next read
  // go, so one step per lane is in flight.
  assign walk_want = walk_act_q && !walk_fly_q && !sweep_q;
  assign walk_force = walk_want && (walk_wait_q == WALK_WAIT);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_act_q  <= 1'b0;
      walk_set_q  <= {SET_W{1'b0}};
      walk_fly_q  <= 1'b0;
      walk_wait_q <= {WAIT_W{1'b0}};
      walk_f1_q   <= 1'b0;
      walk_s2     <= 1'b0;
      walk_done   <= 1'b0;
    end else begin
      walk_f1_q  <= walk_read;
      walk_s2    <= walk_f1_q;
      walk_fly_q <= walk_read || walk_f1_q;
      walk_done  <= 1'b0;
      if (walk_go) begin
        walk_act_q <= 1'b1;
        walk_set_q <= {SET_W{1'b0}};
      end else if (walk_s2 && walk_next) begin
        walk_set_q <= walk_set_q + 1'b1;
        if (walk_set_q == LAST_SET[SET_W-1:0]) begin
          walk_act_q <= 1'b0;
          walk_done  <= 1'b1;
        end
      end
      if (walk_read || !walk_want) begin
        walk_wait_q <= {WAIT_W{1'b0}};
      end else if (!walk_force) begin
        walk_wait_q <= walk_wait_q + 1'b1;
      end
    end
  end

  // filter read port: re-injected waiter, shared queue head, pd_haz candidate,
  // walk step
  // A forced walk step holds the park picks, so re-injections stop within two
  // cycles and the step reads at most WALK_WAIT + 3 cycles after it asked.
  assign reinj_filter = reinj_vld && !reinj_decided;
  assign reinj_issue = reinj_vld && reinj_decided;
  assign next_shared = haz_nxt_vld && haz_nxt_shared;
  assign walk_read = walk_want && !reinj_filter && (walk_force || !(head_shared || next_shared));
  assign read_reinj = reinj_filter;
  assign read_head = !sweep_q && !reinj_filter && !walk_read && head_shared;
  assign read_next = !sweep_q && !reinj_filter && !walk_read && !head_shared && next_shared;
  assign read_line = reinj_filter ? reinj_desc[PD_LD_CLINE_LSB+:PD_CLINE_W] :
      head_shared ? head_desc[PD_LD_CLINE_LSB+:PD_CLINE_W] : haz_nxt_line;
  assign read_set = walk_read ? walk_set_q : set_of(read_line);

  assign ram_we = sweep_q || filter_we;

  pd_ram_1r1w #(
      .DEPTH(PD_SF_SETS),
      .WIDTH(ROW_W)
  ) u_filter (
      .clk  (clk),
      .we   (ram_we),
      .waddr(sweep_q ? sweep_set_q : set_s2),
      .wdata(filter_wdata & {ROW_W{!sweep_q}}),
      .re   (read_reinj || read_head || read_next || walk_read),
      .raddr(read_set),
      .rdata(ram_rdata)
  );

  // f1: requests whose read was made last cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f1r_vld_q   <= 1'b0;
      next_read_q <= 1'b0;
    end else begin
      f1r_vld_q   <= read_reinj || read_head;
      next_read_q <= read_next;
    end
  end

  always @(posedge clk) begin
    f1r_desc_q  <= reinj_filter ? reinj_desc : head_desc;
    f1r_hidx_q  <= reinj_filter ? reinj_hidx : head_hidx;
    f1r_acked_q <= reinj_filter && reinj_acked;
  end

  assign arr_filter = arr_shared && next_read_q;
  assign f1_vld = f1r_vld_q || arr_filter;
  assign f1_desc = f1r_vld_q ? f1r_desc_q : haz_iss_desc;
  assign f1_hidx = f1r_vld_q ? f1r_hidx_q : haz_iss_hidx;
  assign f1_acked = f1r_vld_q && f1r_acked_q;
  assign f1_line = f1_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
  assign f1_set = walk_f1_q ? walk_set_q : set_of(f1_line);

  assign lane_q_vld = f1_vld;
  assign lane_q_line = f1_line;
  assign lane_q_set = f1_set;

  // f1 request decode
  assign f1_src = f1_desc[PD_LD_SRC_LSB+:PD_SRC_W];
  assign f1_op = f1_desc[PD_LD_OP_LSB+:LOP_W];
  assign f1_owner_id = f1_desc[PD_LD_OWNER_LSB+:PD_HOST_W];
  assign f1_host_req = (f1_src < PD_SRC_BG);
  assign f1_rd = f1_host_req && (f1_op == PD_LOP_RD);
  assign f1_wr = f1_host_req && ((f1_op == PD_LOP_WR) || (f1_op == PD_LOP_PWR));
  assign f1_host = {{(PD_HOSTS - 1) {1'b0}}, f1_host_req} << f1_src[PD_HOST_W-1:0];
  assign f1_owner = {{(PD_HOSTS - 1) {1'b0}}, 1'b1} << f1_owner_id;

  // f2 registers
  // The RAM read missed the rows written in the two cycles before f2. The
  // older of them is matched and copied here, the newer is matched at f2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_vld_s2 <= 1'b0;
    end else begin
      req_vld_s2 <= f1_vld;
    end
  end

  always @(posedge clk) begin
    desc_s2 <= f1_desc;
    hidx_s2 <= f1_hidx;
    line_s2 <= f1_line;
    set_s2 <= f1_set;
    rd_s2 <= f1_rd;
    wr_s2 <= f1_wr;
    host_s2 <= f1_host;
    owner_s2 <= f1_owner;
    install_s2 <= f1_host | (f1_desc[PD_LD_OMH] ? f1_owner : {PD_HOSTS{1'b0}});
    owner_snoop_s2 <= f1_wr && f1_desc[PD_LD_OMH] && (f1_owner_id != f1_src[PD_HOST_W-1:0]) &&
        !f1_acked;
    same_set_s2 <= (req_vld_s2 || walk_s2) && (f1_set == set_s2);
    bypass_s2 <= wr1_vld_q && (f1_set == wr1_set_q);
    bypass_row_s2 <= wr1_row_q;
  end

  // f2 row and tracker result
  assign row_s2 = (same_set_s2 && wr1_vld_q) ? wr1_row_q : bypass_s2 ? bypass_row_s2 : ram_rdata;

  // the tracker compare of f1 did not see this lane's allocation of last
  // cycle, and a hit on the entry released last cycle is stale.
  assign hit_fresh = trk_hit && !(rel_vld_q && (trk_hit_id == rel_id_q));
  assign prev_hit = alloc_vld_q && same_set_s2 && (alloc_line_q == line_s2);
  assign match = hit_fresh || prev_hit;
  assign match_id = hit_fresh ? trk_hit_id : alloc_id_q;
  assign way_pend = trk_way_pend |
      ({{(WAYS - 1) {1'b0}}, alloc_vld_q && alloc_wr_q && same_set_s2} << alloc_way_q);

  // host requests leave free entries to a held-up sweep
  assign req_free_ok = trk_free_ok && !sweep_hold;

  pd_sf_lane_row u_row (
      .req_vld        (req_vld_s2),
      .req_rd         (rd_s2),
      .req_wr         (wr_s2),
      .req_line       (line_s2),
      .req_set        (set_s2),
      .req_host       (host_s2),
      .req_owner      (owner_s2),
      .req_install    (install_s2),
      .req_owner_snoop(owner_snoop_s2),
      .req_skip       (hin_port_rst),
      .row            (row_s2),
      .way_pend       (way_pend),
      .match          (match),
      .match_id       (match_id),
      .free_ok        (req_free_ok),
      .free_id        (trk_free_id),
      .pass           (pass),
      .park_entry     (park_entry),
      .park_full      (park_full),
      .park_own       (park_own),
      .park_id        (park_id),
      .row_we         (row_we),
      .row_wdata      (row_wdata),
      .alloc_vld      (req_alloc_vld),
      .alloc_line     (req_alloc_line),
      .alloc_way      (req_alloc_way),
      .alloc_wr       (req_alloc_wr),
      .alloc_mask     (req_alloc_mask)
  );

  // A host that has left reset keeps its bits, because a read after the reset
  // may have set them again.
  assign walk_hosts_now = (walk_kind == KIND_CLEAR) ? (walk_hosts & hin_port_rst) : walk_hosts;

  pd_sf_lane_walk u_walk (
      .walk_vld    (walk_s2),
      .walk_kind   (walk_kind),
      .walk_block  (walk_block),
      .walk_hosts  (walk_hosts_now),
      .walk_set    (set_s2),
      .walk_todo   (walk_todo_q),
      .row         (row_s2),
      .way_pend    (way_pend),
      .free_ok     (trk_free_ok),
      .walk_next   (walk_next),
      .walk_blocked(walk_blocked),
      .walk_held   (walk_held),
      .walk_left   (walk_left),
      .walk_we     (walk_we),
      .walk_wdata  (walk_wdata),
      .alloc_vld   (walk_alloc_vld),
      .alloc_line  (walk_alloc_line),
      .alloc_way   (walk_alloc_way),
      .alloc_wr    (walk_alloc_wr),
      .alloc_mask  (walk_alloc_mask)
  );

  // ways of the set still to sweep
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_todo_q <= {WAYS{1'b1}};
    end else if (walk_go || (walk_s2 && walk_next)) begin
      walk_todo_q <= {WAYS{1'b1}};
    end else if (walk_s2) begin
      walk_todo_q <= walk_left;
    end
  end

  // f2 result, a request or a walk step
  assign filter_we = row_we || walk_we;
  assign filter_wdata = walk_s2 ? walk_wdata : row_wdata;
  assign lane_alloc_vld = req_alloc_vld || walk_alloc_vld;
  assign lane_alloc_line = walk_s2 ? walk_alloc_line : req_alloc_line;
  assign lane_alloc_way = walk_s2 ? walk_alloc_way : req_alloc_way;
  assign lane_alloc_wr = walk_s2 ? walk_alloc_wr : req_alloc_wr;
  assign lane_alloc_mask = walk_s2 ? walk_alloc_mask : req_alloc_mask;
  assign lane_alloc_sweep = walk_alloc_vld;
  assign lane_alloc_set = set_s2;

  // last cycle's row write, allocation and release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr1_vld_q   <= 1'b0;
      alloc_vld_q <= 1'b0;
      rel_vld_q   <= 1'b0;
    end else begin
      wr1_vld_q   <= filter_we;
      alloc_vld_q <= lane_alloc_vld;
      rel_vld_q   <= trk_rel_vld;
    end
  end

  always @(posedge clk) begin
    wr1_set_q    <= set_s2;
    wr1_row_q    <= filter_wdata;
    alloc_id_q   <= trk_free_id;
    alloc_line_q <= lane_alloc_line;
    alloc_way_q  <= lane_alloc_way;
    alloc_wr_q   <= lane_alloc_wr;
    rel_id_q     <= trk_rel_id;
  end

  // pass or park
  // A request parking in the release cycle of its entry, or on a full tracker
  // in or one cycle after a release, is parked ready. The older release
  // covers a way-pending vector that still showed the released entry.
  assign out_open = !out_vld_q || !mem_stop;
  assign to_out = pass && out_open;
  assign park_decided = pass && !out_open;
  assign park_vld = park_entry || park_full || park_decided;
  assign park_ready = park_decided || (park_entry && trk_rel_vld && (trk_rel_id == park_id)) ||
      (park_full && (trk_rel_vld || rel_vld_q));

  pd_sf_lane_park u_park (
      .clk          (clk),
      .rst_n        (rst_n),
      .park_vld     (park_vld),
      .park_ready   (park_ready),
      .pick_hold    (walk_force),
      .park_full    (park_full),
      .park_id      (park_id),
      .park_decided (park_decided),
      .park_acked   (park_own),
      .park_desc    (desc_s2),
      .park_hidx    (hidx_s2),
      .rel_vld      (trk_rel_vld),
      .rel_id       (trk_rel_id),
      .full_wake    (sweep_hold_end),
      .reinj_vld    (reinj_vld),
      .reinj_decided(reinj_decided),
      .reinj_retry  (reinj_retry),
      .reinj_acked  (reinj_acked),
      .reinj_desc   (reinj_desc),
      .reinj_hidx   (reinj_hidx)
  );

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_vld_q <= 1'b0;
    end else begin
      out_vld_q <= to_out || (out_vld_q && mem_stop);
    end
  end

  always @(posedge clk) begin
    if (to_out) begin
      out_desc_q <= desc_s2;
      out_hidx_q <= hidx_s2;
    end
  end

  // issue: out, decided re-injection, private queue head, private arrival
  assign iss_head = !out_vld_q && !reinj_issue && head_private;
  assign iss_arr = !out_vld_q && !reinj_issue && inq_empty && arr_private;
  assign sf_iss_vld = !mem_stop && (out_vld_q || reinj_issue || head_private ||
      (inq_empty && arr_private));
  assign sf_iss_desc = out_vld_q ? out_desc_q : reinj_issue ? reinj_desc :
      head_private ? head_desc : haz_iss_desc;
  assign sf_iss_hidx = out_vld_q ? out_hidx_q : reinj_issue ? reinj_hidx :
      head_private ? head_hidx : haz_iss_hidx;
  assign reinj_retry = reinj_issue && (mem_stop || out_vld_q);

  // queue traffic
  assign inq_pop = read_head || (iss_head && !mem_stop);
  assign inq_push = (arr_private && !(iss_arr && !mem_stop)) || (arr_shared && !next_read_q);
  assign inq_count_next = inq_count + {{(INQ_CNT_W - 1) {1'b0}}, inq_push} -
      {{(INQ_CNT_W - 1) {1'b0}}, inq_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_stop <= 1'b1;
    end else begin
      sf_stop <= sweep_q || (inq_count_next >= INQ_STOP_LEVEL);
    end
  end

  // pass marks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_pass_vld <= 1'b0;
    end else begin
      sf_pass_vld <= sf_iss_vld && (sf_iss_desc[PD_LD_OP_LSB+:LOP_W] != PD_LOP_SCRUB_WB);
    end
  end

  always @(posedge clk) begin
    sf_pass_src <= sf_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W];
  end

endmodule
