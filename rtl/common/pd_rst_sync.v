module pd_rst_sync (
    input  wire clk,
    input  wire rst_in_n,
    output wire rst_out_n
);

  // port-reset instances feed a synchronous control input, not an asynchronous reset
  /* verilator lint_off SYNCASYNCNET */
  reg [1:0] sync_q;
  /* verilator lint_on SYNCASYNCNET */

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_q <= 2'b00;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_out_n = sync_q[1];

endmodule
