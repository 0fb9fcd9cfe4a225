module pd_wds_fv (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] hin_wd_vld,
    input logic [27:0] hin_wd_slot,
    input logic [ 1:0] mem_wd_rd_vld,
    input logic [17:0] mem_wd_rd_slot
);

  localparam SLOT_W = 7;
  localparam WSLOT_W = 9;

  logic [   1:0] wds_wd_rd_gnt;
  logic [   1:0] wds_wd_rd_dvld;
  logic [1023:0] wds_wd_rd_data;
  logic [ 127:0] wds_wd_rd_mask;

  pd_wds dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .hin_wd_vld    (hin_wd_vld),
      .hin_wd_slot   (hin_wd_slot),
      .hin_wd_data   ('0),
      .hin_wd_mask   ('0),
      .mem_wd_rd_vld (mem_wd_rd_vld),
      .mem_wd_rd_slot(mem_wd_rd_slot),
      .wds_wd_rd_gnt (wds_wd_rd_gnt),
      .wds_wd_rd_dvld(wds_wd_rd_dvld),
      .wds_wd_rd_data(wds_wd_rd_data),
      .wds_wd_rd_mask(wds_wd_rd_mask)
  );

  wire [1:0] bank0 = mem_wd_rd_slot[SLOT_W+:2];
  wire [1:0] bank1 = mem_wd_rd_slot[WSLOT_W+SLOT_W+:2];

  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

  // a read refused in one cycle
  logic [1:0] refused_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) refused_q <= '0;
    else refused_q <= mem_wd_rd_vld & ~wds_wd_rd_gnt;
  end

  always @* begin
    if (rst_n) begin
      // one read per bank and cycle
      if (wds_wd_rd_gnt == 2'b11) assert (bank0 != bank1);

      // grants only to requests, and a lone request always wins
      assert ((wds_wd_rd_gnt & ~mem_wd_rd_vld) == 2'b00);
      if (mem_wd_rd_vld == 2'b01) assert (wds_wd_rd_gnt == 2'b01);
      if (mem_wd_rd_vld == 2'b10) assert (wds_wd_rd_gnt == 2'b10);

      // a refused channel that asks again wins the next cycle
      for (int c = 0; c < 2; c++) begin
        if (refused_q[c] && mem_wd_rd_vld[c]) assert (wds_wd_rd_gnt[c]);
      end
    end
  end

  // reachability: two reads in one cycle, a bank conflict, a refused channel winning next
  always @* begin
    if (rst_n) begin
      cover (wds_wd_rd_gnt == 2'b11);
      cover (mem_wd_rd_vld == 2'b11 && bank0 == bank1);
      for (int c = 0; c < 2; c++) begin
        cover (refused_q[c] && mem_wd_rd_vld == 2'b11 && bank0 == bank1 && wds_wd_rd_gnt[c]);
      end
    end
  end

endmodule
