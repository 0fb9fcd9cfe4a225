module pd_hin_free_list_fv_sva #(
    parameter DEPTH = 256,
    parameter IDX_W = 8,
    parameter FREES = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc,
    input logic [      IDX_W-1:0] alloc_idx,
    input logic [      FREES-1:0] free_vld,
    input logic [FREES*IDX_W-1:0] free_idx,
    input logic [        IDX_W:0] free_count
);

  // shadow of the indexes held by users
  logic [DEPTH-1:0] held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      for (int i = 0; i < FREES; i++) begin
        if (free_vld[i]) held_q[free_idx[i*IDX_W+:IDX_W]] <= 1'b0;
      end
      if (alloc) held_q[alloc_idx] <= 1'b1;
    end
  end

  // users take only what the count offers and give back only what they hold, once
  a_fv_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free_count != '0)
  else $error("pd_hin_free_list: alloc with nothing free");

  for (genvar i = 0; i < FREES; i++) begin : g_free
    a_fv_free_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        free_vld[i] |-> held_q[free_idx[i*IDX_W+:IDX_W]])
    else $error("pd_hin_free_list: free of index %0d not held", free_idx[i*IDX_W+:IDX_W]);

    for (genvar j = i + 1; j < FREES; j++) begin : g_pair
      a_fv_free_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          free_vld[i] && free_vld[j] |-> free_idx[i*IDX_W+:IDX_W] != free_idx[j*IDX_W+:IDX_W])
      else $error("pd_hin_free_list: index %0d freed twice", free_idx[i*IDX_W+:IDX_W]);
    end
  end

  // never handed out twice, and the count covers every index not held
  a_fv_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !held_q[alloc_idx])
  else $error("pd_hin_free_list: index %0d handed out twice", alloc_idx);

  a_fv_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + $countones(
      held_q
  ) == DEPTH)
  else $error("pd_hin_free_list: count %0d with %0d held", free_count, $countones(held_q));

endmodule

bind pd_hin_free_list pd_hin_free_list_fv_sva #(
    .DEPTH(DEPTH),
    .IDX_W(IDX_W),
    .FREES(FREES)
) u_pd_hin_free_list_fv_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .alloc     (alloc),
    .alloc_idx (alloc_idx),
    .free_vld  (free_vld),
    .free_idx  (free_idx),
    .free_count(free_count)
);
