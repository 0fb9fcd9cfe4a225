module pd_qos_dwrr_fv_sva #(
    parameter REQS = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic [  REQS-1:0] elig_any,
    input logic [REQS*8-1:0] weight,
    input logic [REQS*2-1:0] gnt_cnt,
    input logic [  REQS-1:0] restart,
    input logic [  REQS-1:0] credit,
    input logic [  REQS-1:0] credit_next,
    input logic [  REQS-1:0] borrow_next,
    input logic [       9:0] deficit    [REQS]
);

  localparam SUM_W = 12;

  // deficits of the specification
  logic [REQS-1:0] held;
  wire             round = elig_any != '0 && (elig_any & held) == '0;
  int              gnt_total;

  always_comb begin
    gnt_total = 0;
    for (int r = 0; r < REQS; r++) gnt_total += int'(gnt_cnt[r*2+:2]);
  end

  // two channels, each granting one eligible requester at most
  a_fv_grants :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_total <= 2)
  else $error("pd_qos_dwrr: %0d grants in one cycle", gnt_total);

  for (genvar r = 0; r < REQS; r++) begin : g_req
    // weight of the cycle before, 1 out of reset
    logic [7:0] weight_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) weight_q <= 8'd1;
      else weight_q <= weight[r*8+:8];
    end

    wire signed [SUM_W-1:0] level = $signed({{(SUM_W - 10) {deficit[r][9]}}, deficit[r]});
    wire signed [SUM_W-1:0] wt = $signed({4'd0, weight_q});
    wire signed [SUM_W-1:0] floor = -wt - 1;
    wire signed [SUM_W-1:0] renewed = (level < 0 ? level : SUM_W'(0)) + wt;
    wire signed [SUM_W-1:0] start = round ? renewed : level;
    wire signed [SUM_W-1:0] charged = start - $signed({10'd0, gnt_cnt[r*2+:2]});
    wire signed [SUM_W-1:0] expected = restart[r] ? '0 : charged < floor ? floor : charged;
    wire full = credit[r] || credit_next[r] || (round && borrow_next[r]);

    assign held[r] = level > 0;

    // expected deficit, full charge and floor of the cycle before
    logic signed [SUM_W-1:0] expected_q;
    logic signed [SUM_W-1:0] charged_q;
    logic signed [SUM_W-1:0] floor_q;
    logic                    kept_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expected_q <= '0;
        charged_q <= '0;
        floor_q <= '0;
        kept_q <= 1'b0;
      end else begin
        expected_q <= expected;
        charged_q <= charged;
        floor_q <= floor;
        kept_q <= gnt_cnt[r*2+:2] != 2'd0 && !restart[r] && full;
      end
    end

    a_fv_grant_elig :
    assert property (@(posedge clk) disable iff (!rst_n)
        gnt_cnt[r*2+:2] != 2'd0 |-> elig_any[r] && gnt_cnt[r*2+:2] != 2'd3)
    else
      $error(
          "pd_qos_dwrr: requester %0d granted %0d lines, eligible %b",
          r,
          gnt_cnt[r*2+:2],
          elig_any[r]
      );

    // within the floor of the weight that set it, and at most 255
    a_fv_floor :
    assert property (@(posedge clk) disable iff (!rst_n) level >= floor_q)
    else $error("pd_qos_dwrr: requester %0d deficit %0d below the floor", r, level);

    a_fv_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n) level <= 255)
    else $error("pd_qos_dwrr: requester %0d deficit %0d above 255", r, level);

    // class vectors from the deficit and the weight of the cycle before
    a_fv_credit :
    assert property (@(posedge clk) disable iff (!rst_n) credit[r] == (level > 0))
    else $error("pd_qos_dwrr: requester %0d credit %b, deficit %0d", r, credit[r], level);

    a_fv_credit_next :
    assert property (@(posedge clk) disable iff (!rst_n) credit_next[r] == (renewed > 0))
    else $error("pd_qos_dwrr: requester %0d credit_next %b, renewed %0d", r, credit_next[r], renewed);

    a_fv_borrow_next :
    assert property (@(posedge clk) disable iff (!rst_n) borrow_next[r] == (renewed + wt > 0))
    else
      $error(
          "pd_qos_dwrr: requester %0d borrow_next %b, renewed %0d, weight %0d",
          r,
          borrow_next[r],
          renewed,
          wt
      );

    // one line a grant, renewed at a round start, cut only at the floor, and zero
    // after a restart
    a_fv_next :
    assert property (@(posedge clk) disable iff (!rst_n) level == expected_q)
    else $error("pd_qos_dwrr: requester %0d deficit %0d, %0d expected", r, level, expected_q);

    // a grant of the first two classes, or of the third at a round start, is charged in full
    a_fv_charge :
    assert property (@(posedge clk) disable iff (!rst_n) kept_q |-> level == charged_q)
    else $error("pd_qos_dwrr: requester %0d deficit %0d, charged to %0d", r, level, charged_q);
  end

endmodule

bind pd_qos_dwrr pd_qos_dwrr_fv_sva #(
    .REQS(REQS)
) u_pd_qos_dwrr_fv_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .elig_any   (elig_any),
    .weight     (weight),
    .gnt_cnt    (gnt_cnt),
    .restart    (restart),
    .credit     (credit),
    .credit_next(credit_next),
    .borrow_next(borrow_next),
    .deficit    (deficit_q)
);
