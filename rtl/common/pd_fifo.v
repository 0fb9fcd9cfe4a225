module pd_fifo #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       push,
    input  wire [          WIDTH-1:0] push_data,
    input  wire                       pop,
    output wire [          WIDTH-1:0] pop_data,
    output wire                       empty,
    output wire                       full,
    output reg  [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST = DEPTH - 1;

  reg [WIDTH-1:0] store_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;

  wire do_push = push && (!full || pop);
  wire do_pop = pop && !empty;

  // pointers and count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count    <= {$clog2(DEPTH + 1) {1'b0}};
    end else begin
      if (do_push) begin
        wr_ptr_q <= (wr_ptr_q == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (do_pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST[PTR_W-1:0]) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      count <= count + {{($clog2(DEPTH + 1) - 1) {1'b0}}, do_push} -
               {{($clog2(DEPTH + 1) - 1) {1'b0}}, do_pop};
    end
  end

  // storage
  always @(posedge clk) begin
    if (do_push) begin
      store_q[wr_ptr_q] <= push_data;
    end
  end

  assign pop_data = store_q[rd_ptr_q];
  assign empty = (count == 0);
  assign full = (count == DEPTH);

endmodule
