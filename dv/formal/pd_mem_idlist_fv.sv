module pd_mem_idlist_fv #(
    parameter DEPTH = 8,
    parameter ID_W  = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic            alloc,
    input logic            free_vld,
    input logic [ID_W-1:0] free_id
);

  logic [ID_W-1:0] alloc_id;
  logic            avail;
  logic [  ID_W:0] taken;

  pd_mem_idlist #(
      .DEPTH(DEPTH),
      .ID_W (ID_W)
  ) dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc),
      .alloc_id(alloc_id),
      .avail   (avail),
      .taken   (taken),
      .free_vld(free_vld),
      .free_id (free_id)
  );

  // shadow of the ids in flight
  logic [DEPTH-1:0] busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (free_vld) busy_q[free_id] <= 1'b0;
      if (alloc) busy_q[alloc_id] <= 1'b1;
    end
  end

  // ids are taken only when offered and returned only while in flight
  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      if (alloc) assume (avail);
      if (free_vld) assume (busy_q[free_id]);
    end
  end

  // an id is never issued twice, one is offered whenever any is not in flight,
  // and the count names the ids in flight
  always @* begin
    if (rst_n) begin
      if (alloc) assert (!busy_q[alloc_id]);
      assert (avail == (busy_q != '1));
      assert (taken == $countones(busy_q));
    end
  end

  // reachability: every id in flight, an id returned and issued again, a return while none is free
  logic [DEPTH-1:0] returned_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) returned_q <= '0;
    else if (free_vld) returned_q[free_id] <= 1'b1;
  end

  always @* begin
    if (rst_n) begin
      cover (!avail);
      cover (alloc && returned_q[alloc_id]);
      cover (!avail && free_vld);
    end
  end

endmodule
