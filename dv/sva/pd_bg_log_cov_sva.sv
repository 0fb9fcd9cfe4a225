module pd_bg_log_cov_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 1:0] mem_b_vld,
    input logic [21:0] mem_b_rid,
    input logic [ 1:0] mem_b_err,
    input logic        dec_bg_xlt_vld,
    input logic        dec_bg_xlt_hit,
    input logic        log_reg_req,
    input logic        log_reg_we,
    input logic [ 7:0] log_reg_addr,
    input logic [31:0] log_reg_wdata,
    input logic [ 3:0] log_reg_strb,
    input logic        log_reg_done,
    input logic [31:0] log_reg_rdata,
    input logic        log_reg_err
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  // write errors by source
  logic [1:0] err_host;
  logic [1:0] err_wb;
  logic [1:0] err_zero;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [2:0] src;
      logic       scrub;
      src = mem_b_rid[c*PD_RID_W+PD_LD_SRC_LSB+:3];
      scrub = mem_b_rid[c*PD_RID_W+PD_LD_IDX_LSB+7];
      err_host[c] = mem_b_vld[c] && mem_b_err[c] && (src < PD_SRC_BG);
      err_wb[c] = mem_b_vld[c] && mem_b_err[c] && (src == PD_SRC_BG) && scrub;
      err_zero[c] = mem_b_vld[c] && mem_b_err[c] && (src == PD_SRC_BG) && !scrub;
    end
  end

  c_write_err_host :
  cover property (@(posedge clk) disable iff (!rst_n) |err_host);

  c_write_err_wb :
  cover property (@(posedge clk) disable iff (!rst_n) |err_wb);

  c_write_err_zero :
  cover property (@(posedge clk) disable iff (!rst_n) |err_zero);

  // a translation miss gives a host entry without an address
  c_host_entry_no_addr :
  cover property (@(posedge clk) disable iff (!rst_n) dec_bg_xlt_vld && !dec_bg_xlt_hit);

  // log heads read, for their overflow count
  logic head_read_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_read_q <= 1'b0;
    end else if (log_reg_req) begin
      head_read_q <= !log_reg_we && (log_reg_addr[3:0] == 4'h0);
    end
  end

  c_log_overflow :
  cover property (@(posedge clk) disable iff (!rst_n)
    log_reg_done && head_read_q && !log_reg_err && (log_reg_rdata[31:16] != 16'd0));

  c_log_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
    log_reg_req && log_reg_we && (log_reg_addr[3:0] == 4'hC) && log_reg_strb[0] && log_reg_wdata[0]);

  c_log_clear_ovf :
  cover property (@(posedge clk) disable iff (!rst_n)
    log_reg_req && log_reg_we && (log_reg_addr[3:0] == 4'hC) && log_reg_strb[0] && log_reg_wdata[1]);

endmodule

bind pd_bg_log pd_bg_log_cov_sva u_pd_bg_log_cov_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .mem_b_vld     (mem_b_vld),
    .mem_b_rid     (mem_b_rid),
    .mem_b_err     (mem_b_err),
    .dec_bg_xlt_vld(dec_bg_xlt_vld),
    .dec_bg_xlt_hit(dec_bg_xlt_hit),
    .log_reg_req   (log_reg_req),
    .log_reg_we    (log_reg_we),
    .log_reg_addr  (log_reg_addr),
    .log_reg_wdata (log_reg_wdata),
    .log_reg_strb  (log_reg_strb),
    .log_reg_done  (log_reg_done),
    .log_reg_rdata (log_reg_rdata),
    .log_reg_err   (log_reg_err)
);
