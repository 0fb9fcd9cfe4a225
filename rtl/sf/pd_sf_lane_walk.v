module pd_sf_lane_walk (
    walk_vld,
    walk_kind,
    walk_block,
    walk_hosts,
    walk_set,
    walk_todo,
    row,
    way_pend,
    free_ok,
    walk_next,
    walk_blocked,
    walk_held,
    walk_left,
    walk_we,
    walk_wdata,
    alloc_vld,
    alloc_line,
    alloc_way,
    alloc_wr,
    alloc_mask
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WAYS = PD_SF_WAYS;
  localparam WAY_W = PD_SF_WAY_W;
  localparam TAG_W = PD_SF_TAG_W;
  localparam SET_W = PD_SF_SET_W;
  localparam WAY_BITS = PD_SF_WAY_BITS;
  localparam KIND_W = PD_SF_WALK_W;
  localparam [KIND_W-1:0] KIND_BLOCK = PD_SF_WALK_BLOCK;
  localparam [KIND_W-1:0] KIND_HOST = PD_SF_WALK_HOST;
  localparam [KIND_W-1:0] KIND_CLEAR = PD_SF_WALK_CLEAR;

  input wire walk_vld;
  input wire [KIND_W-1:0] walk_kind;
  input wire [PD_BLK_W-1:0] walk_block;
  input wire [PD_HOSTS-1:0] walk_hosts;
  input wire [SET_W-1:0] walk_set;
  input wire [WAYS-1:0] walk_todo;
  input wire [PD_SF_ROW_W-1:0] row;
  input wire [WAYS-1:0] way_pend;
  input wire free_ok;
  output wire walk_next;
  output wire walk_blocked;
  output wire walk_held;
  output wire [WAYS-1:0] walk_left;
  output wire walk_we;
  output reg [PD_SF_ROW_W-1:0] walk_wdata;
  output wire alloc_vld;
  output wire [PD_CLINE_W-1:0] alloc_line;
  output wire [WAY_W-1:0] alloc_way;
  output wire alloc_wr;
  output wire [PD_HOSTS-1:0] alloc_mask;

  reg  [    WAYS-1:0] cand;
  reg  [    WAYS-1:0] below;
  wire [    WAYS-1:0] ready;
  wire [    WAYS-1:0] pick;
  reg  [   WAY_W-1:0] pick_way;
  reg  [   TAG_W-1:0] pick_tag;
  reg  [PD_HOSTS-1:0] pick_pres;
  wire [PD_HOSTS-1:0] keep_pres;
  wire [   SET_W-1:0] pick_set_low;
  wire                clear;
  wire                step;

  // ways the walk must visit
  // A sweep takes only the ways it found at its first read of the set, so a
  // line installed after that cannot keep the walk on the set.
  always @* begin : candidates
    integer w;
    reg [PD_HOSTS-1:0] pres;
    reg in_block;
    for (w = 0; w < WAYS; w = w + 1) begin
      pres = row[w*WAY_BITS+TAG_W+:PD_HOSTS];
      in_block = (|pres) && (row[w*WAY_BITS+TAG_W-PD_BLK_W+:PD_BLK_W] == walk_block);
      case (walk_kind)
        KIND_BLOCK: cand[w] = in_block && walk_todo[w];
        KIND_HOST:  cand[w] = in_block && (|(pres & walk_hosts)) && walk_todo[w];
        default:    cand[w] = |(pres & walk_hosts);
      endcase
    end
  end

  // one snooped way per step, the lowest without a pending write invalidation
  assign clear = (walk_kind == KIND_CLEAR);
  assign ready = cand & ~way_pend;

  always @* begin : lowest_ready
    integer w;
    below[0] = 1'b0;
    for (w = 1; w < WAYS; w = w + 1) begin
      below[w] = below[w-1] || ready[w-1];
    end
  end

  assign pick = ready & ~below;

  always @* begin : pick_mux
    integer w;
    pick_way  = {WAY_W{1'b0}};
    pick_tag  = {TAG_W{1'b0}};
    pick_pres = {PD_HOSTS{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (pick[w]) begin
        pick_way  = pick_way | w[WAY_W-1:0];
        pick_tag  = pick_tag | row[w*WAY_BITS+:TAG_W];
        pick_pres = pick_pres | row[w*WAY_BITS+TAG_W+:PD_HOSTS];
      end
    end
  end

  assign keep_pres = (walk_kind == KIND_HOST) ? (pick_pres & ~walk_hosts) : {PD_HOSTS{1'b0}};
  assign pick_set_low = walk_set ^ pick_tag[SET_W-1:0] ^ pick_tag[2*SET_W-1:SET_W] ^
      {{(SET_W - 1) {1'b0}}, pick_tag[TAG_W-1]};

  // A step that snoops takes a tracker entry. The set is read again until no
  // way is left, so a way behind a write invalidation or a full tracker waits.
  assign step = walk_vld && !clear && (|ready) && free_ok;
  assign walk_next = walk_vld && (clear || (cand == pick && step) || (cand == {WAYS{1'b0}}));
  assign walk_blocked = walk_vld && !clear && (|(cand & way_pend));
  assign walk_held = walk_vld && !clear && (|cand) && !step;
  assign walk_left = cand & ~(pick & {WAYS{step}});
  assign walk_we = (walk_vld && clear && (|cand)) || step;

  assign alloc_vld = step;
  assign alloc_line = {pick_tag, pick_set_low};
  assign alloc_way = pick_way;
  assign alloc_wr = |keep_pres;
  assign alloc_mask = (walk_kind == KIND_HOST) ? (pick_pres & walk_hosts) : pick_pres;

  // row update, replacement state untouched
  always @* begin : row_update
    integer w;
    walk_wdata = row;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (clear) begin
        walk_wdata[w*WAY_BITS+TAG_W+:PD_HOSTS] = row[w*WAY_BITS+TAG_W+:PD_HOSTS] & ~walk_hosts;
      end else if (pick[w]) begin
        walk_wdata[w*WAY_BITS+TAG_W+:PD_HOSTS] = keep_pres;
      end
    end
  end

endmodule
