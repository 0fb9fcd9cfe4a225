module pd_mem_idlist #(
    parameter DEPTH  = 256,
    parameter ID_W   = 8,
    parameter ADDR_W = ID_W
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire            alloc,
    output wire [ID_W-1:0] alloc_id,
    output wire            avail,
    output wire [  ID_W:0] taken,
    input  wire            free_vld,
    input  wire [ID_W-1:0] free_id
);

  localparam CNT_W = ID_W + 1;
  localparam [CNT_W-1:0] ALL = DEPTH;

  // ids never handed out since reset come from a counter, so the list needs no fill sweep
  reg  [CNT_W-1:0] fresh_q;
  wire             fresh_left = (fresh_q != ALL);

  wire [ ID_W-1:0] list_head;
  wire             list_empty;
  wire             list_full;
  wire [ ADDR_W:0] list_count;
  reg  [CNT_W-1:0] list_held;

  pd_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(ID_W)
  ) u_list (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (free_vld),
      .push_data(free_id),
      .pop      (alloc && !fresh_left),
      .pop_data (list_head),
      .empty    (list_empty),
      .full     (list_full),
      .count    (list_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= {CNT_W{1'b0}};
    end else if (alloc && fresh_left) begin
      fresh_q <= fresh_q + 1'b1;
    end
  end

  // the list holds at most DEPTH ids
  always @(*) begin
    list_held           = {CNT_W{1'b0}};
    list_held[ADDR_W:0] = list_count;
  end

  assign alloc_id = fresh_left ? fresh_q[ID_W-1:0] : list_head;
  assign avail = fresh_left || !list_empty;
  assign taken = fresh_q - list_held;

  /* verilator lint_off UNUSEDSIGNAL */
  // full is watched by the bound checker only
  wire unused_list = list_full;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
