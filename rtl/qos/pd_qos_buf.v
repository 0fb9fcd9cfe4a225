module pd_qos_buf (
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
  // shared tables, of which only the buffer size and descriptor width are used
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter DEPTH = PD_QBUF_DEPTH;

  input wire clk;
  input wire rst_n;
  input wire arr_vld;
  input wire arr_chan;
  input wire [PD_LD_W-1:0] arr_desc;
  input wire [PD_CHANS-1:0] pop;
  output wire [PD_CHANS-1:0] head_rdy;
  output wire [PD_CHANS*PD_LD_W-1:0] head_desc;
  output wire backlog;

  localparam IDX_W = $clog2(DEPTH);
  localparam CNT_W = IDX_W + 1;
  localparam SLOTS = 4;
  localparam SLOT_W = 2;
  localparam OCC_W = 3;
  localparam [OCC_W-1:0] OCC_FULL = SLOTS;

  // groups of eight, or two groups in a buffer of fewer than 16 entries
  localparam GROUP = (DEPTH < 16) ? DEPTH / 2 : 8;
  localparam GROUPS = DEPTH / GROUP;
  localparam GROUP_W = $clog2(GROUPS);
  localparam BIT_W = $clog2(GROUP);

  // free entries and allocation, lowest free index first
  reg     [  DEPTH-1:0] free_q;
  reg     [ GROUPS-1:0] group_any;
  reg     [GROUP_W-1:0] group_sel;
  reg     [  GROUP-1:0] group_bits;
  reg     [  BIT_W-1:0] bit_sel;
  wire    [  IDX_W-1:0] alloc_idx = {group_sel, bit_sel};
  integer               i;

  always @(*) begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_any[i] = |free_q[i*GROUP+:GROUP];
    end
    group_sel = {GROUP_W{1'b0}};
    for (i = GROUPS - 1; i >= 0; i = i - 1) begin
      if (group_any[i]) begin
        group_sel = i[GROUP_W-1:0];
      end
    end
    group_bits = free_q[group_sel*GROUP+:GROUP];
    bit_sel = {BIT_W{1'b0}};
    for (i = GROUP - 1; i >= 0; i = i - 1) begin
      if (group_bits[i]) begin
        bit_sel = i[BIT_W-1:0];
      end
    end
  end

  // links between entries not yet fetched
  reg  [  IDX_W-1:0] link_q       [  0:DEPTH-1];

  // per-channel list and prefetch state
  reg  [  CNT_W-1:0] ucnt_q       [        0:1];
  reg  [  IDX_W-1:0] uhead_q      [        0:1];
  reg  [  IDX_W-1:0] utail_q      [        0:1];
  reg  [  OCC_W-1:0] occ_q        [        0:1];
  reg  [ SLOT_W-1:0] wr_q         [        0:1];
  reg  [ SLOT_W-1:0] rd_q         [        0:1];
  reg  [  SLOTS-1:0] fill_q       [        0:1];
  reg  [PD_LD_W-1:0] slot_q       [0:2*SLOTS-1];
  reg  [        1:0] fetch1_vld_q;
  reg  [ SLOT_W-1:0] fetch1_slot_q[        0:1];
  reg  [        1:0] fetch2_vld_q;
  reg  [ SLOT_W-1:0] fetch2_slot_q[        0:1];

  wire [        1:0] room;
  wire [        1:0] fetch;
  wire [        1:0] bypass;
  wire [        1:0] append;
  wire [        1:0] reserve;
  wire [PD_LD_W-1:0] ram_rdata    [        0:1];

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_chan
      wire to_chan = arr_vld && (arr_chan == c);

      assign room[c] = occ_q[c] != OCC_FULL;
      assign fetch[c] = room[c] && (ucnt_q[c] != {CNT_W{1'b0}});
      assign bypass[c] = to_chan && (ucnt_q[c] == {CNT_W{1'b0}}) && room[c];
      assign append[c] = to_chan && !bypass[c];
      assign reserve[c] = fetch[c] || bypass[c];

      // descriptor copy read only by this channel
      pd_ram_1r1w #(
          .DEPTH(DEPTH),
          .WIDTH(PD_LD_W)
      ) u_ram (
          .clk  (clk),
          .we   (append[c]),
          .waddr(alloc_idx),
          .wdata(arr_desc),
          .re   (fetch[c]),
          .raddr(uhead_q[c]),
          .rdata(ram_rdata[c])
      );

      // unfetched part of the list
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ucnt_q[c]  <= {CNT_W{1'b0}};
          uhead_q[c] <= {IDX_W{1'b0}};
          utail_q[c] <= {IDX_W{1'b0}};
        end else begin
          ucnt_q[c] <= ucnt_q[c] + {{IDX_W{1'b0}}, append[c]} - {{IDX_W{1'b0}}, fetch[c]};
          if (append[c]) begin
            utail_q[c] <= alloc_idx;
          end
          if (fetch[c]) begin
            if (ucnt_q[c] != {{IDX_W{1'b0}}, 1'b1}) begin
              uhead_q[c] <= link_q[uhead_q[c]];
            end else if (append[c]) begin
              uhead_q[c] <= alloc_idx;
            end
          end else if (append[c] && (ucnt_q[c] == {CNT_W{1'b0}})) begin
            uhead_q[c] <= alloc_idx;
          end
        end
      end

      // prefetch slots in list order
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          occ_q[c]         <= {OCC_W{1'b0}};
          wr_q[c]          <= {SLOT_W{1'b0}};
          rd_q[c]          <= {SLOT_W{1'b0}};
          fill_q[c]        <= {SLOTS{1'b0}};
          fetch1_vld_q[c]  <= 1'b0;
          fetch2_vld_q[c]  <= 1'b0;
          fetch1_slot_q[c] <= {SLOT_W{1'b0}};
          fetch2_slot_q[c] <= {SLOT_W{1'b0}};
        end else begin
          occ_q[c] <= occ_q[c] + {{(OCC_W - 1) {1'b0}}, reserve[c]} -
                      {{(OCC_W - 1) {1'b0}}, pop[c]};
          if (reserve[c]) begin
            wr_q[c] <= wr_q[c] + 1'b1;
          end
          if (pop[c]) begin
            rd_q[c] <= rd_q[c] + 1'b1;
          end
          fetch1_vld_q[c] <= fetch[c];
          fetch1_slot_q[c] <= wr_q[c];
          fetch2_vld_q[c] <= fetch1_vld_q[c];
          fetch2_slot_q[c] <= fetch1_slot_q[c];
          fill_q[c] <= (fill_q[c] & ~({{(SLOTS - 1) {1'b0}}, pop[c]} << rd_q[c]))
                     | ({{(SLOTS - 1) {1'b0}}, bypass[c]} << wr_q[c])
                     | ({{(SLOTS - 1) {1'b0}}, fetch2_vld_q[c]} << fetch2_slot_q[c]);
        end
      end

      always @(posedge clk) begin
        if (bypass[c]) begin
          slot_q[c*SLOTS+wr_q[c]] <= arr_desc;
        end
        if (fetch2_vld_q[c]) begin
          slot_q[c*SLOTS+fetch2_slot_q[c]] <= ram_rdata[c];
        end
      end

      assign head_rdy[c] = fill_q[c][rd_q[c]];
      assign head_desc[c*PD_LD_W+:PD_LD_W] = slot_q[c*SLOTS+rd_q[c]];
    end
  endgenerate

  // links are written when a successor is appended
  always @(posedge clk) begin
    if (append[0] && (ucnt_q[0] != {CNT_W{1'b0}})) begin
      link_q[utail_q[0]] <= alloc_idx;
    end
    if (append[1] && (ucnt_q[1] != {CNT_W{1'b0}})) begin
      link_q[utail_q[1]] <= alloc_idx;
    end
  end

  // entries return to the free set when fetched
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= {DEPTH{1'b1}};
    end else begin
      free_q <= (free_q & ~({{(DEPTH - 1) {1'b0}}, |append} << alloc_idx))
              | ({{(DEPTH - 1) {1'b0}}, fetch[0]} << uhead_q[0])
              | ({{(DEPTH - 1) {1'b0}}, fetch[1]} << uhead_q[1]);
    end
  end

  assign backlog = (ucnt_q[0] != {CNT_W{1'b0}}) || (ucnt_q[1] != {CNT_W{1'b0}}) ||
                   (occ_q[0] != {OCC_W{1'b0}}) || (occ_q[1] != {OCC_W{1'b0}});

endmodule
