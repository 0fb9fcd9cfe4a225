module pd_top_cov_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         drain_q,
    input logic         old_drained,
    input logic [  2:0] job_op,
    input logic [  1:0] job_host,
    input logic [  6:0] sf_trk_count,
    input logic [  7:0] qos_reg_held,
    input logic [  1:0] sf_iss_vld,
    input logic [139:0] sf_iss_desc,
    input logic [ 19:0] sf_iss_hidx,
    input logic [  1:0] mem_r_vld,
    input logic [ 19:0] mem_r_hidx,
    input logic [  1:0] mem_r_poison
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam int Entries = 1024;

  // the tracker count stands for open snoops of any block
  c_release_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      drain_q
  ) && (job_op == PD_CMD_RELEASE) && (sf_trk_count != 7'd0));

  c_unshare_regulated :
  cover property (@(posedge clk) disable iff (!rst_n)
    drain_q && !old_drained && (job_op == PD_CMD_REMOVE_SHARER) &&
    (qos_reg_held[job_host*2+:2] != 2'b00));

  // host reads of shared lines by hazard entry, because the read return
  // carries no shared flag
  logic [Entries-1:0] shared_read_q [2];
  logic [        1:0] poison_shared;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (sf_iss_vld[c]) begin
        shared_read_q[c][sf_iss_hidx[c*10+:10]] <= sf_iss_desc[c*70+PD_LD_SHARED] &&
            (sf_iss_desc[c*70+PD_LD_OP_LSB+:3] == PD_LOP_RD) &&
            (sf_iss_desc[c*70+PD_LD_SRC_LSB+:3] < PD_SRC_BG);
      end
    end
  end

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      poison_shared[c] = mem_r_vld[c] && mem_r_poison[c] && shared_read_q[c][mem_r_hidx[c*10+:10]];
    end
  end

  c_poison_shared :
  cover property (@(posedge clk) disable iff (!rst_n) |poison_shared);

endmodule

bind pd_top pd_top_cov_sva u_pd_top_cov_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .drain_q     (u_rcfg.drain_q),
    .old_drained (u_rcfg.old_drained),
    .job_op      (u_rcfg.job_op),
    .job_host    (u_rcfg.job_host),
    .sf_trk_count(sf_trk_count),
    .qos_reg_held(qos_reg_held),
    .sf_iss_vld  (sf_iss_vld),
    .sf_iss_desc (sf_iss_desc),
    .sf_iss_hidx (sf_iss_hidx),
    .mem_r_vld   (mem_r_vld),
    .mem_r_hidx  (mem_r_hidx),
    .mem_r_poison(mem_r_poison)
);
