module pd_qos_arb_fv #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit
);

  localparam WAIT_W = $clog2(REQS + 1);

  logic [REQS-1:0] gnt;

  pd_qos_arb #(
      .REQS(REQS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .elig  (elig),
      .behind(behind),
      .credit(credit),
      .gnt   (gnt)
  );

  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

  wire  [  REQS-1:0] guar_req = elig & behind;
  wire  [  REQS-1:0] share_req = elig & credit;
  wire               guar_turn = guar_req != '0;

  // cycles each requester has waited in its class
  logic [WAIT_W-1:0] guar_wait_q                [REQS];
  logic [WAIT_W-1:0] share_wait_q               [REQS];

  always @(posedge clk or negedge rst_n) begin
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

  always @* begin
    if (rst_n) begin
      // one grant, to an eligible requester, whenever one is eligible
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~elig) == '0);
      assert ((elig != '0) == (gnt != '0));

      // a requester that stays in its class is served within REQS turns
      for (int r = 0; r < REQS; r++) begin
        assert (guar_wait_q[r] < REQS);
        assert (share_wait_q[r] < REQS);
      end
    end
  end

  // reachability: the longest wait of each class, first and last requester
  always @* begin
    if (rst_n) begin
      cover (guar_wait_q[0] == REQS - 1 && gnt[0]);
      cover (guar_wait_q[REQS-1] == REQS - 1 && gnt[REQS-1]);
      cover (share_wait_q[0] == REQS - 1 && gnt[0]);
      cover (share_wait_q[REQS-1] == REQS - 1 && gnt[REQS-1]);
    end
  end

endmodule
