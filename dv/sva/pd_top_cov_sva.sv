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
    input logic [  1:0] mem_r_poison,
    input logic [  1:0] mem_b_vld,
    input logic [ 19:0] mem_b_hidx,
    input logic [  1:0] qos_gnt_vld,
    input logic [139:0] qos_gnt_desc,
    input logic [  3:0] host_rst_n,
    input logic [  3:0] host_ndc_vld,
    input logic [  3:0] host_dc_vld,
    input logic [  3:0] host_snp_vld
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam int Entries = PD_HAZ_LINES;
  localparam int LD_W = PD_LD_W;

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

  // scrub reads at memory by scrub slot, host partial writes at memory by hazard entry
  localparam int Slots = PD_SCRUB_SLOTS;
  localparam int LineW = PD_CLINE_W;

  logic [  Slots-1:0] scrub_vld_q       [2];
  logic [  LineW-1:0] scrub_line_q      [2] [  Slots];
  logic [        9:0] scrub_hidx_q      [2] [  Slots];
  logic [Entries-1:0] pwr_vld_q         [2];
  logic [  LineW-1:0] pwr_line_q        [2] [Entries];
  logic [        1:0] pwr_meets_scrub_q;
  logic [        1:0] scrub_meets_pwr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < 2; c++) begin
        scrub_vld_q[c] <= '0;
        pwr_vld_q[c]   <= '0;
      end
      pwr_meets_scrub_q <= '0;
      scrub_meets_pwr_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        logic [LD_W-1:0] iss;
        logic [LD_W-1:0] gnt;
        iss = sf_iss_desc[c*LD_W+:LD_W];
        gnt = qos_gnt_desc[c*LD_W+:LD_W];

        // retire, then issue
        if (mem_r_vld[c]) begin
          for (int s = 0; s < Slots; s++) begin
            if (scrub_hidx_q[c][s] == mem_r_hidx[c*10+:10]) scrub_vld_q[c][s] <= 1'b0;
          end
        end
        if (mem_b_vld[c]) pwr_vld_q[c][mem_b_hidx[c*10+:10]] <= 1'b0;
        if (sf_iss_vld[c] && (iss[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_RD)) begin
          scrub_vld_q[c][iss[2:0]]  <= 1'b1;
          scrub_line_q[c][iss[2:0]] <= iss[PD_LD_CLINE_LSB+:LineW];
          scrub_hidx_q[c][iss[2:0]] <= sf_iss_hidx[c*10+:10];
        end
        if (sf_iss_vld[c] && (iss[PD_LD_OP_LSB+:3] == PD_LOP_PWR)) begin
          pwr_vld_q[c][sf_iss_hidx[c*10+:10]]  <= 1'b1;
          pwr_line_q[c][sf_iss_hidx[c*10+:10]] <= iss[PD_LD_CLINE_LSB+:LineW];
        end

        // grants that meet the other kind at memory; the wide search runs only on a
        // scrub grant, which is rare
        pwr_meets_scrub_q[c] <= 1'b0;
        scrub_meets_pwr_q[c] <= 1'b0;
        if (qos_gnt_vld[c] && (gnt[PD_LD_OP_LSB+:3] == PD_LOP_PWR)) begin
          for (int s = 0; s < Slots; s++) begin
            if (scrub_vld_q[c][s] && (scrub_line_q[c][s] == gnt[PD_LD_CLINE_LSB+:LineW])) begin
              pwr_meets_scrub_q[c] <= 1'b1;
            end
          end
        end
        if (qos_gnt_vld[c] && (gnt[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_RD)) begin
          for (int e = 0; e < Entries; e++) begin
            if (pwr_vld_q[c][e] && (pwr_line_q[c][e] == gnt[PD_LD_CLINE_LSB+:LineW])) begin
              scrub_meets_pwr_q[c] <= 1'b1;
            end
          end
        end
      end
    end
  end

  c_pwr_meets_scrub :
  cover property (@(posedge clk) disable iff (!rst_n) |pwr_meets_scrub_q);

  c_scrub_meets_pwr :
  cover property (@(posedge clk) disable iff (!rst_n) |scrub_meets_pwr_q);

  // a port reset asserted in the cycle a completion or snoop leaves or within two cycles after
  logic [3:0] host_rst_q;
  logic [3:0] cmp_q1;
  logic [3:0] cmp_q2;
  logic [3:0] snp_q1;
  logic [3:0] snp_q2;
  logic [3:0] rst_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rst_q <= '0;
      cmp_q1 <= '0;
      cmp_q2 <= '0;
      snp_q1 <= '0;
      snp_q2 <= '0;
    end else begin
      host_rst_q <= host_rst_n;
      cmp_q1 <= host_ndc_vld | host_dc_vld;
      cmp_q2 <= cmp_q1;
      snp_q1 <= host_snp_vld;
      snp_q2 <= snp_q1;
    end
  end

  assign rst_start = host_rst_q & ~host_rst_n;

  c_port_reset_cmp :
  cover property (@(posedge clk) disable iff (!rst_n)
    |(rst_start & (host_ndc_vld | host_dc_vld | cmp_q1 | cmp_q2)));

  c_port_reset_snp :
  cover property (@(posedge clk) disable iff (!rst_n) |(rst_start & (host_snp_vld | snp_q1 | snp_q2)));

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
    .mem_r_poison(mem_r_poison),
    .mem_b_vld   (mem_b_vld),
    .mem_b_hidx  (mem_b_hidx),
    .qos_gnt_vld (qos_gnt_vld),
    .qos_gnt_desc(qos_gnt_desc),
    .host_rst_n  (host_rst_n),
    .host_ndc_vld(host_ndc_vld),
    .host_dc_vld (host_dc_vld),
    .host_snp_vld(host_snp_vld)
);
