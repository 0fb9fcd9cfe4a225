module pd_qos_bg_buf (
    clk,
    rst_n,
    arr_vld,
    arr_chan,
    arr_desc,
    pop,
    head_rdy,
    head_desc,
    backlog
);

  /* verilator lint_off UNUSEDPARAM */
  // shared tables, of which only the sizes and descriptor width are used
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter DEPTH = PD_QBUF_BG_DEPTH;

  localparam CHANS = PD_CHANS;
  localparam LDW = PD_LD_W;
  localparam IDX_W = $clog2(DEPTH);
  localparam CNT_W = IDX_W + 1;
  localparam [CNT_W-1:0] ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire arr_vld;
  input wire arr_chan;
  input wire [LDW-1:0] arr_desc;
  input wire [CHANS-1:0] pop;
  output wire [CHANS-1:0] head_rdy;
  output wire [CHANS*LDW-1:0] head_desc;
  output wire backlog;

  // free entries, lowest index first
  reg     [DEPTH-1:0] free_q;
  reg     [IDX_W-1:0] alloc_idx;
  integer             i;

  always @(*) begin
    alloc_idx = {IDX_W{1'b0}};
    for (i = DEPTH - 1; i >= 0; i = i - 1) begin
      if (free_q[i]) begin
        alloc_idx = i[IDX_W-1:0];
      end
    end
  end

  // descriptors and links in flops, read at the list heads
  reg  [  LDW-1:0] desc_q [0:DEPTH-1];
  reg  [IDX_W-1:0] link_q [0:DEPTH-1];
  reg  [CNT_W-1:0] count_q[0:CHANS-1];
  reg  [IDX_W-1:0] head_q [0:CHANS-1];
  reg  [IDX_W-1:0] tail_q [0:CHANS-1];
  wire [CHANS-1:0] append;

  always @(posedge clk) begin
    if (arr_vld) begin
      desc_q[alloc_idx] <= arr_desc;
    end
  end

  genvar c;
  generate
    for (c = 0; c < CHANS; c = c + 1) begin : g_chan
      wire empty = count_q[c] == {CNT_W{1'b0}};
      wire last = count_q[c] == ONE;

      assign append[c] = arr_vld && (arr_chan == c);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q[c] <= {CNT_W{1'b0}};
          head_q[c]  <= {IDX_W{1'b0}};
          tail_q[c]  <= {IDX_W{1'b0}};
        end else begin
          count_q[c] <= count_q[c] + {{IDX_W{1'b0}}, append[c]} - {{IDX_W{1'b0}}, pop[c]};
          if (append[c]) begin
            tail_q[c] <= alloc_idx;
          end
          if (pop[c] && !last) begin
            head_q[c] <= link_q[head_q[c]];
          end else if (append[c] && (empty || pop[c])) begin
            head_q[c] <= alloc_idx;
          end
        end
      end

      assign head_rdy[c] = !empty;
      assign head_desc[c*LDW+:LDW] = desc_q[head_q[c]];
    end
  endgenerate

  // links are written when a successor is appended
  always @(posedge clk) begin
    if (append[0] && head_rdy[0]) begin
      link_q[tail_q[0]] <= alloc_idx;
    end
    if (append[1] && head_rdy[1]) begin
      link_q[tail_q[1]] <= alloc_idx;
    end
  end

  // entries return to the free set when granted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {DEPTH{1'b1}};
    end else begin
      free_q <= (free_q & ~({{(DEPTH - 1) {1'b0}}, arr_vld} << alloc_idx))
              | ({{(DEPTH - 1) {1'b0}}, pop[0]} << head_q[0])
              | ({{(DEPTH - 1) {1'b0}}, pop[1]} << head_q[1]);
    end
  end

  assign backlog = head_rdy != {CHANS{1'b0}};

endmodule
