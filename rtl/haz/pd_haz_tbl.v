module pd_haz_tbl (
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

  input wire clk;
  input wire rst_n;
  input wire lookup_vld;
  input wire [HAZ_SET_W-1:0] lookup_set;
  input wire [HAZ_SET_W-1:0] row_set;
  input wire check_vld;
  input wire [HAZ_SET_W-1:0] check_set;
  input wire [HAZ_TAG_W-1:0] check_tag;
  output wire check_hit;
  output wire [HAZ_WAY_W-1:0] check_hit_way;
  output wire check_full;
  output wire check_spare;
  output wire [HAZ_WAY_W-1:0] check_free_way;
  input wire alloc_vld;
  input wire [HAZ_WAY_W-1:0] alloc_way;
  input wire free_rd_vld;
  input wire [PD_HAZ_W-1:0] free_rd_hidx;
  input wire free_wr_vld;
  input wire [PD_HAZ_W-1:0] free_wr_hidx;

  reg  [PD_HAZ_LINES-1:0] busy_q;

  reg                     insert_vld_d1;
  reg  [   HAZ_SET_W-1:0] insert_set_d1;
  reg  [   HAZ_WAY_W-1:0] insert_way_d1;
  reg  [   HAZ_TAG_W-1:0] insert_tag_d1;
  reg                     insert_vld_d2;
  reg  [   HAZ_SET_W-1:0] insert_set_d2;
  reg  [   HAZ_WAY_W-1:0] insert_way_d2;
  reg  [   HAZ_TAG_W-1:0] insert_tag_d2;

  reg  [    HAZ_WAYS-1:0] set_busy;
  reg  [    HAZ_WAYS-1:0] row_next;
  wire [    HAZ_WAYS-1:0] way_hit;
  wire [    PD_HAZ_W-1:0] alloc_hidx;

  assign alloc_hidx = {check_set, alloc_way};

  // tag ways
  // the tag read for a lookup is issued two cycles before the check, so the
  // inserts of the two previous checks are forwarded over the RAM data.
  genvar way;
  generate
    for (way = 0; way < HAZ_WAYS; way = way + 1) begin : g_way
      localparam [HAZ_WAY_W-1:0] WAY_ID = way;

      wire [HAZ_TAG_W-1:0] ram_tag;
      wire [HAZ_TAG_W-1:0] stored_tag;
      wire forward_d1;
      wire forward_d2;

      pd_ram_1r1w #(
          .DEPTH(HAZ_SETS),
          .WIDTH(HAZ_TAG_W)
      ) u_tags (
          .clk  (clk),
          .we   (alloc_vld && (alloc_way == WAY_ID)),
          .waddr(check_set),
          .wdata(check_tag),
          .re   (lookup_vld),
          .raddr(lookup_set),
          .rdata(ram_tag)
      );

      assign forward_d1 = insert_vld_d1 && (insert_set_d1 == check_set) && (insert_way_d1 == WAY_ID);
      assign forward_d2 = insert_vld_d2 && (insert_set_d2 == check_set) && (insert_way_d2 == WAY_ID);
      assign stored_tag = forward_d1 ? insert_tag_d1 : forward_d2 ? insert_tag_d2 : ram_tag;
      assign way_hit[way] = set_busy[way] && (stored_tag == check_tag);
    end
  endgenerate

  // hit and victim
  assign check_hit = check_vld && (|way_hit);
  assign check_hit_way = {way_hit[3] | way_hit[2], way_hit[3] | way_hit[1]};
  assign check_full = &set_busy;
  assign check_spare = !(set_busy[0] && set_busy[1] && (set_busy[2] || set_busy[3])) &&
      !(set_busy[2] && set_busy[3] && (set_busy[0] || set_busy[1]));
  assign check_free_way = !set_busy[0] ? 2'd0 : !set_busy[1] ? 2'd1 : !set_busy[2] ? 2'd2 : 2'd3;

  // busy row of the next check
  // the row is read one stage early and corrected for this cycle's allocation
  // and frees, which keeps the 256-to-1 row select out of the check stage.
  always @* begin : row_update
    integer w;
    for (w = 0; w < HAZ_WAYS; w = w + 1) begin
      row_next[w] = (busy_q[{row_set, w[HAZ_WAY_W-1:0]}] &&
          !(free_rd_vld && (free_rd_hidx == {row_set, w[HAZ_WAY_W-1:0]})) &&
          !(free_wr_vld && (free_wr_hidx == {row_set, w[HAZ_WAY_W-1:0]}))) ||
          (alloc_vld && (alloc_hidx == {row_set, w[HAZ_WAY_W-1:0]}));
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_busy <= {HAZ_WAYS{1'b0}};
    end else begin
      set_busy <= row_next;
    end
  end

  // insert history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      insert_vld_d1 <= 1'b0;
      insert_vld_d2 <= 1'b0;
    end else begin
      insert_vld_d1 <= alloc_vld;
      insert_vld_d2 <= insert_vld_d1;
    end
  end

  always @(posedge clk) begin
    insert_set_d1 <= check_set;
    insert_way_d1 <= alloc_way;
    insert_tag_d1 <= check_tag;
    insert_set_d2 <= insert_set_d1;
    insert_way_d2 <= insert_way_d1;
    insert_tag_d2 <= insert_tag_d1;
  end

  // busy flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {PD_HAZ_LINES{1'b0}};
    end else begin
      if (alloc_vld) begin
        busy_q[alloc_hidx] <= 1'b1;
      end
      if (free_rd_vld) begin
        busy_q[free_rd_hidx] <= 1'b0;
      end
      if (free_wr_vld) begin
        busy_q[free_wr_hidx] <= 1'b0;
      end
    end
  end

endmodule
