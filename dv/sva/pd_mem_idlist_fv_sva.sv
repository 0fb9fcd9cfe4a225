module pd_mem_idlist_fv_sva #(
    parameter DEPTH = 256,
    parameter ID_W  = 8
) (
    input logic            clk,
    input logic            rst_n,
    input logic            alloc,
    input logic [ID_W-1:0] alloc_id,
    input logic            avail,
    input logic [  ID_W:0] taken,
    input logic            free_vld,
    input logic [ID_W-1:0] free_id
);

  // shadow of the ids in flight
  logic [DEPTH-1:0] busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      if (free_vld) busy_q[free_id] <= 1'b0;
      if (alloc) busy_q[alloc_id] <= 1'b1;
    end
  end

  // ids are taken only when offered and returned only while in flight
  a_fv_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> avail)
  else $error("pd_mem_idlist: alloc with no id offered");

  a_fv_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) free_vld |-> busy_q[free_id])
  else $error("pd_mem_idlist: free of id %0d not in flight", free_id);

  // never issued twice, and one is offered whenever any is not in flight
  a_fv_alloc_unique :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !busy_q[alloc_id])
  else $error("pd_mem_idlist: id %0d issued twice", alloc_id);

  a_fv_avail :
  assert property (@(posedge clk) disable iff (!rst_n) avail == (busy_q != '1))
  else $error("pd_mem_idlist: avail %0d with %0d in flight", avail, $countones(busy_q));

  a_fv_taken :
  assert property (@(posedge clk) disable iff (!rst_n) taken == $countones(busy_q))
  else $error("pd_mem_idlist: %0d taken with %0d in flight", taken, $countones(busy_q));

endmodule

bind pd_mem_idlist pd_mem_idlist_fv_sva #(
    .DEPTH(DEPTH),
    .ID_W (ID_W)
) u_pd_mem_idlist_fv_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .alloc   (alloc),
    .alloc_id(alloc_id),
    .avail   (avail),
    .taken   (taken),
    .free_vld(free_vld),
    .free_id (free_id)
);
