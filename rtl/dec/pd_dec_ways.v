module pd_dec_ways (
    ways_code,
    is3,
    k,
    low_mask
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, only some of them used here
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire [PD_WAYS_CODE_W-1:0] ways_code;
  output reg is3;
  output reg [PD_WAYS_K_W-1:0] k;
  output reg [PD_WAYS_LO_W-1:0] low_mask;

  // ways = 2^k, or 3 * 2^k when is3
  always @(*) begin
    case (ways_code)
      PD_WAYS_2: {is3, k} = {1'b0, 2'd1};
      PD_WAYS_4: {is3, k} = {1'b0, 2'd2};
      PD_WAYS_8: {is3, k} = {1'b0, 2'd3};
      PD_WAYS_3: {is3, k} = {1'b1, 2'd0};
      PD_WAYS_6: {is3, k} = {1'b1, 2'd1};
      PD_WAYS_12: {is3, k} = {1'b1, 2'd2};
      default: {is3, k} = {1'b0, 2'd0};
    endcase
  end

  always @(*) begin
    case (k)
      2'd1: low_mask = 3'b001;
      2'd2: low_mask = 3'b011;
      2'd3: low_mask = 3'b111;
      default: low_mask = 3'b000;
    endcase
  end

endmodule
