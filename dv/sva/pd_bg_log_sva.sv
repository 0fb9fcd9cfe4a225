module pd_bg_log_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 4:0] cap_pop,
    input logic [ 4:0] cap_empty,
    input logic [ 2:0] route_state,
    input logic        take,
    input logic        log_rev_req,
    input logic [10:0] log_rev_addr,
    input logic        log_rev_gnt,
    input logic        rev_gnt_s1,
    input logic        rev_gnt_s2,
    input logic [ 3:0] pend_hosts,
    input logic        bg_xlt_vld,
    input logic [ 2:0] xlt_vld_pipe,
    input logic        dec_bg_xlt_vld,
    input logic        res_vld,
    input logic [ 4:0] log_push,
    input logic [ 4:0] log_pop,
    input logic [ 4:0] log_empty,
    input logic [ 3:0] bg_err_event,
    input logic        bg_fm_event,
    input logic        log_reg_req,
    input logic        log_reg_done,
    input logic        log_reg_err,
    input logic [ 1:0] mem_r_vld,
    input logic [ 1:0] mem_r_drop,
    input logic [ 1:0] mem_b_vld,
    input logic [ 1:0] mem_b_drop,
    input logic [ 2:0] ev_kind,
    input logic        ev_timeout
);

  localparam logic [2:0] KindMemProto = 3'd6;

  localparam logic [2:0] StIdle = 3'd0;
  localparam logic [2:0] StFm = 3'd2;
  localparam logic [2:0] StRev = 3'd3;
  localparam logic [2:0] StCheck = 3'd5;
  localparam logic [2:0] StXlt = 3'd6;

  wire routing_quiet = !log_rev_req && !rev_gnt_s1 && !rev_gnt_s2 && !bg_xlt_vld &&
      xlt_vld_pipe == 3'd0 && !res_vld && pend_hosts == 4'd0;

  // capture queues
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) (cap_pop & cap_empty) == 5'd0);

  a_pop_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cap_pop));

  // one routing at a time
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> route_state == StIdle &&
      routing_quiet);

  a_req_state :
  assert property (@(posedge clk) disable iff (!rst_n) log_rev_req |-> route_state == StRev);

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) log_rev_req && !log_rev_gnt |=>
      log_rev_req && $stable(
      log_rev_addr
  ));

  a_req_drop :
  assert property (@(posedge clk) disable iff (!rst_n) log_rev_req && log_rev_gnt |=> !log_rev_req);

  a_xlt_state :
  assert property (@(posedge clk) disable iff (!rst_n) bg_xlt_vld |-> $past(route_state == StXlt));

  // reverse data only two cycles after the unit's own grant
  a_rev_own :
  assert property (@(posedge clk) disable iff (!rst_n) rev_gnt_s2 |-> $past(
      log_rev_req && log_rev_gnt, 2
  ));

  a_check_after_data :
  assert property (@(posedge clk) disable iff (!rst_n) route_state == StCheck |-> $past(
      rev_gnt_s2
  ));

  // translation results only when asked, and always three cycles later
  a_xlt_asked :
  assert property (@(posedge clk) disable iff (!rst_n) dec_bg_xlt_vld |-> xlt_vld_pipe[2]);

  a_xlt_answered :
  assert property (@(posedge clk) disable iff (!rst_n) xlt_vld_pipe[2] |-> dec_bg_xlt_vld);

  // log pushes and pops
  a_fm_push :
  assert property (@(posedge clk) disable iff (!rst_n) log_push[4] == (route_state == StFm));

  a_host_push_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(log_push[3:0]));

  a_pop_by_register :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop != 5'd0 |-> log_reg_req);

  a_events :
  assert property (@(posedge clk) disable iff (!rst_n) {bg_fm_event, bg_err_event} == $past(
      log_push
  ));

  a_empty_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {log_empty, cap_empty, route_state, log_rev_req, bg_xlt_vld}
  ));

  // a dropped beat comes in place of its channel's return, and its event
  // goes to the fabric manager alone, with no reverse read
  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mem_r_vld & mem_r_drop) == 2'd0 && (mem_b_vld & mem_b_drop) == 2'd0);

  a_proto_fm_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_state != StIdle && ev_kind == KindMemProto |-> ev_timeout && !log_rev_req);

  // register answers
  a_reg_answer :
  assert property (@(posedge clk) disable iff (!rst_n) log_reg_req |=> log_reg_done);

  a_reg_done :
  assert property (@(posedge clk) disable iff (!rst_n) log_reg_done |-> $past(log_reg_req));

  a_reg_err :
  assert property (@(posedge clk) disable iff (!rst_n) log_reg_err |-> log_reg_done);

endmodule

bind pd_bg_log pd_bg_log_sva u_pd_bg_log_sva (.*);
