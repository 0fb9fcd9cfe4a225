module pd_qos_cnt #(
    parameter WIDTH = 9
) (
    clk,
    rst_n,
    inc,
    dec,
    limit,
    count,
    below
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;
  input wire inc;
  input wire [PD_CHAN_CNT_W-1:0] dec;
  input wire [WIDTH-1:0] limit;
  output reg [WIDTH-1:0] count;
  output reg below;

  wire [WIDTH-1:0] count_dec = count - {{(WIDTH - 2) {1'b0}}, dec};
  wire [WIDTH-1:0] count_next = count_dec + {{(WIDTH - 1) {1'b0}}, inc};

  // below the limit after this cycle's grant or none
  wire below_kept = count_dec < limit;
  wire below_inc = {1'b0, count_dec} + 1'b1 < {1'b0, limit};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= {WIDTH{1'b0}};
      below <= 1'b0;
    end else begin
      count <= count_next;
      below <= inc ? below_inc : below_kept;
    end
  end

endmodule
