module pd_qos_regulators (
    clk,
    rst_n,
    csr_qos_peak_int,
    csr_qos_peak_tol,
    csr_qos_sust_int,
    csr_qos_sust_tol,
    csr_qos_guar_int,
    csr_qos_guar_lim,
    restart,
    backlog,
    gnt_cnt,
    peak_one,
    peak_two,
    sust_one,
    sust_two,
    behind
);

  /* verilator lint_off UNUSEDPARAM */
  // shared table, of which this unit reads a few entries
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam REQS = PD_REQS;
  localparam INT_W = PD_QOS_INT_W;
  localparam TOL_W = PD_QOS_TOL_W;
  localparam CNT_W = PD_CHAN_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire [REQS*INT_W-1:0] csr_qos_peak_int;
  input wire [REQS*TOL_W-1:0] csr_qos_peak_tol;
  input wire [REQS*INT_W-1:0] csr_qos_sust_int;
  input wire [REQS*TOL_W-1:0] csr_qos_sust_tol;
  input wire [REQS*INT_W-1:0] csr_qos_guar_int;
  input wire [REQS*TOL_W-1:0] csr_qos_guar_lim;
  input wire [REQS-1:0] restart;
  input wire [REQS-1:0] backlog;
  input wire [REQS*CNT_W-1:0] gnt_cnt;
  output wire [REQS-1:0] peak_one;
  output wire [REQS-1:0] peak_two;
  output wire [REQS-1:0] sust_one;
  output wire [REQS-1:0] sust_two;
  output wire [REQS-1:0] behind;

  genvar r;
  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_req

      pd_qos_gcra u_peak (
          .clk     (clk),
          .rst_n   (rst_n),
          .cfg_int (csr_qos_peak_int[r*INT_W+:INT_W]),
          .cfg_tol (csr_qos_peak_tol[r*TOL_W+:TOL_W]),
          .restart (restart[r]),
          .gnt_cnt (gnt_cnt[r*CNT_W+:CNT_W]),
          .conf_one(peak_one[r]),
          .conf_two(peak_two[r])
      );

      pd_qos_gcra u_sust (
          .clk     (clk),
          .rst_n   (rst_n),
          .cfg_int (csr_qos_sust_int[r*INT_W+:INT_W]),
          .cfg_tol (csr_qos_sust_tol[r*TOL_W+:TOL_W]),
          .restart (restart[r]),
          .gnt_cnt (gnt_cnt[r*CNT_W+:CNT_W]),
          .conf_one(sust_one[r]),
          .conf_two(sust_two[r])
      );

      pd_qos_guar u_guar (
          .clk    (clk),
          .rst_n  (rst_n),
          .cfg_int(csr_qos_guar_int[r*INT_W+:INT_W]),
          .cfg_lim(csr_qos_guar_lim[r*TOL_W+:TOL_W]),
          .restart(restart[r]),
          .backlog(backlog[r]),
          .gnt_cnt(gnt_cnt[r*CNT_W+:CNT_W]),
          .behind (behind[r])
      );
    end
  endgenerate

endmodule
