module pd_wds_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] hin_wd_vld,
    input logic [27:0] hin_wd_slot,
    input logic [ 3:0] bank_we,
    input logic [27:0] bank_waddr,
    input logic [ 3:0] bank_re,
    input logic [ 1:0] mem_wd_rd_vld,
    input logic [17:0] mem_wd_rd_slot,
    input logic [ 1:0] wds_wd_rd_gnt,
    input logic [ 1:0] wds_wd_rd_dvld
);

  wire conflict = mem_wd_rd_vld[0] && mem_wd_rd_vld[1] &&
      (mem_wd_rd_slot[8:7] == mem_wd_rd_slot[17:16]);

  // each bank takes exactly the writes of its own port, so never two in a cycle
  for (genvar b = 0; b < 4; b++) begin : g_bank
    a_bank_own_port :
    assert property (@(posedge clk) disable iff (!rst_n) bank_we[b] == hin_wd_vld[b]);
    a_bank_addr :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_we[b] |-> bank_waddr[b*7+:7] == hin_wd_slot[b*7+:7]);
    a_bank_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) bank_re[b] |-> $countones(
        {wds_wd_rd_gnt[0] && mem_wd_rd_slot[8:7] == b,
                                   wds_wd_rd_gnt[1] && mem_wd_rd_slot[17:16] == b}
    ) == 1);
  end

  // grants
  for (genvar c = 0; c < 2; c++) begin : g_chan
    a_gnt_vld :
    assert property (@(posedge clk) disable iff (!rst_n) wds_wd_rd_gnt[c] |-> mem_wd_rd_vld[c]);
    a_gnt_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_wd_rd_vld[c] && !conflict |-> wds_wd_rd_gnt[c]);
    a_data_after_gnt :
    assert property (@(posedge clk) disable iff (!rst_n) wds_wd_rd_gnt[c] |-> ##2 wds_wd_rd_dvld[c]);
    a_data_needs_gnt :
    assert property (@(posedge clk) disable iff (!rst_n) wds_wd_rd_dvld[c] |-> $past(
        wds_wd_rd_gnt[c], 2
    ));
  end

  a_conflict_one :
  assert property (@(posedge clk) disable iff (!rst_n) conflict |-> $onehot(wds_wd_rd_gnt));

  // conflicts are won by the two channels in turn
  logic last_winner_q;
  logic seen_conflict_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_winner_q   <= 1'b0;
      seen_conflict_q <= 1'b0;
    end else if (conflict) begin
      last_winner_q   <= wds_wd_rd_gnt[1];
      seen_conflict_q <= 1'b1;
    end
  end

  a_conflict_turns :
  assert property (@(posedge clk) disable iff (!rst_n)
      conflict && seen_conflict_q |-> wds_wd_rd_gnt[1] != last_winner_q);

endmodule

bind pd_wds pd_wds_sva u_pd_wds_sva (
    .clk(clk),
    .rst_n(rst_n),
    .hin_wd_vld(hin_wd_vld),
    .hin_wd_slot(hin_wd_slot),
    .bank_we({g_bank[3].u_bank.we, g_bank[2].u_bank.we, g_bank[1].u_bank.we, g_bank[0].u_bank.we}),
    .bank_waddr({
      g_bank[3].u_bank.waddr, g_bank[2].u_bank.waddr, g_bank[1].u_bank.waddr, g_bank[0].u_bank.waddr
    }),
    .bank_re({g_bank[3].u_bank.re, g_bank[2].u_bank.re, g_bank[1].u_bank.re, g_bank[0].u_bank.re}),
    .mem_wd_rd_vld(mem_wd_rd_vld),
    .mem_wd_rd_slot(mem_wd_rd_slot),
    .wds_wd_rd_gnt(wds_wd_rd_gnt),
    .wds_wd_rd_dvld(wds_wd_rd_dvld)
);
