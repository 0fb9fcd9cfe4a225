module pd_qos_arb_fv_sva #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit,
    input logic [REQS-1:0] gnt
);

  localparam WAIT_W = $clog2(REQS + 1);

  wire  [  REQS-1:0] guar_req = elig & behind;
  wire  [  REQS-1:0] share_req = elig & credit;
  wire               guar_turn = guar_req != '0;

  // cycles each requester has waited in its class
  logic [WAIT_W-1:0] guar_wait_q                [REQS];
  logic [WAIT_W-1:0] share_wait_q               [REQS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < REQS; r++) begin
        guar_wait_q[r]  <= '0;
        share_wait_q[r] <= '0;
      end
    end else begin
      for (int r = 0; r < REQS; r++) begin
        guar_wait_q[r] <= (guar_req[r] && !gnt[r]) ? guar_wait_q[r] + 1'b1 : '0;
        if (!share_req[r] || gnt[r]) share_wait_q[r] <= '0;
        else if (!guar_turn) share_wait_q[r] <= share_wait_q[r] + 1'b1;
      end
    end
  end

  // one grant, to an eligible requester, whenever one is eligible
  a_fv_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt) && (gnt & ~elig) == '0)
  else $error("pd_qos_arb: grant %b for eligible %b", gnt, elig);

  a_fv_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (elig != '0) == (gnt != '0))
  else $error("pd_qos_arb: idle with eligible %b", elig);

  // a requester that stays in its class is served within REQS turns
  for (genvar r = 0; r < REQS; r++) begin : g_req
    a_fv_guar_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(guar_wait_q[r]) < REQS)
    else $error("pd_qos_arb: requester %0d behind its guarantee waited %0d turns", r, REQS);

    a_fv_share_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(share_wait_q[r]) < REQS)
    else $error("pd_qos_arb: requester %0d with credit waited %0d turns", r, REQS);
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
    .gnt   (gnt)
);
