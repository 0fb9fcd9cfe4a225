module pd_rsp_rbuf (
    clk,
    rst_n,
    wr_vld,
    wr_rdid,
    wr_host,
    wr_idx,
    wr_data,
    wr_poison,
    ready,
    sel_vld,
    sel_host,
    sel_drop,
    out_vld,
    out_host,
    out_idx,
    out_rdid,
    out_drop,
    out_data,
    out_poison
);

  // shared sizes, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // read data in, written at the read id
  input wire wr_vld;
  input wire [PD_AXI_ID_W-1:0] wr_rdid;
  input wire [PD_HOST_W-1:0] wr_host;
  input wire [PD_TRK_W-1:0] wr_idx;
  input wire [PD_DATA_W-1:0] wr_data;
  input wire wr_poison;

  // per-host ready lists and the select
  output wire [PD_HOSTS-1:0] ready;
  input wire sel_vld;
  input wire [PD_HOST_W-1:0] sel_host;
  input wire sel_drop;

  // entry read out, two cycles after the select
  output reg out_vld;
  output reg [PD_HOST_W-1:0] out_host;
  output reg [PD_TRK_W-1:0] out_idx;
  output reg [PD_AXI_ID_W-1:0] out_rdid;
  output reg out_drop;
  output wire [PD_DATA_W-1:0] out_data;
  output reg out_poison;

  localparam H = PD_HOSTS;
  localparam ID_W = PD_AXI_ID_W;
  localparam ADDR_W = PD_RD_ID_ADDR_W;
  // a list entry: tracker index, poison and read id
  localparam ENTRY_W = PD_TRK_W + 1 + ID_W;
  localparam FRONT_CNT_W = 2;
  localparam [FRONT_CNT_W-1:0] FRONT_ONE = 1;
  localparam [FRONT_CNT_W-1:0] FRONT_FULL = 2;
  localparam SUBS = 2;
  // a sublist holds at most half of the read ids
  localparam SUB_CNT_W = ADDR_W;

  // Each host's list is a front of up to two entries in flops, which the select
  // reads, followed by entries linked through the link RAM. Those are split into
  // two sublists taken in turn, because a link read takes two cycles and one list
  // could refill the front only every other cycle. The front gets one entry a
  // cycle from the sublists, so a host can be sent every cycle.

  // front per host
  reg  [   FRONT_CNT_W-1:0] front_cnt_q  [     0:H-1];
  reg  [       ENTRY_W-1:0] front0_q     [     0:H-1];
  reg  [       ENTRY_W-1:0] front1_q     [     0:H-1];

  // sublists per host: first entry, last entry, length
  reg  [       ENTRY_W-1:0] sub_head_q   [0:H*SUBS-1];
  reg  [        ADDR_W-1:0] sub_tail_q   [0:H*SUBS-1];
  reg  [     SUB_CNT_W-1:0] sub_cnt_q    [0:H*SUBS-1];
  reg  [             H-1:0] wr_sub_q;
  reg  [             H-1:0] mv_sub_q;

  // link reads in flight
  reg                       link_s1_vld;
  reg  [     PD_HOST_W-1:0] link_s1_host;
  reg                       link_s1_sub;
  reg                       link_s2_vld;
  reg  [     PD_HOST_W-1:0] link_s2_host;
  reg                       link_s2_sub;
  wire [       ENTRY_W-1:0] link_rdata;

  // list state seen this cycle
  wire [             H-1:0] behind;
  wire [             H-1:0] front_room;
  wire [        H*SUBS-1:0] link_back;
  wire [H*SUBS*ENTRY_W-1:0] sub_head;

  genvar h;
  genvar j;

  generate
    for (h = 0; h < H; h = h + 1) begin : g_state
      assign behind[h] = (sub_cnt_q[h*SUBS] != {SUB_CNT_W{1'b0}}) ||
          (sub_cnt_q[h*SUBS+1] != {SUB_CNT_W{1'b0}});
      assign front_room[h] = (front_cnt_q[h] != FRONT_FULL);
      assign ready[h] = (front_cnt_q[h] != {FRONT_CNT_W{1'b0}});

      for (j = 0; j < SUBS; j = j + 1) begin : g_sub
        // a link read returning now gives the sublist head
        assign link_back[h*SUBS+j] = link_s2_vld && (link_s2_host == h) && (link_s2_sub == j);
        assign sub_head[(h*SUBS+j)*ENTRY_W+:ENTRY_W] = link_back[h*SUBS+j] ? link_rdata :
            sub_head_q[h*SUBS+j];
      end
    end
  endgenerate

  // write goes to the front when nothing is behind it
  wire [ENTRY_W-1:0] wr_entry = {wr_idx, wr_poison, wr_rdid};
  wire wr_front = wr_vld && front_room[wr_host] && !behind[wr_host];
  wire wr_behind = wr_vld && !wr_front;
  wire wr_sub = wr_sub_q[wr_host];

  // move from a sublist into the front
  // Only the host popped last cycle can lack a front entry while it has entries
  // behind, so the lowest one is taken.
  wire [H-1:0] mv_need = front_room & behind;
  reg mv_vld;
  reg [PD_HOST_W-1:0] mv_host;
  integer k;

  always @(*) begin
    mv_vld  = 1'b0;
    mv_host = {PD_HOST_W{1'b0}};
    for (k = H - 1; k >= 0; k = k - 1) begin
      if (mv_need[k]) begin
        mv_vld  = 1'b1;
        mv_host = k[PD_HOST_W-1:0];
      end
    end
  end

  wire mv_sub = mv_sub_q[mv_host];
  wire [PD_HOST_W:0] mv_slot = {mv_host, mv_sub};
  wire [ENTRY_W-1:0] mv_entry = sub_head[mv_slot*ENTRY_W+:ENTRY_W];
  wire [ADDR_W-1:0] mv_addr = mv_entry[ADDR_W-1:0];
  wire mv_more = (sub_cnt_q[mv_slot] > {{(SUB_CNT_W - 1) {1'b0}}, 1'b1});
  wire link_re = mv_vld && mv_more;

  // front update
  generate
    for (h = 0; h < H; h = h + 1) begin : g_front
      wire pop = sel_vld && (sel_host == h);
      wire push_wr = wr_front && (wr_host == h);
      wire push_mv = mv_vld && (mv_host == h);
      wire push = push_wr || push_mv;
      wire [ENTRY_W-1:0] push_entry = push_wr ? wr_entry : mv_entry;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          front_cnt_q[h] <= {FRONT_CNT_W{1'b0}};
        end else begin
          front_cnt_q[h] <= front_cnt_q[h] + {{(FRONT_CNT_W - 1) {1'b0}}, push} -
              {{(FRONT_CNT_W - 1) {1'b0}}, pop};
        end
      end

      always @(posedge clk) begin
        if (pop) begin
          front0_q[h] <= (push && (front_cnt_q[h] == FRONT_ONE)) ? push_entry : front1_q[h];
        end else if (push && (front_cnt_q[h] == {FRONT_CNT_W{1'b0}})) begin
          front0_q[h] <= push_entry;
        end
        if (push && (front_cnt_q[h] == (pop ? FRONT_FULL : FRONT_ONE))) begin
          front1_q[h] <= push_entry;
        end
      end
    end
  endgenerate

  // sublist update
  generate
    for (h = 0; h < H; h = h + 1) begin : g_list
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_sub_q[h] <= 1'b0;
          mv_sub_q[h] <= 1'b0;
        end else begin
          if (wr_behind && (wr_host == h)) begin
            wr_sub_q[h] <= !wr_sub_q[h];
          end
          if (mv_vld && (mv_host == h)) begin
            mv_sub_q[h] <= !mv_sub_q[h];
          end
        end
      end

      for (j = 0; j < SUBS; j = j + 1) begin : g_sub
        localparam S = h * SUBS + j;
        wire append = wr_behind && (wr_host == h) && (wr_sub == j);
        wire take = mv_vld && (mv_host == h) && (mv_sub == j);
        wire last = (sub_cnt_q[S] == {{(SUB_CNT_W - 1) {1'b0}}, 1'b1});
        wire empty_now = (sub_cnt_q[S] == {SUB_CNT_W{1'b0}}) || (take && last);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            sub_cnt_q[S] <= {SUB_CNT_W{1'b0}};
          end else begin
            sub_cnt_q[S] <= sub_cnt_q[S] + {{(SUB_CNT_W - 1) {1'b0}}, append} -
                {{(SUB_CNT_W - 1) {1'b0}}, take};
          end
        end

        always @(posedge clk) begin
          if (append && empty_now) begin
            sub_head_q[S] <= wr_entry;
          end else if (link_back[S]) begin
            sub_head_q[S] <= link_rdata;
          end
          if (append) begin
            sub_tail_q[S] <= wr_rdid[ADDR_W-1:0];
          end
        end
      end
    end
  endgenerate

  // links
  // An entry's link holds the next entry of its sublist. It is written when
  // that entry arrives, and read only once that entry is counted, a cycle or
  // more later.
  wire [PD_HOST_W:0] wr_slot = {wr_host, wr_sub};
  wire link_we = wr_behind && (sub_cnt_q[wr_slot] != {SUB_CNT_W{1'b0}});

  pd_ram_1r1w #(
      .DEPTH(PD_RD_IDS),
      .WIDTH(ENTRY_W)
  ) u_link (
      .clk  (clk),
      .we   (link_we),
      .waddr(sub_tail_q[wr_slot]),
      .wdata(wr_entry),
      .re   (link_re),
      .raddr(mv_addr),
      .rdata(link_rdata)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_s1_vld <= 1'b0;
      link_s2_vld <= 1'b0;
    end else begin
      link_s1_vld <= link_re;
      link_s2_vld <= link_s1_vld;
    end
  end

  always @(posedge clk) begin
    link_s1_host <= mv_host;
    link_s1_sub  <= mv_sub;
    link_s2_host <= link_s1_host;
    link_s2_sub  <= link_s1_sub;
  end

  // return buffer
  wire [ENTRY_W-1:0] sel_entry = front0_q[sel_host];
  wire [ ADDR_W-1:0] sel_addr = sel_entry[ADDR_W-1:0];

  pd_ram_1r1w #(
      .DEPTH(PD_RD_IDS),
      .WIDTH(PD_DATA_W)
  ) u_buf (
      .clk  (clk),
      .we   (wr_vld),
      .waddr(wr_rdid[ADDR_W-1:0]),
      .wdata(wr_data),
      .re   (sel_vld),
      .raddr(sel_addr),
      .rdata(out_data)
  );

  // follow the ram read
  reg                 vld_s2;
  reg [PD_HOST_W-1:0] host_s2;
  reg [  ENTRY_W-1:0] entry_s2;
  reg                 drop_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2  <= 1'b0;
      out_vld <= 1'b0;
    end else begin
      vld_s2  <= sel_vld;
      out_vld <= vld_s2;
    end
  end

  always @(posedge clk) begin
    host_s2 <= sel_host;
    entry_s2 <= sel_entry;
    drop_s2 <= sel_drop;
    out_host <= host_s2;
    {out_idx, out_poison, out_rdid} <= entry_s2;
    out_drop <= drop_s2;
  end

endmodule
