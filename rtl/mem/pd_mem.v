module pd_mem #(
    // channel number, read by the bound checker only
    /* verilator lint_off UNUSEDPARAM */
    parameter CHAN = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    sf_iss_vld,
    sf_iss_desc,
    sf_iss_hidx,
    mem_stop,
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
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arcache,
    axi_arprot,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
    mem_wd_rd_vld,
    mem_wd_rd_slot,
    wds_wd_rd_gnt,
    wds_wd_rd_dvld,
    wds_wd_rd_data,
    wds_wd_rd_mask,
    mem_wb_rd_vld,
    mem_wb_rd_slot,
    bg_wb_rd_data,
    mem_r_vld,
    mem_r_rdid,
    mem_r_rid,
    mem_r_hidx,
    mem_r_epoch,
    mem_r_line,
    mem_r_data,
    mem_r_poison,
    mem_r_corr,
    mem_r_drop,
    mem_r_drop_id,
    mem_r_drop_last,
    mem_b_vld,
    mem_b_rid,
    mem_b_hidx,
    mem_b_epoch,
    mem_b_line,
    mem_b_err,
    mem_b_drop,
    mem_slot_free_vld,
    mem_slot_free,
    rsp_rdid_free_vld,
    rsp_rdid_free
);

  // shared sizes and encodings, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // issue from the snoop filter
  input wire sf_iss_vld;
  input wire [PD_LD_W-1:0] sf_iss_desc;
  input wire [PD_HAZ_W-1:0] sf_iss_hidx;
  output wire mem_stop;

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

  // axi write response
  input wire axi_bvalid;
  output wire axi_bready;
  input wire [PD_AXI_ID_W-1:0] axi_bid;
  input wire [PD_AXI_RESP_W-1:0] axi_bresp;

  // axi read address
  output wire axi_arvalid;
  input wire axi_arready;
  output wire [PD_AXI_ID_W-1:0] axi_arid;
  output wire [PD_AXI_ADDR_W-1:0] axi_araddr;
  output wire [PD_AXI_LEN_W-1:0] axi_arlen;
  output wire [PD_AXI_SIZE_W-1:0] axi_arsize;
  output wire [PD_AXI_BURST_W-1:0] axi_arburst;
  output wire [PD_AXI_CACHE_W-1:0] axi_arcache;
  output wire [PD_AXI_PROT_W-1:0] axi_arprot;

  // axi read data
  input wire axi_rvalid;
  output wire axi_rready;
  input wire [PD_AXI_ID_W-1:0] axi_rid;
  input wire [PD_DATA_W-1:0] axi_rdata;
  input wire [PD_AXI_RESP_W-1:0] axi_rresp;
  input wire axi_rlast;
  input wire [PD_AXI_USER_W-1:0] axi_ruser;

  // write-data store read
  output wire mem_wd_rd_vld;
  output wire [PD_WSLOT_W-1:0] mem_wd_rd_slot;
  input wire wds_wd_rd_gnt;
  input wire wds_wd_rd_dvld;
  input wire [PD_DATA_W-1:0] wds_wd_rd_data;
  input wire [PD_MASK_W-1:0] wds_wd_rd_mask;

  // scrub write-back data in pd_bg
  output wire mem_wb_rd_vld;
  output wire [PD_SCRUB_SLOT_W-1:0] mem_wb_rd_slot;
  input wire [PD_DATA_W-1:0] bg_wb_rd_data;

  // read return
  output wire mem_r_vld;
  output wire [PD_AXI_ID_W-1:0] mem_r_rdid;
  output wire [PD_RID_W-1:0] mem_r_rid;
  output wire [PD_HAZ_W-1:0] mem_r_hidx;
  output wire mem_r_epoch;
  output wire [PD_CLINE_W-1:0] mem_r_line;
  output wire [PD_DATA_W-1:0] mem_r_data;
  output wire mem_r_poison;
  output wire mem_r_corr;

  // read beats dropped, beside the read return
  output wire mem_r_drop;
  output wire mem_r_drop_id;
  output wire mem_r_drop_last;

  // write return
  output wire mem_b_vld;
  output wire [PD_RID_W-1:0] mem_b_rid;
  output wire [PD_HAZ_W-1:0] mem_b_hidx;
  output wire mem_b_epoch;
  output wire [PD_CLINE_W-1:0] mem_b_line;
  output wire mem_b_err;

  // write responses dropped, beside the write return
  output wire mem_b_drop;

  // store slot release
  output wire mem_slot_free_vld;
  output wire [PD_WSLOT_W-1:0] mem_slot_free;

  // read id release from pd_rsp
  input wire rsp_rdid_free_vld;
  input wire [PD_AXI_ID_W-1:0] rsp_rdid_free;

  localparam AR_DEPTH = 16;
  localparam AR_CNT_W = 5;
  localparam ADDR_PAD_W = PD_AXI_ADDR_W - PD_CLINE_W - PD_LINE_OFF_W;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [AR_CNT_W-1:0] AR_STOP_LEVEL = AR_DEPTH - PD_STOP_SLACK;

  // id table entry: channel line, epoch, hazard entry, request id
  localparam TBL_RID_LSB = 0;
  localparam TBL_HIDX_LSB = TBL_RID_LSB + PD_RID_W;
  localparam TBL_EPOCH = TBL_HIDX_LSB + PD_HAZ_W;
  localparam TBL_LINE_LSB = TBL_EPOCH + 1;
  localparam TBL_W = TBL_LINE_LSB + PD_CLINE_W;

  // ar queue entry
  localparam AQ_ID_LSB = 0;
  localparam AQ_CLINE_LSB = AQ_ID_LSB + PD_AXI_ID_W;
  localparam AQ_W = AQ_CLINE_LSB + PD_CLINE_W;

  // issue decode
  wire [2:0] iss_op = sf_iss_desc[PD_LD_OP_LSB+:3];
  wire [PD_CLINE_W-1:0] iss_cline = sf_iss_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire [TBL_W-1:0] iss_entry = {
    iss_cline, sf_iss_desc[PD_LD_EPOCH], sf_iss_hidx, sf_iss_desc[PD_LD_RID_LSB+:PD_RID_W]
  };
  wire iss_is_rd = (iss_op == PD_LOP_RD) || (iss_op == PD_LOP_SCRUB_RD);
  wire iss_is_wb = (iss_op == PD_LOP_SCRUB_WB);
  wire rd_issue = sf_iss_vld && iss_is_rd;
  wire wr_take = sf_iss_vld && !iss_is_rd;

  // write issue register
  // writes take one extra cycle here to keep the lane's issue register off
  // the write id allocation, and the write queue stop counts that cycle
  reg wr_issue_q;
  reg [TBL_W-1:0] wr_entry_q;
  reg [PD_CLINE_W-1:0] wr_cline_q;
  reg [PD_WSLOT_W-1:0] wr_slot_q;
  reg wr_zero_q;
  reg wr_wb_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_issue_q <= 1'b0;
    end else begin
      wr_issue_q <= wr_take;
    end
  end

  always @(posedge clk) begin
    if (wr_take) begin
      wr_entry_q <= iss_entry;
      wr_cline_q <= iss_cline;
      wr_zero_q  <= (iss_op == PD_LOP_SAN_WR);
      wr_wb_q    <= iss_is_wb;
      // a write-back holds no store slot, so the field carries its pd_bg buffer slot
      if (iss_is_wb) begin
        wr_slot_q <= {
          {(PD_WSLOT_W - PD_SCRUB_SLOT_W) {1'b0}}, sf_iss_desc[PD_LD_IDX_LSB+:PD_SCRUB_SLOT_W]
        };
      end else begin
        wr_slot_q <= sf_iss_desc[PD_LD_SLOT_LSB+:PD_WSLOT_W];
      end
    end
  end

  // id free lists
  wire [PD_AXI_ID_W-1:0] rd_id;
  wire rd_id_avail;
  wire [PD_AXI_ID_W:0] rd_ids_taken;
  wire [PD_AXI_ID_W-1:0] wr_id;
  wire wr_id_avail;
  wire [PD_AXI_ID_W:0] wr_ids_taken;
  reg b_vld_s1;
  reg [PD_AXI_ID_W-1:0] b_id_s1;
  wire b_take_s1;

  pd_mem_idlist #(
      .DEPTH (PD_RD_IDS),
      .ID_W  (PD_AXI_ID_W),
      .ADDR_W(PD_RD_ID_ADDR_W)
  ) u_rd_ids (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (rd_issue),
      .alloc_id(rd_id),
      .avail   (rd_id_avail),
      .taken   (rd_ids_taken),
      .free_vld(rsp_rdid_free_vld),
      .free_id (rsp_rdid_free)
  );

  pd_mem_idlist #(
      .DEPTH (PD_WR_IDS),
      .ID_W  (PD_AXI_ID_W),
      .ADDR_W(PD_WR_ID_ADDR_W)
  ) u_wr_ids (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (wr_issue_q),
      .alloc_id(wr_id),
      .avail   (wr_id_avail),
      .taken   (wr_ids_taken),
      .free_vld(b_take_s1),
      .free_id (b_id_s1)
  );

  // id tables
  // An id is written at issue and read once its r or b has arrived, which is
  // always a later cycle. A b beat that was not asked for may read the entry
  // being written, and is dropped, so the value read does not matter.
  wire [      TBL_W-1:0] r_entry;
  reg                    r_vld_s1;
  reg  [PD_AXI_ID_W-1:0] r_id_s1;
  wire                   r_take_s1;
  wire [      TBL_W-1:0] b_entry;

  pd_ram_1r1w #(
      .DEPTH(PD_RD_IDS),
      .WIDTH(TBL_W)
  ) u_rd_table (
      .clk  (clk),
      .we   (rd_issue),
      .waddr(rd_id[PD_RD_ID_ADDR_W-1:0]),
      .wdata(iss_entry),
      .re   (r_take_s1),
      .raddr(r_id_s1[PD_RD_ID_ADDR_W-1:0]),
      .rdata(r_entry)
  );

  pd_ram_1r1w #(
      .DEPTH(PD_WR_IDS),
      .WIDTH(TBL_W)
  ) u_wr_table (
      .clk  (clk),
      .we   (wr_issue_q),
      .waddr(wr_id[PD_WR_ID_ADDR_W-1:0]),
      .wdata(wr_entry_q),
      .re   (axi_bvalid),
      .raddr(axi_bid[PD_WR_ID_ADDR_W-1:0]),
      .rdata(b_entry)
  );

  // ar queue
  wire [    AQ_W-1:0] ar_head;
  wire                ar_empty;
  wire                ar_full;
  wire [AR_CNT_W-1:0] ar_count;
  wire                ar_pop = axi_arvalid && axi_arready;

  pd_fifo #(
      .DEPTH(AR_DEPTH),
      .WIDTH(AQ_W)
  ) u_arq (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (rd_issue),
      .push_data({iss_cline, rd_id}),
      .pop      (ar_pop),
      .pop_data (ar_head),
      .empty    (ar_empty),
      .full     (ar_full),
      .count    (ar_count)
  );

  assign axi_arvalid = !ar_empty;
  assign axi_arid = ar_head[AQ_ID_LSB+:PD_AXI_ID_W];
  assign axi_araddr = {
    {ADDR_PAD_W{1'b0}}, ar_head[AQ_CLINE_LSB+:PD_CLINE_W], {PD_LINE_OFF_W{1'b0}}
  };
  assign axi_arlen = 8'd0;
  assign axi_arsize = 3'd6;
  assign axi_arburst = 2'b01;
  assign axi_arcache = 4'b0011;
  assign axi_arprot = 3'b000;

  // write path
  wire wr_stop;

  pd_mem_wpath u_wpath (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_pend          (wr_take),
      .wr_push          (wr_issue_q),
      .wr_push_id       (wr_id),
      .wr_push_cline    (wr_cline_q),
      .wr_push_slot     (wr_slot_q),
      .wr_push_zero     (wr_zero_q),
      .wr_push_wb       (wr_wb_q),
      .wr_stop          (wr_stop),
      .mem_wd_rd_vld    (mem_wd_rd_vld),
      .mem_wd_rd_slot   (mem_wd_rd_slot),
      .wds_wd_rd_gnt    (wds_wd_rd_gnt),
      .wds_wd_rd_dvld   (wds_wd_rd_dvld),
      .wds_wd_rd_data   (wds_wd_rd_data),
      .wds_wd_rd_mask   (wds_wd_rd_mask),
      .mem_wb_rd_vld    (mem_wb_rd_vld),
      .mem_wb_rd_slot   (mem_wb_rd_slot),
      .bg_wb_rd_data    (bg_wb_rd_data),
      .axi_awvalid      (axi_awvalid),
      .axi_awready      (axi_awready),
      .axi_awid         (axi_awid),
      .axi_awaddr       (axi_awaddr),
      .axi_awlen        (axi_awlen),
      .axi_awsize       (axi_awsize),
      .axi_awburst      (axi_awburst),
      .axi_awcache      (axi_awcache),
      .axi_awprot       (axi_awprot),
      .axi_wvalid       (axi_wvalid),
      .axi_wready       (axi_wready),
      .axi_wdata        (axi_wdata),
      .axi_wstrb        (axi_wstrb),
      .axi_wlast        (axi_wlast),
      .mem_slot_free_vld(mem_slot_free_vld),
      .mem_slot_free    (mem_slot_free)
  );

  // issue stop
  reg ar_stop_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_stop_q <= 1'b0;
    end else begin
      ar_stop_q <= (ar_count + {{(AR_CNT_W - 1) {1'b0}}, rd_issue}) >= AR_STOP_LEVEL;
    end
  end

  // id stop
  // Raised when the last id is taken, with no slack, because the lane never
  // issues while mem_stop is high. A write held in the issue register counts
  // as taken. Host traffic stays within the ids through the caps, but a scrub
  // write-back takes a write id outside every cap.
  localparam [PD_AXI_ID_W:0] RD_ID_LIMIT = PD_RD_IDS;
  localparam [PD_AXI_ID_W:0] RD_ID_LAST = PD_RD_IDS - 1;
  localparam [PD_AXI_ID_W:0] WR_ID_LIMIT = PD_WR_IDS;
  localparam [PD_AXI_ID_W:0] WR_ID_LAST = PD_WR_IDS - 1;
  wire [PD_AXI_ID_W:0] wr_ids_held = wr_ids_taken + {{PD_AXI_ID_W{1'b0}}, wr_issue_q};
  reg id_stop_q;

  // the issue comes late from the lane, so it only gates the last compare
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_stop_q <= 1'b0;
    end else begin
      id_stop_q <= (rd_ids_taken >= RD_ID_LIMIT) || ((rd_ids_taken == RD_ID_LAST) && rd_issue) ||
          (wr_ids_held >= WR_ID_LIMIT) || ((wr_ids_held == WR_ID_LAST) && wr_take);
    end
  end

  assign mem_stop = ar_stop_q || wr_stop || id_stop_q;

  // ids outstanding at the port
  // A handshake is applied a cycle late, as a response is, so a beat in the
  // first stage meets the ids outstanding in the cycle it was taken.
  localparam [PD_AXI_ID_W-1:0] RD_ID_MAX = RD_ID_LAST[PD_AXI_ID_W-1:0];
  localparam [PD_AXI_ID_W-1:0] WR_ID_MAX = WR_ID_LAST[PD_AXI_ID_W-1:0];
  reg [  PD_RD_IDS-1:0] rd_out_q;
  reg [  PD_WR_IDS-1:0] wr_out_q;
  reg                   ar_hs_s1;
  reg [PD_AXI_ID_W-1:0] ar_id_s1;
  reg                   aw_hs_s1;
  reg [PD_AXI_ID_W-1:0] aw_id_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hs_s1 <= 1'b0;
      aw_hs_s1 <= 1'b0;
    end else begin
      ar_hs_s1 <= ar_pop;
      aw_hs_s1 <= axi_awvalid && axi_awready;
    end
  end

  always @(posedge clk) begin
    ar_id_s1 <= axi_arid;
    aw_id_s1 <= axi_awid;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_out_q <= {PD_RD_IDS{1'b0}};
      wr_out_q <= {PD_WR_IDS{1'b0}};
    end else begin
      if (r_take_s1) begin
        rd_out_q[r_id_s1[PD_RD_ID_ADDR_W-1:0]] <= 1'b0;
      end
      if (ar_hs_s1) begin
        rd_out_q[ar_id_s1[PD_RD_ID_ADDR_W-1:0]] <= 1'b1;
      end
      if (b_take_s1) begin
        wr_out_q[b_id_s1[PD_WR_ID_ADDR_W-1:0]] <= 1'b0;
      end
      if (aw_hs_s1) begin
        wr_out_q[aw_id_s1[PD_WR_ID_ADDR_W-1:0]] <= 1'b1;
      end
    end
  end

  // r input register, then wait for the table
  reg [  PD_DATA_W-1:0] r_data_s1;
  reg                   r_poison_s1;
  reg                   r_corr_s1;
  reg                   r_last_s1;
  reg                   r_vld_s2;
  reg [PD_AXI_ID_W-1:0] r_id_s2;
  reg [  PD_DATA_W-1:0] r_data_s2;
  reg                   r_poison_s2;
  reg                   r_corr_s2;
  reg                   r_vld_s3;
  reg [PD_AXI_ID_W-1:0] r_id_s3;
  reg [  PD_DATA_W-1:0] r_data_s3;
  reg                   r_poison_s3;
  reg                   r_corr_s3;

  // R and B are refused during reset and taken from the first cycle after it
  reg                   resp_ready_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_ready_q <= 1'b0;
    end else begin
      resp_ready_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_vld_s1 <= 1'b0;
      r_vld_s2 <= 1'b0;
      r_vld_s3 <= 1'b0;
    end else begin
      r_vld_s1 <= axi_rvalid && resp_ready_q;
      r_vld_s2 <= r_take_s1;
      r_vld_s3 <= r_vld_s2;
    end
  end

  always @(posedge clk) begin
    if (axi_rvalid) begin
      r_id_s1     <= axi_rid;
      r_data_s1   <= axi_rdata;
      r_poison_s1 <= (axi_rresp != RESP_OKAY);
      r_corr_s1   <= axi_ruser[0];
      r_last_s1   <= axi_rlast;
    end
    if (r_vld_s1) begin
      r_id_s2     <= r_id_s1;
      r_data_s2   <= r_data_s1;
      r_poison_s2 <= r_poison_s1;
      r_corr_s2   <= r_corr_s1;
    end
    if (r_vld_s2) begin
      r_id_s3     <= r_id_s2;
      r_data_s3   <= r_data_s2;
      r_poison_s3 <= r_poison_s2;
      r_corr_s3   <= r_corr_s2;
    end
  end

  // a beat that was not asked for is dropped beside the pipeline, so it
  // reaches the error log in the cycle a return would have
  wire r_known_s1 = ((r_id_s1 & ~RD_ID_MAX) == {PD_AXI_ID_W{1'b0}}) &&
      rd_out_q[r_id_s1[PD_RD_ID_ADDR_W-1:0]];
  wire r_drop_s1 = r_vld_s1 && !(r_known_s1 && r_last_s1);
  reg r_drop_s2;
  reg r_drop_s3;
  reg r_unknown_s2;
  reg r_unknown_s3;
  reg r_partial_s2;
  reg r_partial_s3;

  assign r_take_s1 = r_vld_s1 && r_known_s1 && r_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_drop_s2 <= 1'b0;
      r_drop_s3 <= 1'b0;
    end else begin
      r_drop_s2 <= r_drop_s1;
      r_drop_s3 <= r_drop_s2;
    end
  end

  always @(posedge clk) begin
    r_unknown_s2 <= !r_known_s1;
    r_partial_s2 <= !r_last_s1;
    r_unknown_s3 <= r_unknown_s2;
    r_partial_s3 <= r_partial_s2;
  end

  assign mem_r_drop = r_drop_s3;
  assign mem_r_drop_id = r_unknown_s3;
  assign mem_r_drop_last = r_partial_s3;

  assign axi_rready = resp_ready_q;
  assign mem_r_vld = r_vld_s3;
  assign mem_r_rdid = r_id_s3;
  assign mem_r_rid = r_entry[TBL_RID_LSB+:PD_RID_W];
  assign mem_r_hidx = r_entry[TBL_HIDX_LSB+:PD_HAZ_W];
  assign mem_r_epoch = r_entry[TBL_EPOCH];
  assign mem_r_line = r_entry[TBL_LINE_LSB+:PD_CLINE_W];
  assign mem_r_data = r_data_s3;
  assign mem_r_poison = r_poison_s3;
  assign mem_r_corr = r_corr_s3;

  // b input register, then wait for the table
  // the write id goes back to its list from the first stage, since the table
  // read has already been taken
  reg b_err_s1;
  reg b_vld_s2;
  reg b_err_s2;
  reg b_drop_s2;
  wire b_known_s1 = ((b_id_s1 & ~WR_ID_MAX) == {PD_AXI_ID_W{1'b0}}) &&
      wr_out_q[b_id_s1[PD_WR_ID_ADDR_W-1:0]];

  assign b_take_s1 = b_vld_s1 && b_known_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_vld_s1  <= 1'b0;
      b_vld_s2  <= 1'b0;
      b_drop_s2 <= 1'b0;
    end else begin
      b_vld_s1  <= axi_bvalid && resp_ready_q;
      b_vld_s2  <= b_take_s1;
      b_drop_s2 <= b_vld_s1 && !b_known_s1;
    end
  end

  always @(posedge clk) begin
    if (axi_bvalid) begin
      b_id_s1  <= axi_bid;
      b_err_s1 <= (axi_bresp != RESP_OKAY);
    end
    if (b_vld_s1) begin
      b_err_s2 <= b_err_s1;
    end
  end

  assign axi_bready  = resp_ready_q;
  assign mem_b_vld   = b_vld_s2;
  assign mem_b_rid   = b_entry[TBL_RID_LSB+:PD_RID_W];
  assign mem_b_hidx  = b_entry[TBL_HIDX_LSB+:PD_HAZ_W];
  assign mem_b_epoch = b_entry[TBL_EPOCH];
  assign mem_b_line  = b_entry[TBL_LINE_LSB+:PD_CLINE_W];
  assign mem_b_err   = b_err_s2;
  assign mem_b_drop  = b_drop_s2;

  /* verilator lint_off UNUSEDSIGNAL */
  // the rest is watched by the bound checker
  wire unused_mem = ar_full ^ rd_id_avail ^ wr_id_avail ^ (^sf_iss_desc);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
