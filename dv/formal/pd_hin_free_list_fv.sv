module pd_hin_free_list_fv #(
    parameter DEPTH = 8,
    parameter IDX_W = 3,
    parameter FREES = 3
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   alloc,
    input logic [      FREES-1:0] free_vld,
    input logic [FREES*IDX_W-1:0] free_idx
);

  logic [IDX_W-1:0] alloc_idx;
  logic [  IDX_W:0] free_count;

  pd_hin_free_list #(
      .DEPTH(DEPTH),
      .IDX_W(IDX_W),
      .FREES(FREES)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc     (alloc),
      .alloc_idx (alloc_idx),
      .free_vld  (free_vld),
      .free_idx  (free_idx),
      .free_count(free_count)
  );

  // shadow of the indexes held by users
  logic [DEPTH-1:0] held_q;
  logic [DEPTH-1:0] held_d;
  logic [  IDX_W:0] held_count;

  always @* begin
    held_d = held_q;
    held_count = '0;
    for (int i = 0; i < DEPTH; i++) held_count = held_count + held_q[i];
    for (int i = 0; i < FREES; i++) begin
      if (free_vld[i]) held_d[free_idx[i*IDX_W+:IDX_W]] = 1'b0;
    end
    if (alloc) held_d[alloc_idx] = 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_q <= '0;
    else held_q <= held_d;
  end

  // users take only when the count allows and give back only what they hold, once
  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      if (alloc) assume (free_count != 0);
      for (int i = 0; i < FREES; i++) begin
        if (free_vld[i]) assume (held_q[free_idx[i*IDX_W+:IDX_W]]);
        for (int j = i + 1; j < FREES; j++) begin
          if (free_vld[i] && free_vld[j])
            assume (free_idx[i*IDX_W+:IDX_W] != free_idx[j*IDX_W+:IDX_W]);
        end
      end
    end
  end

  // an index is never handed out twice, and the count covers every index not held
  always @* begin
    if (rst_n) begin
      if (alloc) assert (!held_q[alloc_idx]);
      assert (free_count + held_count == DEPTH);
    end
  end

  // reachability: every index held, an index freed and handed out again, all frees at once
  logic [DEPTH-1:0] freed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freed_q <= '0;
    end else begin
      for (int i = 0; i < FREES; i++) begin
        if (free_vld[i]) freed_q[free_idx[i*IDX_W+:IDX_W]] <= 1'b1;
      end
    end
  end

  always @* begin
    if (rst_n) begin
      cover (free_count == 0);
      cover (alloc && freed_q[alloc_idx]);
      cover (free_vld == '1 && alloc);
    end
  end

endmodule
