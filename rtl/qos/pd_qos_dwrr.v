module pd_qos_dwrr #(
    parameter REQS = 5
) (
    clk,
    rst_n,
    elig_any,
    weight,
    gnt_cnt,
    restart,
    credit
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire [REQS-1:0] elig_any;
  input wire [REQS*PD_QOS_WEIGHT_W-1:0] weight;
  input wire [REQS*PD_CHAN_CNT_W-1:0] gnt_cnt;
  input wire [REQS-1:0] restart;
  output wire [REQS-1:0] credit;

  localparam DEF_W = 10;
  localparam [DEF_W-1:0] DEF_FLOOR = -10'sd4;

  reg [DEF_W-1:0] deficit_q[0:REQS-1];

  // a new round starts when no eligible requester holds credit
  wire round = (elig_any != {REQS{1'b0}}) && ((elig_any & credit) == {REQS{1'b0}});

  genvar r;
  generate
    for (r = 0; r < REQS; r = r + 1) begin : g_req
      wire [DEF_W-1:0] debt = deficit_q[r][DEF_W-1] ? deficit_q[r] : {DEF_W{1'b0}};
      wire [DEF_W-1:0] base = round ? debt + {2'b00, weight[r*8+:8]} : deficit_q[r];
      wire [DEF_W-1:0] less_one = base - 1'b1;
      wire [DEF_W-1:0] less_two = base - {{(DEF_W - 2) {1'b0}}, 2'd2};
      wire [      1:0] cnt = gnt_cnt[r*2+:2];
      wire [DEF_W-1:0] taken = cnt[1] ? less_two : cnt[0] ? less_one : base;

      // the floor bounds the debt of a requester served alone
      wire             floored = $signed(taken) < $signed(DEF_FLOOR);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          deficit_q[r] <= {DEF_W{1'b0}};
        end else if (restart[r]) begin
          deficit_q[r] <= {DEF_W{1'b0}};
        end else begin
          deficit_q[r] <= floored ? DEF_FLOOR : taken;
        end
      end

      assign credit[r] = !deficit_q[r][DEF_W-1] && (deficit_q[r] != {DEF_W{1'b0}});
    end
  endgenerate

endmodule
