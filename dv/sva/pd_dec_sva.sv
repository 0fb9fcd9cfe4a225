module pd_dec_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        hin_req_vld,
    input logic [ 7:0] hin_req_idx,
    input logic [ 1:0] hin_req_op,
    input logic [ 6:0] hin_req_slot,
    input logic        hin_req_perr,
    input logic        dec_vld,
    input logic [ 7:0] dec_idx,
    input logic [ 1:0] dec_op,
    input logic [ 6:0] dec_slot,
    input logic        dec_perr,
    input logic        dec_err,
    input logic        dec_busy,
    input logic        vld_s2,
    input logic        hit_s2,
    input logic        is3_s2,
    input logic [ 7:0] gofs_s2,
    input logic [ 2:0] gran_s2,
    input logic [33:0] q_s2,
    input logic        vld_s4,
    input logic        hit_s4,
    input logic [31:0] quot_s4,
    input logic [ 1:0] rem_s4
);

  localparam int Lat = 5;

  // fixed latency, nothing created or lost
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) hin_req_vld |-> ##Lat dec_vld);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vld |-> $past(hin_req_vld, Lat));

  // fields pass through unchanged
  a_pass :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vld |-> dec_idx == $past(
      hin_req_idx, Lat
  ) && dec_op == $past(
      hin_req_op, Lat
  ) && dec_slot == $past(
      hin_req_slot, Lat
  ) && dec_perr == $past(
      hin_req_perr, Lat
  ));

  // a protocol error is decided downstream
  a_perr_no_err :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vld && dec_perr |-> !dec_err);

  a_err_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) dec_err |-> dec_vld);

  // busy covers every stage
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    hin_req_vld |=> dec_busy ##1 dec_busy ##1 dec_busy ##1 dec_busy ##1 dec_busy);

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_busy |-> !dec_vld && !$past(
      hin_req_vld
  ));

  // divide by three: quotient and remainder reproduce the dividend
  a_div3 :
  assert property (@(posedge clk) disable iff (!rst_n) vld_s4 && hit_s4 && $past(
      is3_s2, 2
  ) |-> rem_s4 < 2'd3 && 64'(quot_s4) * 64'd3 + 64'(rem_s4) == 64'($past(
      q_s2, 2
  )));

  // a 3-way decode of the first and of the last line of a granule
  logic [7:0] gran_last;
  assign gran_last = 8'((10'd4 << gran_s2) - 10'd1);

  c_dec3_gran_first :
  cover property (@(posedge clk) disable iff (!rst_n) vld_s2 && hit_s2 && is3_s2 && (gofs_s2 == 8'd0));

  c_dec3_gran_last :
  cover property (@(posedge clk) disable iff (!rst_n)
    vld_s2 && hit_s2 && is3_s2 && (gofs_s2 == gran_last));

  a_pow2_rem :
  assert property (@(posedge clk) disable iff (!rst_n) vld_s4 && !$past(
      is3_s2, 2
  ) |-> rem_s4 == 2'd0);

endmodule

module pd_dec_rev_sva (
    input logic clk,
    input logic rst_n,
    input logic sf_xlt_vld,
    input logic dec_xlt_vld,
    input logic dec_xlt_hit
);

  localparam int Lat = 3;

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) sf_xlt_vld |-> ##Lat dec_xlt_vld);

  a_no_spurious :
  assert property (@(posedge clk) disable iff (!rst_n) dec_xlt_vld |-> $past(sf_xlt_vld, Lat));

  a_hit_qualified :
  assert property (@(posedge clk) disable iff (!rst_n) dec_xlt_hit |-> dec_xlt_vld);

endmodule

bind pd_dec pd_dec_sva u_pd_dec_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .hin_req_vld (hin_req_vld),
    .hin_req_idx (hin_req_idx),
    .hin_req_op  (hin_req_op),
    .hin_req_slot(hin_req_slot),
    .hin_req_perr(hin_req_perr),
    .dec_vld     (dec_vld),
    .dec_idx     (dec_idx),
    .dec_op      (dec_op),
    .dec_slot    (dec_slot),
    .dec_perr    (dec_perr),
    .dec_err     (dec_err),
    .dec_busy    (dec_busy),
    .vld_s2      (vld_s2),
    .hit_s2      (hit_s2),
    .is3_s2      (is3_s2),
    .gofs_s2     (gofs_s2),
    .gran_s2     (gran_s2),
    .q_s2        (q_s2),
    .vld_s4      (vld_s4),
    .hit_s4      (hit_s4),
    .quot_s4     (quot_s4),
    .rem_s4      (rem_s4)
);

bind pd_dec_rev pd_dec_rev_sva u_pd_dec_rev_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .sf_xlt_vld (sf_xlt_vld),
    .dec_xlt_vld(dec_xlt_vld),
    .dec_xlt_hit(dec_xlt_hit)
);
