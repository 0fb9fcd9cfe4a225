module pd_csr_cov_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        apb_psel,
    input logic        apb_penable,
    input logic        apb_pwrite,
    input logic        apb_pready,
    input logic        apb_pslverr,
    input logic [15:0] apb_paddr,
    input logic [31:0] apb_prdata
);

  localparam logic [15:0] SfStatus = 16'h0204;

  c_sf_status_busy :
  cover property (@(posedge clk) disable iff (!rst_n)
    apb_psel && apb_penable && apb_pready && !apb_pwrite && !apb_pslverr &&
    (apb_paddr == SfStatus) && (apb_prdata[6:0] != 7'd0));

endmodule

module pd_rcfg_cov_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        drain_q,
    input logic        old_drained,
    input logic [ 2:0] job_op,
    input logic        rcfg_epoch,
    input logic [15:0] rcfg_epoch_cnt0,
    input logic [15:0] rcfg_epoch_cnt1,
    input logic        mov_phase_end,
    input logic        mov_fail
);

  `include "pd_defs.vh"

  logic [15:0] old_count;
  assign old_count = rcfg_epoch ? rcfg_epoch_cnt0 : rcfg_epoch_cnt1;

  c_share_drain :
  cover property (@(posedge clk) disable iff (!rst_n)
    drain_q && !old_drained && (job_op == PD_CMD_ADD_SHARER));

  // the epoch counts every request of the old epoch, reads as well as writes
  c_release_inflight :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      drain_q
  ) && (job_op == PD_CMD_RELEASE) && (old_count >= 16'd8));

  c_dec_move_refused :
  cover property (@(posedge clk) disable iff (!rst_n) mov_phase_end && mov_fail);

endmodule

bind pd_csr pd_csr_cov_sva u_pd_csr_cov_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .apb_psel   (apb_psel),
    .apb_penable(apb_penable),
    .apb_pwrite (apb_pwrite),
    .apb_pready (apb_pready),
    .apb_pslverr(apb_pslverr),
    .apb_paddr  (apb_paddr),
    .apb_prdata (apb_prdata)
);

bind pd_rcfg pd_rcfg_cov_sva u_pd_rcfg_cov_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .drain_q        (drain_q),
    .old_drained    (old_drained),
    .job_op         (job_op),
    .rcfg_epoch     (rcfg_epoch),
    .rcfg_epoch_cnt0(rcfg_epoch_cnt0),
    .rcfg_epoch_cnt1(rcfg_epoch_cnt1),
    .mov_phase_end  (mov_phase_end),
    .mov_fail       (mov_fail)
);
