module pd_haz_tbl_fv_sva (
    clk,
    rst_n,
    lookup_vld,
    lookup_set,
    row_set,
    check_vld,
    check_set,
    check_tag,
    check_hit,
    check_hit_way,
    check_full,
    check_spare,
    check_free_way,
    alloc_vld,
    alloc_way,
    free_rd_vld,
    free_rd_hidx,
    free_wr_vld,
    free_wr_hidx
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_haz.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic lookup_vld;
  input logic [HAZ_SET_W-1:0] lookup_set;
  input logic [HAZ_SET_W-1:0] row_set;
  input logic check_vld;
  input logic [HAZ_SET_W-1:0] check_set;
  input logic [HAZ_TAG_W-1:0] check_tag;
  input logic check_hit;
  input logic [HAZ_WAY_W-1:0] check_hit_way;
  input logic check_full;
  input logic check_spare;
  input logic [HAZ_WAY_W-1:0] check_free_way;
  input logic alloc_vld;
  input logic [HAZ_WAY_W-1:0] alloc_way;
  input logic free_rd_vld;
  input logic [PD_HAZ_W-1:0] free_rd_hidx;
  input logic free_wr_vld;
  input logic [PD_HAZ_W-1:0] free_wr_hidx;

  // shadow table of the lines in flight, kept from the allocations and frees
  logic [PD_HAZ_LINES-1:0] busy_q;
  logic [   HAZ_TAG_W-1:0] tag_q     [PD_HAZ_LINES];
  logic [    HAZ_WAYS-1:0] row_busy;
  logic [    HAZ_WAYS-1:0] row_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (free_rd_vld) busy_q[free_rd_hidx] <= 1'b0;
      if (free_wr_vld) busy_q[free_wr_hidx] <= 1'b0;
      if (alloc_vld) busy_q[{check_set, alloc_way}] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_vld) tag_q[{check_set, alloc_way}] <= check_tag;
  end

  always_comb begin
    for (int w = 0; w < HAZ_WAYS; w++) begin
      row_busy[w]  = busy_q[{check_set, w[HAZ_WAY_W-1:0]}];
      row_match[w] = row_busy[w] && (tag_q[{check_set, w[HAZ_WAY_W-1:0]}] == check_tag);
    end
  end

  // pd_haz checks two cycles after the lookup, allocates on a miss with room, frees held entries
  a_fv_check_timing :
  assert property (@(posedge clk) disable iff (!rst_n) check_vld |-> $past(
      lookup_vld, 2
  ) && check_set == $past(
      lookup_set, 2
  ) && check_set == $past(
      row_set
  ))
  else $error("pd_haz_tbl: check of set %0d out of step with its lookup", check_set);

  a_fv_alloc_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_vld |-> check_vld && !check_hit && !check_full && alloc_way == check_free_way)
  else $error("pd_haz_tbl: allocation without a miss and a free way");

  a_fv_free_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!free_rd_vld || busy_q[free_rd_hidx]) && (!free_wr_vld || busy_q[free_wr_hidx]) &&
      !(free_rd_vld && free_wr_vld && free_rd_hidx == free_wr_hidx))
  else $error("pd_haz_tbl: free of an entry not in flight");

  // the check sees every line in flight, inserts of the last two cycles included
  a_fv_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_vld |-> check_hit == (row_match != '0) && (!check_hit || row_match[check_hit_way]))
  else $error("pd_haz_tbl: hit %0d on set %0d, expected ways %b", check_hit, check_set, row_match);

  a_fv_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_vld |-> check_full == (row_busy == '1) && check_spare == ($countones(
      row_busy
  ) <= 2) && (check_full || !row_busy[check_free_way]))
  else $error("pd_haz_tbl: busy row of set %0d, expected %b", check_set, row_busy);

endmodule

bind pd_haz_tbl pd_haz_tbl_fv_sva u_pd_haz_tbl_fv_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .lookup_vld    (lookup_vld),
    .lookup_set    (lookup_set),
    .row_set       (row_set),
    .check_vld     (check_vld),
    .check_set     (check_set),
    .check_tag     (check_tag),
    .check_hit     (check_hit),
    .check_hit_way (check_hit_way),
    .check_full    (check_full),
    .check_spare   (check_spare),
    .check_free_way(check_free_way),
    .alloc_vld     (alloc_vld),
    .alloc_way     (alloc_way),
    .free_rd_vld   (free_rd_vld),
    .free_rd_hidx  (free_rd_hidx),
    .free_wr_vld   (free_wr_vld),
    .free_wr_hidx  (free_wr_hidx)
);
