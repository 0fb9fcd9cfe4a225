module pd_wds_fv_sva (
    clk,
    rst_n,
    mem_wd_rd_vld,
    mem_wd_rd_slot,
    wds_wd_rd_gnt
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic [PD_CHANS-1:0] mem_wd_rd_vld;
  /* verilator lint_off UNUSEDSIGNAL */  // only the bank bits of each slot matter here
  input logic [PD_CHANS*PD_WSLOT_W-1:0] mem_wd_rd_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic [PD_CHANS-1:0] wds_wd_rd_gnt;

  wire [PD_HOST_W-1:0] bank0 = mem_wd_rd_slot[PD_SLOT_W+:PD_HOST_W];
  wire [PD_HOST_W-1:0] bank1 = mem_wd_rd_slot[PD_WSLOT_W+PD_SLOT_W+:PD_HOST_W];

  // one read per bank and cycle
  a_fv_bank_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) &wds_wd_rd_gnt |-> bank0 != bank1)
  else $error("pd_wds: both channels read bank %0d", bank0);

  // grants only to requests, and a lone request always wins
  a_fv_gnt_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (wds_wd_rd_gnt & ~mem_wd_rd_vld) == '0)
  else $error("pd_wds: grant without a request");

  a_fv_lone_wins :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(
      mem_wd_rd_vld
  ) |-> wds_wd_rd_gnt == mem_wd_rd_vld)
  else $error("pd_wds: lone request refused");

  // a refused channel that asks again wins the next cycle
  for (genvar c = 0; c < PD_CHANS; c++) begin : g_chan
    a_fv_refused_next :
    assert property (@(posedge clk) disable iff (!rst_n)
        mem_wd_rd_vld[c] && !wds_wd_rd_gnt[c] |=> !mem_wd_rd_vld[c] || wds_wd_rd_gnt[c])
    else $error("pd_wds: channel %0d refused twice in a row", c);
  end

endmodule

bind pd_wds pd_wds_fv_sva u_pd_wds_fv_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .mem_wd_rd_vld (mem_wd_rd_vld),
    .mem_wd_rd_slot(mem_wd_rd_slot),
    .wds_wd_rd_gnt (wds_wd_rd_gnt)
);
