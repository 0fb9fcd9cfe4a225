module pd_hin_free_list #(
    parameter DEPTH  = 256,
    parameter IDX_W  = 8,
    parameter ADDR_W = IDX_W,
    parameter FREES  = 2
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   alloc,
    output wire [      IDX_W-1:0] alloc_idx,
    input  wire [      FREES-1:0] free_vld,
    input  wire [FREES*IDX_W-1:0] free_idx,
    output reg  [        IDX_W:0] free_count
);

  localparam CNT_W = IDX_W + 1;
  localparam [CNT_W-1:0] ALL = DEPTH;
  localparam [CNT_W-1:0] ONE = 1;

  reg  [IDX_W-1:0] next_q                                       [0:DEPTH-1];
  reg  [IDX_W-1:0] head_q;
  reg  [IDX_W-1:0] tail_q;
  reg  [CNT_W-1:0] list_count_q;

  // indexes never handed out since reset come from a counter, so the list needs no fill sweep
  reg  [CNT_W-1:0] fresh_q;

  wire             list_empty = (list_count_q == {CNT_W{1'b0}});
  wire             pop = alloc && !list_empty;
  wire             take_fresh = alloc && list_empty;

  assign alloc_idx = list_empty ? fresh_q[IDX_W-1:0] : head_q;

  // chain the released indexes behind the tail in port order
  reg     [      IDX_W-1:0] head_d;
  reg     [      IDX_W-1:0] tail_d;
  reg     [      IDX_W-1:0] link_prev;
  reg                       link_open;
  reg     [      FREES-1:0] link_we;
  reg     [FREES*IDX_W-1:0] link_addr;
  reg     [      CNT_W-1:0] added;
  integer                   i;
  integer                   j;

  always @(*) begin
    head_d    = pop ? next_q[head_q[ADDR_W-1:0]] : head_q;
    tail_d    = tail_q;
    link_prev = tail_q;
    link_open = !list_empty && !(pop && (list_count_q == ONE));
    link_we   = {FREES{1'b0}};
    link_addr = {FREES * IDX_W{1'b0}};
    added     = {CNT_W{1'b0}};
    for (i = 0; i < FREES; i = i + 1) begin
      if (free_vld[i]) begin
        if (link_open) begin
          link_we[i] = 1'b1;
          link_addr[i*IDX_W+:IDX_W] = link_prev;
        end else begin
          head_d = free_idx[i*IDX_W+:IDX_W];
        end
        link_prev = free_idx[i*IDX_W+:IDX_W];
        tail_d    = free_idx[i*IDX_W+:IDX_W];
        link_open = 1'b1;
        added     = added + 1'b1;
      end
    end
  end

  // next pointers
  always @(posedge clk) begin
    for (j = 0; j < FREES; j = j + 1) begin
      if (link_we[j]) begin
        next_q[link_addr[j*IDX_W+:ADDR_W]] <= free_idx[j*IDX_W+:IDX_W];
      end
    end
  end

  // list state and counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q       <= {IDX_W{1'b0}};
      tail_q       <= {IDX_W{1'b0}};
      list_count_q <= {CNT_W{1'b0}};
      fresh_q      <= {CNT_W{1'b0}};
      free_count   <= ALL;
    end else begin
      head_q       <= head_d;
      tail_q       <= tail_d;
      list_count_q <= list_count_q - {{(CNT_W - 1) {1'b0}}, pop} + added;
      fresh_q      <= fresh_q + {{(CNT_W - 1) {1'b0}}, take_fresh};
      free_count   <= free_count - {{(CNT_W - 1) {1'b0}}, alloc} + added;
    end
  end

  // a list shorter than its index range never holds an index past DEPTH, so the upper bits of a
  // link address are zero
  generate
    if (ADDR_W < IDX_W) begin : g_short
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_link_upper = |link_addr;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
