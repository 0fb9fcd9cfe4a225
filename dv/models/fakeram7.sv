module pd_fakeram7_model #(
    parameter int    DEPTH = 64,
    parameter int    WIDTH = 21,
    parameter string NAME  = "fakeram7"
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem[DEPTH];

  initial pd_macro_census::add(NAME);

  // The output is left undefined after a write or an idle cycle, so a
  // wrapper that relies on it holding its value fails the comparison.
  always @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

  always @(posedge clk) begin
    if (ce_in && ($isunknown({we_in, addr_in}) || int'(addr_in) >= DEPTH)) begin
      $error("%m: access with unknown control or address %0h", addr_in);
    end
  end

endmodule

// one wrapper per platform macro, named and ported as in its LEF
`define PD_FAKERAM7(D, W, A) \
module fakeram7_``D``x``W ( \
    input  logic              clk, \
    input  logic              ce_in, \
    input  logic              we_in, \
    input  logic [   A-1:0] addr_in, \
    input  logic [   W-1:0] wd_in, \
    output logic [   W-1:0] rd_out \
); \
  pd_fakeram7_model #( \
      .DEPTH(D), \
      .WIDTH(W), \
      .NAME (`"fakeram7_``D``x``W`") \
  ) u_model ( \
      .clk    (clk), \
      .ce_in  (ce_in), \
      .we_in  (we_in), \
      .addr_in(addr_in), \
      .wd_in  (wd_in), \
      .rd_out (rd_out) \
  ); \
endmodule

`PD_FAKERAM7(64, 21, 6)
`PD_FAKERAM7(64, 25, 6)
`PD_FAKERAM7(64, 28, 6)
`PD_FAKERAM7(128, 64, 7)
`PD_FAKERAM7(256, 32, 8)
`PD_FAKERAM7(256, 34, 8)
`PD_FAKERAM7(64, 256, 6)
`PD_FAKERAM7(256, 256, 8)
`PD_FAKERAM7(2048, 39, 11)
