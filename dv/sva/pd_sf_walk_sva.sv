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
    walk_wdata
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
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
    trk_rel_id
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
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
    .walk_wdata    (walk_wdata)
);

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
    .trk_rel_id      (trk_rel_id)
);
