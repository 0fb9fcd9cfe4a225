module pd_fifo_fv_sva #(
    parameter DEPTH = 4,
    parameter WIDTH = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push,
    input logic [          WIDTH-1:0] push_data,
    input logic                       pop,
    input logic [          WIDTH-1:0] pop_data,
    input logic                       empty,
    input logic                       full,
    input logic [$clog2(DEPTH+1)-1:0] count
);

  localparam CNT_W = $clog2(DEPTH + 1);

  wire              do_push = push && (!full || pop);
  wire              do_pop = pop && !empty;

  // the next accepted entry is followed to the head, one at a time
  logic             tracking_q;
  logic [WIDTH-1:0] tracked_q;
  logic [CNT_W-1:0] ahead_q;
  logic [CNT_W-1:0] model_count_q;

  wire              at_head = tracking_q && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      ahead_q       <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CNT_W'(do_push) - CNT_W'(do_pop);
      if (!tracking_q && do_push) begin
        tracking_q <= 1'b1;
        ahead_q    <= model_count_q - CNT_W'(do_pop);
      end else if (at_head && do_pop) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && do_pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!tracking_q && do_push) tracked_q <= push_data;
  end

  // order and contents
  a_fv_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      count == model_count_q && empty == (model_count_q == '0) &&
      full == (32'(model_count_q) == DEPTH))
  else $error("pd_fifo: count %0d, expected %0d", count, model_count_q);

  a_fv_order :
  assert property (@(posedge clk) disable iff (!rst_n) at_head |-> !empty && pop_data == tracked_q)
  else $error("pd_fifo: head is not the oldest entry");

endmodule

bind pd_fifo pd_fifo_fv_sva #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_pd_fifo_fv_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .push     (push),
    .push_data(push_data),
    .pop      (pop),
    .pop_data (pop_data),
    .empty    (empty),
    .full     (full),
    .count    (count)
);
