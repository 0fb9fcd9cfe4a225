module pd_qos_dwrr_fv #(
    parameter REQS = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic [  REQS-1:0] elig_any,
    input logic [REQS*8-1:0] weight,
    input logic [REQS*2-1:0] gnt_cnt,
    input logic [  REQS-1:0] restart
);

  localparam DEF_W = 10;
  localparam SUM_W = 12;

  logic [REQS-1:0] credit;
  logic [REQS-1:0] credit_next;
  logic [REQS-1:0] borrow_next;

  pd_qos_dwrr #(
      .REQS(REQS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .elig_any   (elig_any),
      .weight     (weight),
      .gnt_cnt    (gnt_cnt),
      .restart    (restart),
      .credit     (credit),
      .credit_next(credit_next),
      .borrow_next(borrow_next)
  );

  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

  // two channels, each granting one eligible requester at most
  logic [2:0] gnt_total;

  always @* begin
    gnt_total = '0;
    for (int r = 0; r < REQS; r++) begin
      assume (gnt_cnt[r*2+:2] != 2'd3);
      if (!elig_any[r]) assume (gnt_cnt[r*2+:2] == 2'd0);
      gnt_total = gnt_total + 3'(gnt_cnt[r*2+:2]);
    end
    assume (gnt_total <= 3'd2);
  end

  // weight of the cycle before, 1 out of reset
  logic [7:0] weight_q[REQS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < REQS; r++) weight_q[r] <= 8'd1;
    end else begin
      for (int r = 0; r < REQS; r++) weight_q[r] <= weight[r*8+:8];
    end
  end

  // deficits of the specification
  logic signed [SUM_W-1:0] level   [REQS];
  logic signed [SUM_W-1:0] wt      [REQS];
  logic signed [SUM_W-1:0] floor   [REQS];
  logic signed [SUM_W-1:0] renewed [REQS];
  logic signed [SUM_W-1:0] start   [REQS];
  logic signed [SUM_W-1:0] charged [REQS];
  logic signed [SUM_W-1:0] expected[REQS];
  logic        [ REQS-1:0] held;
  logic        [ REQS-1:0] full;
  logic                    round;

  always @* begin
    for (int r = 0; r < REQS; r++) begin
      level[r] = $signed({{(SUM_W - DEF_W) {dut.deficit_q[r][DEF_W-1]}}, dut.deficit_q[r]});
      wt[r] = $signed({4'd0, weight_q[r]});
      floor[r] = -wt[r] - 1;
      held[r] = level[r] > 0;
      renewed[r] = (level[r] < 0 ? level[r] : 0) + wt[r];
    end
    round = elig_any != '0 && (elig_any & held) == '0;
    for (int r = 0; r < REQS; r++) begin
      start[r] = round ? renewed[r] : level[r];
      charged[r] = start[r] - $signed({10'd0, gnt_cnt[r*2+:2]});
      expected[r] = restart[r] ? '0 : charged[r] < floor[r] ? floor[r] : charged[r];
      full[r] = credit[r] || credit_next[r] || (round && borrow_next[r]);
    end
  end

  // expected deficits, and the floor of the cycle before
  logic signed [SUM_W-1:0] expected_q[REQS];
  logic signed [SUM_W-1:0] charged_q [REQS];
  logic        [ REQS-1:0] kept_q;
  logic signed [SUM_W-1:0] floor_q   [REQS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int r = 0; r < REQS; r++) begin
        expected_q[r] <= '0;
        charged_q[r]  <= '0;
      end
      kept_q <= '0;
    end else begin
      for (int r = 0; r < REQS; r++) begin
        expected_q[r] <= expected[r];
        charged_q[r] <= charged[r];
        kept_q[r] <= !restart[r] && gnt_cnt[r*2+:2] != 2'd0 && full[r];
      end
    end
  end

  always @(posedge clk) begin
    for (int r = 0; r < REQS; r++) floor_q[r] <= floor[r];
  end

  always @* begin
    if (rst_n) begin
      for (int r = 0; r < REQS; r++) begin
        // within the floor of the weight that set it, and at most 255
        assert (level[r] >= floor_q[r]);
        assert (level[r] <= 255);

        // class vectors from the deficit and the weight of the cycle before
        assert (credit[r] == (level[r] > 0));
        assert (credit_next[r] == (renewed[r] > 0));
        assert (borrow_next[r] == (renewed[r] + wt[r] > 0));

        // one line a grant, renewed at a round start, cut only at the floor, and zero
        // after a restart
        assert (level[r] == expected_q[r]);

        // a grant of the first two classes, or of the third at a round start, is charged
        // in full
        if (kept_q[r]) assert (level[r] == charged_q[r]);
      end
    end
  end

  // reachability: round starts, full charges, cuts at the floor and the range
  always @* begin
    if (rst_n) begin
      cover (round && !credit[0] && credit_next[0] && gnt_cnt[1:0] != 2'd0);
      cover (round && !elig_any[0] && level[0] > wt[0]);
      cover (!round && !credit[0] && credit_next[0] && gnt_cnt[1:0] == 2'd2 && charged[0] == floor[0]);
      cover (round && !credit_next[0] && borrow_next[0] && gnt_cnt[1:0] == 2'd2 && charged[0] == floor[0]);
      cover (!round && !credit_next[0] && borrow_next[0] && gnt_cnt[1:0] != 2'd0 && charged[0] < floor[0]);
      cover (!borrow_next[0] && gnt_cnt[1:0] != 2'd0 && charged[0] < floor[0]);
      cover (kept_q[REQS-1] && level[REQS-1] == floor[REQS-1] && wt[REQS-1] >= 2);
      cover (level[0] < 0 && credit_next[0] && level[0] + $signed({4'd0, weight[7:0]}) <= 0);
      cover (level[0] == 255);
      cover (level[REQS-1] < -4);
      cover (restart[0] && level[0] < 0);
    end
  end

endmodule
