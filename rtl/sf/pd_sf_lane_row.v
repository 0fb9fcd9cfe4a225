module pd_sf_lane_row (
    req_vld,
    req_rd,
    req_wr,
    req_line,
    req_set,
    req_host,
    req_owner,
    req_install,
    req_owner_snoop,
    req_skip,
    row,
    way_pend,
    match,
    match_id,
    free_ok,
    free_id,
    pass,
    park_entry,
    park_full,
    park_own,
    park_id,
    row_we,
    row_wdata,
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
  localparam PLRU_LSB = WAYS * WAY_BITS;

  input wire req_vld;
  input wire req_rd;
  input wire req_wr;
  input wire [PD_CLINE_W-1:0] req_line;
  input wire [SET_W-1:0] req_set;
  input wire [PD_HOSTS-1:0] req_host;
  input wire [PD_HOSTS-1:0] req_owner;
  input wire [PD_HOSTS-1:0] req_install;
  input wire req_owner_snoop;
  input wire [PD_HOSTS-1:0] req_skip;
  input wire [PD_SF_ROW_W-1:0] row;
  input wire [WAYS-1:0] way_pend;
  input wire match;
  input wire [PD_TRK_ID_W-1:0] match_id;
  input wire free_ok;
  input wire [PD_TRK_ID_W-1:0] free_id;
  output wire pass;
  output wire park_entry;
  output wire park_full;
  output wire park_own;
  output wire [PD_TRK_ID_W-1:0] park_id;
  output wire row_we;
  output reg [PD_SF_ROW_W-1:0] row_wdata;
  output wire alloc_vld;
  output wire [PD_CLINE_W-1:0] alloc_line;
  output wire [WAY_W-1:0] alloc_way;
  output wire alloc_wr;
  output wire [PD_HOSTS-1:0] alloc_mask;

  wire [       TAG_W-1:0] req_tag = req_line[PD_CLINE_W-1:SET_W];

  reg  [        WAYS-1:0] way_valid;
  reg  [        WAYS-1:0] way_hit;
  reg  [    PD_HOSTS-1:0] hit_pres;
  reg  [       WAY_W-1:0] hit_way;
  reg  [    PD_HOSTS-1:0] victim_pres;
  reg  [       TAG_W-1:0] victim_tag;
  reg  [       WAY_W-1:0] victim_way;

  wire [PD_SF_PLRU_W-1:0] plru = row[PLRU_LSB+:PD_SF_PLRU_W];
  reg  [PD_SF_PLRU_W-1:0] plru_next;
  wire [       WAY_W-1:0] plru_way;
  wire [        WAYS-1:0] way_free;
  wire [        WAYS-1:0] way_avail;
  wire                    any_free;
  wire                    plru_avail;
  wire [        WAYS-1:0] victim;
  wire                    victim_ok;
  wire [        WAYS-1:0] upd_way;
  wire [       WAY_W-1:0] upd_index;
  wire [       SET_W-1:0] victim_set_low;
  wire                    hit;
  wire [    PD_HOSTS-1:0] others;

  wire                    rd_hit;
  wire                    rd_install;
  wire                    rd_evict;
  wire                    rd_stuck;
  wire                    wr_hit;
  wire                    wr_snoop;
  wire                    wr_owner;
  wire                    wr_alloc;
  wire                    wr_stuck;
  wire                    decide;

  function [WAYS-1:0] lowest_onehot;
    input [WAYS-1:0] vec;
    integer k;
    reg seen;
    begin
      lowest_onehot = {WAYS{1'b0}};
      seen = 1'b0;
      for (k = 0; k < WAYS; k = k + 1) begin
        lowest_onehot[k] = vec[k] && !seen;
        seen = seen || vec[k];
      end
    end
  endfunction

  // tag compare
  always @* begin : compare
    integer w;
    hit_pres = {PD_HOSTS{1'b0}};
    hit_way  = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      way_valid[w] = |row[w*WAY_BITS+TAG_W+:PD_HOSTS];
      way_hit[w]   = way_valid[w] && (row[w*WAY_BITS+:TAG_W] == req_tag);
      if (way_hit[w]) begin
        hit_pres = hit_pres | row[w*WAY_BITS+TAG_W+:PD_HOSTS];
        hit_way  = hit_way | w[WAY_W-1:0];
      end
    end
  end

  assign hit = |way_hit;
  assign others = hit_pres & ~req_host & ~req_skip;

  // victim: first free way, else the pseudo-LRU way, else the lowest way
  // without a pending write invalidation
  assign plru_way[2] = plru[0];
  assign plru_way[1] = plru_way[2] ? plru[2] : plru[1];
  assign plru_way[0] = plru[3+{plru_way[2], plru_way[1]}];

  assign way_free = ~way_valid;
  assign way_avail = ~way_pend;
  assign any_free = |way_free;
  assign plru_avail = way_avail[plru_way];
  assign victim = any_free ? lowest_onehot(
      way_free
  ) : plru_avail ? ({{(WAYS - 1) {1'b0}}, 1'b1} << plru_way) : lowest_onehot(
      way_avail
  );
  assign victim_ok = any_free || (|way_avail);

  always @* begin : victim_mux
    integer w;
    victim_pres = {PD_HOSTS{1'b0}};
    victim_tag  = {TAG_W{1'b0}};
    victim_way  = {WAY_W{1'b0}};
    for (w = 0; w < WAYS; w = w + 1) begin
      if (victim[w]) begin
        victim_pres = victim_pres | row[w*WAY_BITS+TAG_W+:PD_HOSTS];
        victim_tag  = victim_tag | row[w*WAY_BITS+:TAG_W];
        victim_way  = victim_way | w[WAY_W-1:0];
      end
    end
  end

  // the victim's line is rebuilt from its tag and the set
  assign victim_set_low = req_set ^ victim_tag[SET_W-1:0] ^ victim_tag[2*SET_W-1:SET_W] ^
      {{(SET_W - 1) {1'b0}}, victim_tag[TAG_W-1]};

  // decision
  assign decide = req_vld && !match;
  assign rd_hit = decide && req_rd && hit;
  assign rd_install = decide && req_rd && !hit && victim_ok && (any_free || free_ok);
  assign rd_evict = rd_install && !any_free;
  assign rd_stuck = decide && req_rd && !hit && !(victim_ok && (any_free || free_ok));
  assign wr_hit = decide && req_wr && hit;
  assign wr_snoop = wr_hit && (|others);
  assign wr_owner = decide && req_wr && !hit && req_owner_snoop;
  assign wr_alloc = (wr_snoop || wr_owner) && free_ok;
  assign wr_stuck = (wr_snoop || wr_owner) && !free_ok;

  assign park_own = wr_alloc;
  assign park_entry = (req_vld && match) || wr_alloc;
  assign park_id = match ? match_id : free_id;
  assign park_full = rd_stuck || wr_stuck;
  assign pass = decide && !wr_alloc && !park_full;

  assign alloc_vld = rd_evict || wr_alloc;
  assign alloc_line = rd_evict ? {victim_tag, victim_set_low} : req_line;
  assign alloc_way = req_rd ? victim_way : hit_way;
  assign alloc_wr = wr_hit;
  assign alloc_mask = req_rd ? victim_pres : wr_hit ? others : req_owner;

  // row update
  assign row_we = rd_hit || rd_install || (wr_hit && !wr_stuck);
  assign upd_way = hit ? way_hit : victim;
  assign upd_index = hit ? hit_way : victim_way;

  always @* begin : plru_update
    plru_next = plru;
    plru_next[0] = !upd_index[2];
    plru_next[1+upd_index[2]] = !upd_index[1];
    plru_next[3+upd_index[2:1]] = !upd_index[0];
  end

  always @* begin : row_update
    integer w;
    reg [PD_HOSTS-1:0] new_pres;
    row_wdata = row;
    new_pres  = req_install;
    for (w = 0; w < WAYS; w = w + 1) begin
      if (upd_way[w]) begin
        new_pres = req_install;
        if (!req_rd) begin
          new_pres = row[w*WAY_BITS+TAG_W+:PD_HOSTS] & req_host;
        end else if (hit) begin
          new_pres = row[w*WAY_BITS+TAG_W+:PD_HOSTS] | req_host;
        end
        row_wdata[w*WAY_BITS+:WAY_BITS] = {new_pres, req_tag};
      end
    end
    row_wdata[PLRU_LSB+:PD_SF_PLRU_W] = plru_next;
  end

endmodule
