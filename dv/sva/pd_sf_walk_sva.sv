module pd_sf_lane_walk_sva (
    clk,
    rst_n,
    walk_go,
    walk_done,
    walk_want,
    walk_read,
    walk_s2,
    walk_next,
    walk_blocked,
    walk_we,
    walk_alloc_vld,
    row_we,
    req_vld_s2,
    set_s2,
    row_s2,
    walk_wdata,
    walk_kind,
    walk_block,
    walk_hosts_now,
    walk_alloc_way
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic walk_go;
  input logic walk_done;
  input logic walk_want;
  input logic walk_read;
  input logic walk_s2;
  input logic walk_next;
  input logic walk_blocked;
  input logic walk_we;
  input logic walk_alloc_vld;
  input logic row_we;
  input logic req_vld_s2;
  input logic [PD_SF_SET_W-1:0] set_s2;
  input logic [PD_SF_ROW_W-1:0] row_s2;
  input logic [PD_SF_ROW_W-1:0] walk_wdata;
  input logic [PD_SF_WALK_W-1:0] walk_kind;
  input logic [PD_BLK_W-1:0] walk_block;
  input logic [PD_HOSTS-1:0] walk_hosts_now;
  input logic [PD_SF_WAY_W-1:0] walk_alloc_way;

  localparam int SETS = PD_SF_SETS;
  localparam int WAYS = PD_SF_WAYS;
  localparam int WAY_BITS = PD_SF_WAY_BITS;
  localparam int TAG_W = PD_SF_TAG_W;
  localparam int PLRU_LSB = WAYS * WAY_BITS;
  // WALK_WAIT of the lane, plus two cycles of re-injections already picked
  localparam int WAIT_MAX = PD_SF_WALK_WAIT + 3;

  int visits_q;
  int wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visits_q <= 0;
      wait_q   <= 0;
    end else begin
      if (walk_go) visits_q <= 0;
      else if (walk_s2 && walk_next) visits_q <= visits_q + 1;
      wait_q <= (walk_want && !walk_read) ? wait_q + 1 : 0;
    end
  end

  // every set exactly once per walk, in order
  a_walk_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_s2 && walk_next |-> visits_q < SETS && 32'(set_s2) == visits_q)
  else $error("pd_sf_lane: walk step of set %0d, expected %0d", set_s2, visits_q);

  a_walk_complete :
  assert property (@(posedge clk) disable iff (!rst_n) walk_done |-> visits_q == SETS)
  else $error("pd_sf_lane: walk ended after %0d sets", visits_q);

  // the walk shares the pipeline and never starves
  a_walk_alone :
  assert property (@(posedge clk) disable iff (!rst_n) walk_s2 |-> !req_vld_s2 && !row_we)
  else $error("pd_sf_lane: walk step and request in f2 together");

  a_walk_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_q <= WAIT_MAX)
  else $error("pd_sf_lane: walk step waited %0d cycles for the read port", wait_q);

  c_walk_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) walk_s2 && walk_blocked);

  a_walk_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) walk_alloc_vld |-> walk_s2 && walk_we)
  else $error("pd_sf_lane: walk allocation outside a step");

  // a walk only takes presence away: tags and replacement state stay
  logic row_grown;

  always_comb begin
    row_grown = walk_wdata[PLRU_LSB+:WAYS-1] != row_s2[PLRU_LSB+:WAYS-1];
    for (int w = 0; w < WAYS; w++) begin
      if (walk_wdata[w*WAY_BITS+:TAG_W] != row_s2[w*WAY_BITS+:TAG_W]) row_grown = 1'b1;
      if ((walk_wdata[w*WAY_BITS+TAG_W+:PD_HOSTS] & ~row_s2[w*WAY_BITS+TAG_W+:PD_HOSTS]) != 0)
        row_grown = 1'b1;
    end
  end

  a_walk_clears :
  assert property (@(posedge clk) disable iff (!rst_n) walk_we |-> !row_grown)
  else $error("pd_sf_lane: walk step adds presence or changes a tag");

  // ways of the block found by the first read of the set, and ways snooped since
  // The block is channel line bits [30:20], the top of the tag.
  localparam int BLK_LSB = PD_CLINE_W - PD_BLK_W - PD_SF_SET_W;

  logic            set_first_q;
  logic [WAYS-1:0] found_q;
  logic [WAYS-1:0] snooped_q;
  logic [WAYS-1:0] found_now;
  logic [WAYS-1:0] found;

  always_comb begin
    for (int w = 0; w < WAYS; w++) begin
      logic [PD_HOSTS-1:0] pres;
      pres = row_s2[w*WAY_BITS+TAG_W+:PD_HOSTS];
      found_now[w] = pres != 0 && row_s2[w*WAY_BITS+BLK_LSB+:PD_BLK_W] == walk_block &&
          (walk_kind != PD_SF_WALK_HOST || (pres & walk_hosts_now) != 0);
    end
  end

  assign found = set_first_q ? found_now : found_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_first_q <= 1'b1;
      found_q     <= '0;
      snooped_q   <= '0;
    end else if (walk_go || (walk_s2 && walk_next)) begin
      set_first_q <= 1'b1;
      snooped_q   <= '0;
    end else if (walk_s2) begin
      set_first_q <= 1'b0;
      found_q     <= found;
      if (walk_alloc_vld) snooped_q[walk_alloc_way] <= 1'b1;
    end
  end

  a_sweep_way_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_alloc_vld |-> found[walk_alloc_way] && !snooped_q[walk_alloc_way])
  else
    $error(
        "pd_sf_lane: sweep of set %0d snoops way %0d, found %b at the first read, snooped %b",
        set_s2,
        walk_alloc_way,
        found,
        snooped_q
    );

endmodule

module pd_sf_walk_sva (
    clk,
    rst_n,
    rcfg_sw_vld,
    sf_sw_busy,
    sf_sw_done,
    lane_alloc_vld,
    lane_alloc_sweep,
    trk_free_id,
    trk_rel_vld,
    trk_rel_id,
    walk_go,
    walk_kind,
    walk_done,
    lane_walk_s2,
    lane_walk_next,
    sweep_hold,
    sweep_hold_end
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int C = PD_CHANS;
  localparam int ID_W = PD_TRK_ID_W;

  input logic clk;
  input logic rst_n;
  input logic rcfg_sw_vld;
  input logic sf_sw_busy;
  input logic sf_sw_done;
  input logic [C-1:0] lane_alloc_vld;
  input logic [C-1:0] lane_alloc_sweep;
  input logic [C*ID_W-1:0] trk_free_id;
  input logic [C-1:0] trk_rel_vld;
  input logic [C*ID_W-1:0] trk_rel_id;
  input logic walk_go;
  input logic [PD_SF_WALK_W-1:0] walk_kind;
  input logic [C-1:0] walk_done;
  input logic [C-1:0] lane_walk_s2;
  input logic [C-1:0] lane_walk_next;
  input logic sweep_hold;
  input logic sweep_hold_end;

  // shadow of the tracker entries taken by sweep steps
  logic [PD_TRK_ENTRIES-1:0] sweep_held_q;
  logic [PD_TRK_ENTRIES-1:0] sweep_held_d;

  always_comb begin
    sweep_held_d = sweep_held_q;
    for (int c = 0; c < C; c++) begin
      if (trk_rel_vld[c]) sweep_held_d[trk_rel_id[c*ID_W+:ID_W]] = 1'b0;
    end
    for (int c = 0; c < C; c++) begin
      if (lane_alloc_vld[c] && lane_alloc_sweep[c]) sweep_held_d[trk_free_id[c*ID_W+:ID_W]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) sweep_held_q <= '0;
    else sweep_held_q <= sweep_held_d;
  end

  // one sweep at a time, done only with every snoop of it answered
  a_sweep_one :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_sw_vld |-> !sf_sw_busy)
  else $error("pd_sf: sweep started while one is busy");

  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) sf_sw_done |-> $past(
      sf_sw_busy
  ) && !sf_sw_busy)
  else $error("pd_sf: sweep done while not busy");

  a_done_answered :
  assert property (@(posedge clk) disable iff (!rst_n) sf_sw_done |-> sweep_held_q == '0)
  else $error("pd_sf: sweep done with tracker entries %h still held", sweep_held_q);

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) sf_sw_done |-> !rcfg_sw_vld)
  else $error("pd_sf: sweep done and started together");

  // walk in progress, from its start pulse to the done pulse of the last lane
  logic         walk_run_q;
  logic [C-1:0] lane_done_q;
  logic         walk_run;
  logic         walk_last;
  logic         sweep_run;
  logic [C-1:0] step_held;

  assign walk_run  = walk_go || walk_run_q;
  assign walk_last = walk_run && (&(lane_done_q | walk_done));
  assign sweep_run = walk_run && walk_kind != PD_SF_WALK_CLEAR;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_run_q  <= 1'b0;
      lane_done_q <= '0;
    end else begin
      walk_run_q  <= walk_run && !walk_last;
      lane_done_q <= (walk_go || walk_last) ? '0 : (lane_done_q | walk_done);
    end
  end

  // A sweep step at f2 that neither snoops a way nor leaves its set was held
  // up, by a full tracker or by write invalidations on every way it found.
  assign step_held = lane_walk_s2 & ~lane_walk_next & ~lane_alloc_sweep;

  // sweep priority on the tracker
  // The hold is registered, so it binds from the cycle after the first held
  // step. An allocation of the other lane in the step's own cycle counts among
  // the entries held when the priority starts.
  a_hold_no_host_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      sweep_hold |-> (lane_alloc_vld & ~lane_alloc_sweep) == '0)
  else $error("pd_sf: host request took a tracker entry while the sweep holds the tracker");

  a_hold_in_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hold |-> sweep_run)
  else $error("pd_sf: sweep hold raised with no sweep walking");

  a_hold_after_held :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      sweep_hold
  ) |-> $past(
      sweep_run && (|step_held)
  ))
  else $error("pd_sf: sweep hold raised with no sweep step held up");

  a_hold_rise :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_run && (|step_held) |=> sweep_hold)
  else $error("pd_sf: sweep step held up and the hold not raised");

  a_hold_end :
  assert property (@(posedge clk) disable iff (!rst_n) walk_last |=> !sweep_hold)
  else $error("pd_sf: sweep hold kept after the walk read every set");

  a_hold_kept :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hold && !walk_last |=> sweep_hold)
  else $error("pd_sf: sweep hold dropped before the walk read every set");

  // requests that waited on the hold are woken as it falls
  a_hold_wake :
  assert property (@(posedge clk) disable iff (!rst_n) sweep_hold_end == $fell(sweep_hold))
  else $error("pd_sf: sweep_hold_end %0b, hold fell %0b", sweep_hold_end, $fell(sweep_hold));

endmodule

bind pd_sf_lane pd_sf_lane_walk_sva u_pd_sf_lane_walk_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .walk_go       (walk_go),
    .walk_done     (walk_done),
    .walk_want     (walk_want),
    .walk_read     (walk_read),
    .walk_s2       (walk_s2),
    .walk_next     (walk_next),
    .walk_blocked  (walk_blocked),
    .walk_we       (walk_we),
    .walk_alloc_vld(walk_alloc_vld),
    .row_we        (row_we),
    .req_vld_s2    (req_vld_s2),
    .set_s2        (set_s2),
    .row_s2        (row_s2),
    .walk_wdata    (walk_wdata),
    .walk_kind     (walk_kind),
    .walk_block    (walk_block),
    .walk_hosts_now(walk_hosts_now),
    .walk_alloc_way(walk_alloc_way)
);

// the lane steps are taken from both lane instances by name
bind pd_sf pd_sf_walk_sva u_pd_sf_walk_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rcfg_sw_vld     (rcfg_sw_vld),
    .sf_sw_busy      (sf_sw_busy),
    .sf_sw_done      (sf_sw_done),
    .lane_alloc_vld  (lane_alloc_vld),
    .lane_alloc_sweep(lane_alloc_sweep),
    .trk_free_id     (trk_free_id),
    .trk_rel_vld     (trk_rel_vld),
    .trk_rel_id      (trk_rel_id),
    .walk_go         (walk_go),
    .walk_kind       (walk_kind),
    .walk_done       (walk_done),
    .lane_walk_s2    ({g_lane[1].u_lane.walk_s2, g_lane[0].u_lane.walk_s2}),
    .lane_walk_next  ({g_lane[1].u_lane.walk_next, g_lane[0].u_lane.walk_next}),
    .sweep_hold      (sweep_hold),
    .sweep_hold_end  (sweep_hold_end)
);
