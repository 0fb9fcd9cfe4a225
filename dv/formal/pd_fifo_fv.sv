module pd_fifo_fv #(
    parameter DEPTH = 3,
    parameter WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,
    input logic             pick
);

  localparam CNT_W = $clog2(DEPTH + 1);

  logic [WIDTH-1:0] pop_data;
  logic             empty;
  logic             full;
  logic [CNT_W-1:0] count;

  pd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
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

  // a push into a full queue is refused unless a pop makes room
  wire  do_push = push && (!full || pop);
  wire  do_pop = pop && !empty;

  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

  // one entry, picked at random, is followed to the head
  logic             tracking_q;
  logic [WIDTH-1:0] tracked_q;
  logic [CNT_W-1:0] ahead_q;
  logic [CNT_W-1:0] model_count_q;

  wire              at_head = tracking_q && (ahead_q == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking_q    <= 1'b0;
      ahead_q       <= '0;
      model_count_q <= '0;
    end else begin
      model_count_q <= model_count_q + CNT_W'(do_push) - CNT_W'(do_pop);
      if (!tracking_q && do_push && pick) begin
        tracking_q <= 1'b1;
        ahead_q    <= model_count_q - CNT_W'(do_pop);
      end else if (at_head && do_pop) begin
        tracking_q <= 1'b0;
      end else if (tracking_q && do_pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!tracking_q && do_push && pick) begin
      tracked_q <= push_data;
    end
  end

  // order and contents
  always @* begin
    if (rst_n) begin
      assert (count == model_count_q);
      assert (empty == (model_count_q == 0));
      assert (full == (model_count_q == DEPTH));
      if (at_head) assert (!empty && pop_data == tracked_q);
    end
  end

  // reachability: a full queue drained, the followed entry popped, push and pop when full
  logic was_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) was_full_q <= 1'b0;
    else if (full) was_full_q <= 1'b1;
  end

  always @* begin
    if (rst_n) begin
      cover (was_full_q && empty);
      cover (at_head && do_pop && model_count_q == DEPTH);
      cover (full && do_push && do_pop);
    end
  end

endmodule
