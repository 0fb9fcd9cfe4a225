module pd_qos_arb_fv #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit,
    input logic [REQS-1:0] borrow
);

  localparam WAIT_W = $clog2(REQS + 2);
  localparam RUN_LIMIT = 15;
  localparam OPEN_LIMIT = (RUN_LIMIT + 1) * REQS;
  localparam OPEN_W = $clog2(OPEN_LIMIT + 1);

  logic [REQS-1:0] gnt;

  pd_qos_arb #(
      .REQS(REQS)
  ) dut (
      .clk   (clk),
      .rst_n (rst_n),
      .elig  (elig),
      .behind(behind),
      .credit(credit),
      .borrow(borrow),
      .gnt   (gnt)
  );

  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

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

  always @(posedge clk or negedge rst_n) begin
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

  always @* begin
    if (rst_n) begin
      // one grant, to an eligible requester, whenever one is eligible
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~elig) == '0);
      assert ((elig != '0) == (gnt != '0));

      // no 16th guarantee grant in a row while a requester that is not behind is eligible
      assert (!(guar_gnt && at_limit));

      // class order, with credit holders first at the limit
      if (guar_req != '0 && !at_limit) assert (guar_gnt);
      if (at_limit) assert (share_gnt);
      if (share_gnt && share_req != '0) assert ((gnt & credit) != '0);
      if (share_gnt && share_req == '0 && borrow_req != '0) assert ((gnt & borrow) != '0);

      for (int r = 0; r < REQS; r++) begin
        // behind: REQS - 1 guarantee grants to others and one forced share grant
        assert (guar_wait_q[r] <= REQS);

        // eligible with credit and not behind: REQS - 1 share grants to others
        assert (share_wait_q[r] < REQS);

        // the same in cycles, each share grant after at most RUN_LIMIT guarantee grants
        assert (open_wait_q[r] < OPEN_LIMIT);

        // able to borrow and not behind: the same, while no credit holder is granted
        assert (borrow_wait_q[r] < REQS);
        assert (borrow_cycles_q[r] < OPEN_LIMIT);
      end
    end
  end

  // reachability: forced grants and the longest waits, first and last requester
  always @* begin
    if (rst_n) begin
      cover (run_q == RUN_LIMIT && guar_req != '0 && gnt[0] && !behind[0]);
      cover (run_q == RUN_LIMIT && guar_req != '0 && gnt[REQS-1] && !behind[REQS-1]);
      cover (run_q == RUN_LIMIT - 1 && guar_gnt && open_req != '0);
      cover (guar_wait_q[0] == REQS && gnt[0]);
      cover (guar_wait_q[REQS-1] == REQS && gnt[REQS-1]);
      cover (share_wait_q[0] == REQS - 1 && gnt[0]);
      cover (share_wait_q[REQS-1] == REQS - 1 && gnt[REQS-1]);
      cover (open_wait_q[0] == OPEN_LIMIT - 1 && gnt[0]);
      cover (open_wait_q[REQS-1] == OPEN_LIMIT - 1 && gnt[REQS-1]);
      cover (borrow_wait_q[0] == REQS - 1 && gnt[0]);
      cover (borrow_wait_q[REQS-1] == REQS - 1 && gnt[REQS-1]);
      cover (borrow_cycles_q[0] == OPEN_LIMIT - 1 && gnt[0]);
      cover (borrow_cycles_q[REQS-1] == OPEN_LIMIT - 1 && gnt[REQS-1]);
      cover (run_q == RUN_LIMIT && share_req == '0 && borrow_req != '0 && guar_req != '0 && gnt[0]);
    end
  end

endmodule
