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
    input logic [  REQS-1:0] borrow,
    input logic [       9:0] deficit [REQS]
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
    wire signed [SUM_W-1:0] level = $signed({{(SUM_W - 10) {deficit[r][9]}}, deficit[r]});
    wire signed [SUM_W-1:0] wt = $signed({4'd0, weight[r*8+:8]});
    wire signed [SUM_W-1:0] floor = -wt - 1;
    wire signed [SUM_W-1:0] start = !round ? level : held[r] ? wt : level + wt;
    wire signed [SUM_W-1:0] charged = start - $signed({10'd0, gnt_cnt[r*2+:2]});
    wire signed [SUM_W-1:0] expected = restart[r] ? '0 : charged < floor ? floor : charged;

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
        kept_q <= gnt_cnt[r*2+:2] != 2'd0 && !restart[r] && (credit[r] || borrow[r]);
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

    // credit and borrowing as the grants see them, of the new round at its start. A
    // credit holder may show either borrow value, because it is granted for its credit.
    a_fv_credit :
    assert property (@(posedge clk) disable iff (!rst_n) credit[r] == (start > 0))
    else $error("pd_qos_dwrr: requester %0d credit %b, deficit %0d", r, credit[r], start);

    a_fv_borrow :
    assert property (@(posedge clk) disable iff (!rst_n)
        (credit[r] || borrow[r]) == (start + wt > 0))
    else $error("pd_qos_dwrr: requester %0d borrow %b, deficit %0d", r, borrow[r], start);

    // one line a grant, cut only at the floor, and zero after a restart
    a_fv_next :
    assert property (@(posedge clk) disable iff (!rst_n) level == expected_q)
    else $error("pd_qos_dwrr: requester %0d deficit %0d, %0d expected", r, level, expected_q);

    // a grant with credit or borrowing is charged in full
    a_fv_charge :
    assert property (@(posedge clk) disable iff (!rst_n) kept_q |-> level == charged_q)
    else $error("pd_qos_dwrr: requester %0d deficit %0d, charged to %0d", r, level, charged_q);
  end

endmodule

bind pd_qos_dwrr pd_qos_dwrr_fv_sva #(
    .REQS(REQS)
) u_pd_qos_dwrr_fv_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .elig_any(elig_any),
    .weight  (weight),
    .gnt_cnt (gnt_cnt),
    .restart (restart),
    .credit  (credit),
    .borrow  (borrow),
    .deficit (deficit_q)
);
