module pd_haz_tbl_fv (
    clk,
    rst_n,
    lookup_vld,
    lookup_line,
    take,
    free_rd_vld,
    free_rd_hidx,
    free_wr_vld,
    free_wr_hidx
);

  `include "pd_params.vh"
  `include "pd_haz.vh"

  input logic clk;
  input logic rst_n;
  input logic lookup_vld;
  input logic [PD_CLINE_W-1:0] lookup_line;
  input logic take;
  input logic free_rd_vld;
  input logic [PD_HAZ_W-1:0] free_rd_hidx;
  input logic free_wr_vld;
  input logic [PD_HAZ_W-1:0] free_wr_hidx;

  // request pipeline of pd_haz, lookup to check in two cycles
  logic                  vld_s1;
  logic                  vld_s2;
  logic [PD_CLINE_W-1:0] line_s1;
  logic [PD_CLINE_W-1:0] line_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
      vld_s2 <= 1'b0;
    end else begin
      vld_s1 <= lookup_vld;
      vld_s2 <= vld_s1;
    end
  end

  always @(posedge clk) begin
    line_s1 <= lookup_line;
    line_s2 <= line_s1;
  end

  wire  [HAZ_SET_W-1:0] lookup_set = lookup_line[HAZ_SET_W-1:0];
  wire  [HAZ_SET_W-1:0] set_s1 = line_s1[HAZ_SET_W-1:0];
  wire  [HAZ_SET_W-1:0] set_s2 = line_s2[HAZ_SET_W-1:0];
  wire  [HAZ_TAG_W-1:0] tag_s2 = line_s2[HAZ_SET_W+:HAZ_TAG_W];

  logic                 check_hit;
  logic [HAZ_WAY_W-1:0] check_hit_way;
  logic                 check_full;
  logic                 check_spare;
  logic [HAZ_WAY_W-1:0] check_free_way;

  // a miss takes a free way unless pd_haz queues it
  wire                  alloc_vld = vld_s2 && !check_hit && !check_full && take;

  pd_haz_tbl dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .lookup_vld    (lookup_vld),
      .lookup_set    (lookup_set),
      .row_set       (set_s1),
      .check_vld     (vld_s2),
      .check_set     (set_s2),
      .check_tag     (tag_s2),
      .check_hit     (check_hit),
      .check_hit_way (check_hit_way),
      .check_full    (check_full),
      .check_spare   (check_spare),
      .check_free_way(check_free_way),
      .alloc_vld     (alloc_vld),
      .alloc_way     (check_free_way),
      .free_rd_vld   (free_rd_vld),
      .free_rd_hidx  (free_rd_hidx),
      .free_wr_vld   (free_wr_vld),
      .free_wr_hidx  (free_wr_hidx)
  );

  // shadow table of the lines in flight
  logic [PD_HAZ_LINES-1:0] busy_q;
  logic [   HAZ_TAG_W-1:0] tag_q [PD_HAZ_LINES];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (free_rd_vld) busy_q[free_rd_hidx] <= 1'b0;
      if (free_wr_vld) busy_q[free_wr_hidx] <= 1'b0;
      if (alloc_vld) busy_q[{set_s2, check_free_way}] <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (alloc_vld) tag_q[{set_s2, check_free_way}] <= tag_s2;
  end

  // responses retire only entries in flight, each once
  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      if (free_rd_vld) assume (busy_q[free_rd_hidx]);
      if (free_wr_vld) assume (busy_q[free_wr_hidx]);
      if (free_rd_vld && free_wr_vld) assume (free_rd_hidx != free_wr_hidx);
    end
  end

  // the check sees every line in flight, inserts of the last two cycles included
  logic [HAZ_WAYS-1:0] row_busy;
  logic [HAZ_WAYS-1:0] row_match;
  logic [         2:0] row_count;

  always @* begin
    row_count = '0;
    for (int w = 0; w < HAZ_WAYS; w++) begin
      row_busy[w]  = busy_q[{set_s2, w[HAZ_WAY_W-1:0]}];
      row_match[w] = row_busy[w] && (tag_q[{set_s2, w[HAZ_WAY_W-1:0]}] == tag_s2);
      row_count    = row_count + row_busy[w];
    end
  end

  always @* begin
    if (rst_n && vld_s2) begin
      assert (check_hit == (row_match != '0));
      if (check_hit) assert (row_match[check_hit_way]);
      assert (check_full == (row_busy == '1));
      assert (check_spare == (row_count <= 2));
      if (!check_full) assert (!row_busy[check_free_way]);
    end
  end

  // a line is held by one way at most
  always @* begin
    if (rst_n) begin
      for (int i = 0; i < PD_HAZ_LINES; i++) begin
        for (int j = i + 1; j < PD_HAZ_LINES; j++) begin
          if (i / HAZ_WAYS == j / HAZ_WAYS && busy_q[i] && busy_q[j]) assert (tag_q[i] != tag_q[j]);
        end
      end
    end
  end

  // reachability: hits on inserts of the last two cycles, a full set, a way freed and
  // taken again in the next cycle
  logic [1:0] alloc_age_q;
  logic [PD_HAZ_W-1:0] alloc_hidx_q[2];
  logic [PD_HAZ_W-1:0] freed_rd_q;
  logic freed_rd_vld_q;
  wire [PD_HAZ_W-1:0] hit_hidx = {set_s2, check_hit_way};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_age_q    <= '0;
      freed_rd_vld_q <= 1'b0;
    end else begin
      alloc_age_q    <= {alloc_age_q[0], alloc_vld};
      freed_rd_vld_q <= free_rd_vld;
    end
  end

  always @(posedge clk) begin
    alloc_hidx_q[0] <= {set_s2, check_free_way};
    alloc_hidx_q[1] <= alloc_hidx_q[0];
    freed_rd_q      <= free_rd_hidx;
  end

  always @* begin
    if (rst_n && vld_s2) begin
      cover (check_hit && alloc_age_q[0] && hit_hidx == alloc_hidx_q[0]);
      cover (check_hit && alloc_age_q[1] && hit_hidx == alloc_hidx_q[1]);
      cover (check_full);
      cover (alloc_vld && freed_rd_vld_q && {set_s2, check_free_way} == freed_rd_q);
    end
  end

endmodule
