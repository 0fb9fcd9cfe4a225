module pd_mem_wpath (
    clk,
    rst_n,
    wr_pend,
    wr_push,
    wr_push_id,
    wr_push_cline,
    wr_push_slot,
    wr_push_zero,
    wr_push_wb,
    wr_stop,
    mem_wd_rd_vld,
    mem_wd_rd_slot,
    wds_wd_rd_gnt,
    wds_wd_rd_dvld,
    wds_wd_rd_data,
    wds_wd_rd_mask,
    mem_wb_rd_vld,
    mem_wb_rd_slot,
    bg_wb_rd_data,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awcache,
    axi_awprot,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    mem_slot_free_vld,
    mem_slot_free
);

  // shared sizes, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // writes from the issue stage
  input wire wr_pend;
  input wire wr_push;
  input wire [PD_AXI_ID_W-1:0] wr_push_id;
  input wire [PD_CLINE_W-1:0] wr_push_cline;
  input wire [PD_WSLOT_W-1:0] wr_push_slot;
  input wire wr_push_zero;
  input wire wr_push_wb;
  output wire wr_stop;

  // write-data store read
  output wire mem_wd_rd_vld;
  output wire [PD_WSLOT_W-1:0] mem_wd_rd_slot;
  input wire wds_wd_rd_gnt;
  input wire wds_wd_rd_dvld;
  input wire [PD_DATA_W-1:0] wds_wd_rd_data;
  input wire [PD_MASK_W-1:0] wds_wd_rd_mask;

  // scrub write-back data in pd_bg, always granted
  output wire mem_wb_rd_vld;
  output wire [PD_SCRUB_SLOT_W-1:0] mem_wb_rd_slot;
  input wire [PD_DATA_W-1:0] bg_wb_rd_data;

  // axi write address and data
  output wire axi_awvalid;
  input wire axi_awready;
  output wire [PD_AXI_ID_W-1:0] axi_awid;
  output wire [PD_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [PD_AXI_LEN_W-1:0] axi_awlen;
  output wire [PD_AXI_SIZE_W-1:0] axi_awsize;
  output wire [PD_AXI_BURST_W-1:0] axi_awburst;
  output wire [PD_AXI_CACHE_W-1:0] axi_awcache;
  output wire [PD_AXI_PROT_W-1:0] axi_awprot;
  output wire axi_wvalid;
  input wire axi_wready;
  output wire [PD_DATA_W-1:0] axi_wdata;
  output wire [PD_MASK_W-1:0] axi_wstrb;
  output wire axi_wlast;

  // store slot release
  output reg mem_slot_free_vld;
  output reg [PD_WSLOT_W-1:0] mem_slot_free;

  localparam WQ_DEPTH = 8;
  localparam WQ_CNT_W = 4;
  localparam WBUF_DEPTH = 4;
  localparam WBUF_CNT_W = 3;
  localparam ADDR_PAD_W = PD_AXI_ADDR_W - PD_CLINE_W - PD_LINE_OFF_W;
  // write queue entry: write-back flag, zero flag, slot, line, id
  localparam WQ_ID_LSB = 0;
  localparam WQ_CLINE_LSB = WQ_ID_LSB + PD_AXI_ID_W;
  localparam WQ_SLOT_LSB = WQ_CLINE_LSB + PD_CLINE_W;
  localparam WQ_ZERO = WQ_SLOT_LSB + PD_WSLOT_W;
  localparam WQ_WB = WQ_ZERO + 1;
  localparam WQ_W = WQ_WB + 1;

  // write buffer entry: write queue fields, then mask and data
  localparam WB_MASK_LSB = WQ_W;
  localparam WB_DATA_LSB = WB_MASK_LSB + PD_MASK_W;
  localparam WB_W = WB_DATA_LSB + PD_DATA_W;

  localparam [WBUF_CNT_W-1:0] WBUF_ALL = WBUF_DEPTH;
  localparam [WQ_CNT_W-1:0] WQ_STOP_LEVEL = WQ_DEPTH - PD_STOP_SLACK;

  // write queue
  wire [    WQ_W-1:0] wq_head;
  wire                wq_empty;
  wire                wq_full;
  wire [WQ_CNT_W-1:0] wq_count;
  wire                wq_pop;

  pd_fifo #(
      .DEPTH(WQ_DEPTH),
      .WIDTH(WQ_W)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (wr_push),
      .push_data({wr_push_wb, wr_push_zero, wr_push_slot, wr_push_cline, wr_push_id}),
      .pop      (wq_pop),
      .pop_data (wq_head),
      .empty    (wq_empty),
      .full     (wq_full),
      .count    (wq_count)
  );

  reg stop_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= (wq_count + {{(WQ_CNT_W - 1) {1'b0}}, wr_push} +
                 {{(WQ_CNT_W - 1) {1'b0}}, wr_pend}) >= WQ_STOP_LEVEL;
    end
  end
  assign wr_stop = stop_q;

  // prefetch from the store
  // a buffer place is reserved at the store read, so returning data always has room
  reg  [WBUF_CNT_W-1:0] reserved_q;
  wire                  wbuf_room = (reserved_q != WBUF_ALL);
  wire                  head_zero = wq_head[WQ_ZERO];
  wire                  head_wb = wq_head[WQ_WB];
  wire                  wbuf_pop;

  assign mem_wd_rd_vld = !wq_empty && !head_zero && !head_wb && wbuf_room;
  assign mem_wd_rd_slot = wq_head[WQ_SLOT_LSB+:PD_WSLOT_W];
  assign mem_wb_rd_vld = !wq_empty && head_wb && wbuf_room;
  assign mem_wb_rd_slot = wq_head[WQ_SLOT_LSB+:PD_SCRUB_SLOT_W];
  assign wq_pop = !wq_empty && wbuf_room && (head_zero || head_wb || wds_wd_rd_gnt);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= {WBUF_CNT_W{1'b0}};
    end else begin
      reserved_q <= reserved_q + {{(WBUF_CNT_W - 1) {1'b0}}, wq_pop} -
                    {{(WBUF_CNT_W - 1) {1'b0}}, wbuf_pop};
    end
  end

  // store read latency
  reg            fetch_vld_s1;
  reg            fetch_vld_s2;
  reg [WQ_W-1:0] fetch_info_s1;
  reg [WQ_W-1:0] fetch_info_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_vld_s1 <= 1'b0;
      fetch_vld_s2 <= 1'b0;
    end else begin
      fetch_vld_s1 <= wq_pop;
      fetch_vld_s2 <= fetch_vld_s1;
    end
  end

  always @(posedge clk) begin
    fetch_info_s1 <= wq_head;
    fetch_info_s2 <= fetch_info_s1;
  end

  // sanitize writes carry zeros and write-backs the pd_bg line, both with every strobe set
  wire                  fetch_zero = fetch_info_s2[WQ_ZERO];
  wire                  fetch_wb = fetch_info_s2[WQ_WB];
  wire                  fetch_full = fetch_zero || fetch_wb;
  wire [ PD_DATA_W-1:0] fetch_line = fetch_wb ? bg_wb_rd_data : wds_wd_rd_data;
  wire [ PD_DATA_W-1:0] fill_data = fetch_zero ? {PD_DATA_W{1'b0}} : fetch_line;
  wire [ PD_MASK_W-1:0] fill_mask = fetch_full ? {PD_MASK_W{1'b1}} : wds_wd_rd_mask;

  // write buffer
  wire [      WB_W-1:0] wbuf_head;
  wire                  wbuf_empty;
  wire                  wbuf_full;
  wire [WBUF_CNT_W-1:0] wbuf_count;

  pd_fifo #(
      .DEPTH(WBUF_DEPTH),
      .WIDTH(WB_W)
  ) u_wbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (fetch_vld_s2),
      .push_data({fill_data, fill_mask, fetch_info_s2}),
      .pop      (wbuf_pop),
      .pop_data (wbuf_head),
      .empty    (wbuf_empty),
      .full     (wbuf_full),
      .count    (wbuf_count)
  );

  // aw and w of the head entry
  reg  aw_sent_q;
  reg  w_sent_q;
  wire aw_hs = axi_awvalid && axi_awready;
  wire w_hs = axi_wvalid && axi_wready;
  wire aw_done = aw_sent_q || aw_hs;
  wire w_done = w_sent_q || w_hs;

  assign wbuf_pop = !wbuf_empty && aw_done && w_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else if (wbuf_pop) begin
      aw_sent_q <= 1'b0;
      w_sent_q  <= 1'b0;
    end else begin
      aw_sent_q <= aw_done;
      w_sent_q  <= w_done;
    end
  end

  assign axi_awvalid = !wbuf_empty && !aw_sent_q;
  assign axi_awid = wbuf_head[WQ_ID_LSB+:PD_AXI_ID_W];
  assign axi_awaddr = {
    {ADDR_PAD_W{1'b0}}, wbuf_head[WQ_CLINE_LSB+:PD_CLINE_W], {PD_LINE_OFF_W{1'b0}}
  };
  assign axi_awlen = 8'd0;
  assign axi_awsize = 3'd6;
  assign axi_awburst = 2'b01;
  assign axi_awcache = 4'b0011;
  assign axi_awprot = 3'b000;

  assign axi_wvalid = !wbuf_empty && !w_sent_q;
  assign axi_wdata = wbuf_head[WB_DATA_LSB+:PD_DATA_W];
  assign axi_wstrb = wbuf_head[WB_MASK_LSB+:PD_MASK_W];
  assign axi_wlast = 1'b1;

  // slot release after the w beat
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_slot_free_vld <= 1'b0;
    end else begin
      mem_slot_free_vld <= w_hs && !wbuf_head[WQ_ZERO] && !wbuf_head[WQ_WB];
    end
  end

  always @(posedge clk) begin
    mem_slot_free <= wbuf_head[WQ_SLOT_LSB+:PD_WSLOT_W];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // full flags and the buffer count are watched by the bound checker only
  wire unused_flags = wq_full ^ wbuf_full ^ (^wbuf_count) ^ wds_wd_rd_dvld;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
