module pd_bg_san_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        rcfg_san_vld,
    input logic        bg_san_busy,
    input logic        bg_san_done,
    input logic        san_req_vld,
    input logic        qos_bg_pop,
    input logic [ 5:0] buf_count,
    input logic [21:0] san_sent,
    input logic [21:0] san_acked,
    input logic [ 1:0] ack_s1
);

  localparam int BufDepth = 32;
  localparam int Lines = 1 << 21;

  // one sanitize at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_san_vld |-> !bg_san_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bg_san_done |-> !bg_san_busy);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) bg_san_done |=> !bg_san_done);

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bg_san_done |-> $past(bg_san_busy));

  // background buffer budget
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buf_count) <= BufDepth);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) qos_bg_pop |-> buf_count != 6'd0);

  // every write sent once and answered once
  a_sent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(san_sent) <= Lines);

  a_acked_behind :
  assert property (@(posedge clk) disable iff (!rst_n) san_acked <= san_sent);

  a_ack_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ack_s1 != 2'b00 |-> bg_san_busy);

  a_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) san_req_vld |-> $past(bg_san_busy));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bg_san_busy, bg_san_done, san_req_vld}
  ));

endmodule

module pd_bg_sva (
    input logic clk,
    input logic rst_n,
    input logic csr_bg_req,
    input logic bg_csr_done,
    input logic bg_csr_err
);

  // each register access answered once, in the next cycle
  a_done_next :
  assert property (@(posedge clk) disable iff (!rst_n) bg_csr_done |-> $past(csr_bg_req));

  a_req_answered :
  assert property (@(posedge clk) disable iff (!rst_n) csr_bg_req |=> bg_csr_done);

  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) bg_csr_err |-> bg_csr_done);

endmodule

bind pd_bg_san pd_bg_san_sva u_pd_bg_san_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rcfg_san_vld(rcfg_san_vld),
    .bg_san_busy (bg_san_busy),
    .bg_san_done (bg_san_done),
    .san_req_vld (san_req_vld),
    .qos_bg_pop  (qos_bg_pop),
    .buf_count   (buf_count),
    .san_sent    (san_sent),
    .san_acked   (san_acked),
    .ack_s1      (ack_s1)
);

bind pd_bg pd_bg_sva u_pd_bg_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .csr_bg_req (csr_bg_req),
    .bg_csr_done(bg_csr_done),
    .bg_csr_err (bg_csr_err)
);
