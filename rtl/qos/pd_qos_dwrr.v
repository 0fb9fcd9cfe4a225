module pd_qos_dwrr #(
    parameter REQS = 5
) (
    clk,
    rst_n,
    elig_any,
    weight,
    gnt_cnt,
    restart,
    credit,
    credit_next,
    borrow_next
);

  `include "pd_params.vh"

  localparam WEIGHT_W = PD_QOS_WEIGHT_W;
  localparam CNT_W = PD_CHAN_CNT_W;

  input wire clk;
  input wire rst_n;
  input wire [REQS-1:0] elig_any;
  input wire [REQS*WEIGHT_W-1:0] weight;
  input wire [REQS*CNT_W-1:0] gnt_cnt;
  input wire [REQS-1:0] restart;
  output wire [REQS-1:0] credit;
  output wire [REQS-1:0] credit_next;
  output wire [REQS-1:0] borrow_next;

  localparam DEF_W = 10;
  localparam [DEF_W-1:0] ONE = 1;

  reg [DEF_W-1:0] deficit_q [0:REQS-1];
  reg [DEF_W-1:0] quantum_q [0:REQS-1];
  reg [DEF_W-1:0] one_less_q[0:REQS-1];
  reg [DEF_W-1:0] two_less_q[0:REQS-1];

  // deficit less count grants, held at the floor
  function [DEF_W-1:0] charge;
    input [DEF_W-1:0] base;
    input [CNT_W-1:0] count;
    input [DEF_W-1:0] floor;
    reg [DEF_W-1:0] less;
    begin
      less   = base - {{(DEF_W - CNT_W) {1'b0}}, count};
      charge = $signed(less) < $signed(floor) ? floor : less;
    end
  endfunction

  // a new round starts when no eligible requester holds credit
  wire round = (elig_any != {REQS{1'b0}}) && ((elig_any & credit) == {REQS{1'b0}});

  genvar r;
  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_req
      wire [DEF_W-1:0] deficit = deficit_q[r];
      wire [DEF_W-1:0] quantum = quantum_q[r];
      wire [DEF_W-1:0] floor = ~quantum;
      wire [DEF_W-1:0] weight_in = {{(DEF_W - WEIGHT_W) {1'b0}}, weight[r*WEIGHT_W+:WEIGHT_W]};

      // The weight and the terms of the class tests are registered, because the
      // weight arrives late from the register write path and the tests sit in
      // front of the lane arbiters.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          quantum_q[r]  <= ONE;
          one_less_q[r] <= {DEF_W{1'b0}};
          two_less_q[r] <= ONE;
        end else begin
          quantum_q[r]  <= weight_in;
          one_less_q[r] <= weight_in - ONE;
          two_less_q[r] <= {weight_in[DEF_W-2:0], 1'b0} - ONE;
        end
      end

      // deficit after a round start
      wire [DEF_W-1:0] debt = deficit[DEF_W-1] ? deficit : {DEF_W{1'b0}};
      wire [DEF_W-1:0] renewed = debt + quantum;

      // A sum is above zero when the sum less one is not negative, so each class
      // test is one adder and a sign bit behind the deficit.
      wire [DEF_W-1:0] next_test = debt + one_less_q[r];
      wire [DEF_W-1:0] ahead_test = debt + two_less_q[r];

      assign credit[r] = !deficit[DEF_W-1] && (deficit != {DEF_W{1'b0}});
      assign credit_next[r] = !next_test[DEF_W-1];
      assign borrow_next[r] = !ahead_test[DEF_W-1];

      // The next deficit is precomputed for both bases and every grant count, so round
      // and the grant count only select it. The floor stops a debt at one round and a
      // line, so every grant to a requester that could borrow is charged in full.
      wire [DEF_W-1:0] stay_none = charge(deficit, 2'd0, floor);
      wire [DEF_W-1:0] stay_one = charge(deficit, 2'd1, floor);
      wire [DEF_W-1:0] stay_two = charge(deficit, 2'd2, floor);
      wire [DEF_W-1:0] round_none = charge(renewed, 2'd0, floor);
      wire [DEF_W-1:0] round_one = charge(renewed, 2'd1, floor);
      wire [DEF_W-1:0] round_two = charge(renewed, 2'd2, floor);

      wire [DEF_W-1:0] after_none = round ? round_none : stay_none;
      wire [DEF_W-1:0] after_one = round ? round_one : stay_one;
      wire [DEF_W-1:0] after_two = round ? round_two : stay_two;
      wire [CNT_W-1:0] cnt = gnt_cnt[r*CNT_W+:CNT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit_q[r] <= {DEF_W{1'b0}};
        end else if (restart[r]) begin
          deficit_q[r] <= {DEF_W{1'b0}};
        end else begin
          deficit_q[r] <= cnt[1] ? after_two : cnt[0] ? after_one : after_none;
        end
      end
    end
  endgenerate

endmodule
