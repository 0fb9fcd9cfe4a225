module pd_qos_arb_fv_sva #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit,
    input logic [REQS-1:0] borrow,
    input logic [REQS-1:0] gnt
);

  localparam WAIT_W = $clog2(REQS + 2);
  localparam RUN_LIMIT = 15;
  localparam OPEN_LIMIT = (RUN_LIMIT + 1) * REQS;
  localparam OPEN_W = $clog2(OPEN_LIMIT + 1);

  wire  [  REQS-1:0] guar_req = elig & behind;
  wire  [  REQS-1:0] open_req = elig & ~behind;
  wire  [  REQS-1:0] share_req = open_req & credit;
  wire  [  REQS-1:0] borrow_req = open_req & borrow;
  wire               guar_gnt = (gnt & behind) != '0;
  wire               share_gnt = (gnt & ~behind) != '0;
  wire               credit_gnt = share_gnt && share_req != '0;

  // guarantee grants in a row, and waits of each requester
  logic [       4:0] run_q;
  logic [WAIT_W-1:0] guar_wait_q                               [REQS];
  logic [WAIT_W-1:0] share_wait_q                              [REQS];
  logic [OPEN_W-1:0] open_wait_q                               [REQS];
  logic [WAIT_W-1:0] borrow_wait_q                             [REQS];
  logic [OPEN_W-1:0] borrow_cycles_q                           [REQS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      for (int r = 0; r < REQS; r++) begin
        guar_wait_q[r] <= '0;
        share_wait_q[r] <= '0;
        open_wait_q[r] <= '0;
        borrow_wait_q[r] <= '0;
        borrow_cycles_q[r] <= '0;
      end
    end else begin
      if (share_gnt) run_q <= '0;
      else if (guar_gnt && run_q != 5'd31) run_q <= run_q + 1'b1;
      for (int r = 0; r < REQS; r++) begin
        guar_wait_q[r] <= (guar_req[r] && !gnt[r]) ? guar_wait_q[r] + 1'b1 : '0;
        if (!share_req[r] || gnt[r]) share_wait_q[r] <= '0;
        else if (share_gnt) share_wait_q[r] <= share_wait_q[r] + 1'b1;
        open_wait_q[r] <= (share_req[r] && !gnt[r]) ? open_wait_q[r] + 1'b1 : '0;

        // a grant to a credit holder starts the borrow waits again
        if (!borrow_req[r] || gnt[r] || credit_gnt) borrow_wait_q[r] <= '0;
        else if (share_gnt) borrow_wait_q[r] <= borrow_wait_q[r] + 1'b1;
        if (!borrow_req[r] || gnt[r] || credit_gnt) borrow_cycles_q[r] <= '0;
        else borrow_cycles_q[r] <= borrow_cycles_q[r] + 1'b1;
      end
    end
  end

  wire at_limit = run_q >= RUN_LIMIT && open_req != '0;

  // one grant, to an eligible requester, whenever one is eligible
  a_fv_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt) && (gnt & ~elig) == '0)
  else $error("pd_qos_arb: grant %b for eligible %b", gnt, elig);

  a_fv_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (elig != '0) == (gnt != '0))
  else $error("pd_qos_arb: idle with eligible %b", elig);

  // at most RUN_LIMIT guarantee grants in a row while a requester not behind is eligible
  a_fv_guar_run :
  assert property (@(posedge clk) disable iff (!rst_n) !(guar_gnt && at_limit))
  else $error("pd_qos_arb: guarantee grant %0d in a row, %b not behind", run_q + 1, open_req);

  // class order, with credit holders first at the limit
  a_fv_guar_first :
  assert property (@(posedge clk) disable iff (!rst_n) guar_req != '0 && !at_limit |-> guar_gnt)
  else $error("pd_qos_arb: grant %b passed requesters %b behind", gnt, guar_req);

  a_fv_limit_share :
  assert property (@(posedge clk) disable iff (!rst_n) at_limit |-> share_gnt)
  else $error("pd_qos_arb: grant %b at the limit, %b not behind", gnt, open_req);

  a_fv_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && share_req != '0 |-> (gnt & credit) != '0)
  else $error("pd_qos_arb: share grant %b passed credit holders %b", gnt, share_req);

  a_fv_borrow_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && share_req == '0 && borrow_req != '0 |-> (gnt & borrow) != '0)
  else $error("pd_qos_arb: share grant %b passed borrowers %b", gnt, borrow_req);

  for (genvar r = 0; r < REQS; r++) begin : g_req
    a_fv_guar_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(guar_wait_q[r]) <= REQS)
    else $error("pd_qos_arb: requester %0d behind its guarantee waited %0d cycles", r, REQS + 1);

    a_fv_share_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(share_wait_q[r]) < REQS)
    else $error("pd_qos_arb: requester %0d with credit waited %0d share grants", r, REQS);

    a_fv_open_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(open_wait_q[r]) < OPEN_LIMIT)
    else $error("pd_qos_arb: requester %0d with credit waited %0d cycles", r, OPEN_LIMIT);

    a_fv_borrow_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(borrow_wait_q[r]) < REQS)
    else $error("pd_qos_arb: requester %0d able to borrow waited %0d share grants", r, REQS);

    a_fv_borrow_cycles :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(borrow_cycles_q[r]) < OPEN_LIMIT)
    else $error("pd_qos_arb: requester %0d able to borrow waited %0d cycles", r, OPEN_LIMIT);
  end

endmodule

bind pd_qos_arb pd_qos_arb_fv_sva #(
    .REQS(REQS)
) u_pd_qos_arb_fv_sva (
    .clk   (clk),
    .rst_n (rst_n),
    .elig  (elig),
    .behind(behind),
    .credit(credit),
    .borrow(borrow),
    .gnt   (gnt)
);
