module pd_dec_div3 #(
    parameter DIGITS = 8
) (
    rem_in,
    dividend,
    quotient,
    rem_out
);

  `include "pd_params.vh"

  input wire [PD_MOD3_W-1:0] rem_in;
  input wire [2*DIGITS-1:0] dividend;
  output wire [2*DIGITS-1:0] quotient;
  output wire [PD_MOD3_W-1:0] rem_out;

  // remainder chain, most significant digit first
  wire [2*DIGITS+1:0] rem_chain;

  assign rem_chain[2*DIGITS+:2] = rem_in;

  genvar i;
  generate
    for (i = 0; i < DIGITS; i = i + 1) begin : g_digit
      wire [3:0] partial = {rem_chain[2*i+2+:2], dividend[2*i+:2]};
      reg  [1:0] digit;
      reg  [1:0] rem;

      // radix-4 digit of partial / 3, partial never above 11
      always @(*) begin
        case (partial)
          4'd0, 4'd1, 4'd2: digit = 2'd0;
          4'd3, 4'd4, 4'd5: digit = 2'd1;
          4'd6, 4'd7, 4'd8: digit = 2'd2;
          default: digit = 2'd3;
        endcase
      end

      always @(*) begin
        case (partial)
          4'd1, 4'd4, 4'd7, 4'd10: rem = 2'd1;
          4'd2, 4'd5, 4'd8, 4'd11: rem = 2'd2;
          default: rem = 2'd0;
        endcase
      end

      assign quotient[2*i+:2]  = digit;
      assign rem_chain[2*i+:2] = rem;
    end
  endgenerate

  assign rem_out = rem_chain[1:0];

endmodule
