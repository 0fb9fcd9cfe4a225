module pd_map (
    clk,
    rst_n,
    dec_vld,
    dec_idx,
    dec_op,
    dec_slot,
    dec_perr,
    dec_err,
    dec_dpa_line,
    rcfg_chan_gran,
    rcfg_epoch,
    map_req_vld,
    map_req_chan,
    map_req_desc,
    map_err_vld,
    map_err_idx,
    map_err_status,
    map_slot_free_vld,
    map_slot_free,
    map_busy,
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_fwd_addr,
    rcfg_fwd_wdata,
    map_fwd_rdata,
    rcfg_rev_en,
    rcfg_rev_we,
    rcfg_rev_addr,
    rcfg_rev_wdata,
    map_rev_rdata,
    map_rev_copy_rdata,
    sf_rev_req,
    sf_rev_addr,
    map_rev_gnt,
    bg_rev_req,
    bg_rev_addr,
    map_rev_bg_gnt
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam H = PD_HOSTS;
  localparam P = PD_SF_XLT_PIPES;

  input wire clk;
  input wire rst_n;

  // from the decoders
  input wire [H-1:0] dec_vld;
  input wire [H*PD_TRK_W-1:0] dec_idx;
  input wire [H*PD_OP_W-1:0] dec_op;
  input wire [H*PD_SLOT_W-1:0] dec_slot;
  input wire [H-1:0] dec_perr;
  input wire [H-1:0] dec_err;
  input wire [H*PD_PLINE_W-1:0] dec_dpa_line;

  // configuration
  input wire [PD_CHAN_GRAN_W-1:0] rcfg_chan_gran;
  input wire rcfg_epoch;

  // to pd_qos
  output wire [H-1:0] map_req_vld;
  output wire [H-1:0] map_req_chan;
  output wire [H*PD_LD_W-1:0] map_req_desc;

  // error completions
  output wire [H-1:0] map_err_vld;
  output wire [H*PD_TRK_W-1:0] map_err_idx;
  output wire [H*PD_STATUS_W-1:0] map_err_status;
  output wire [H-1:0] map_slot_free_vld;
  output wire [H*PD_SLOT_W-1:0] map_slot_free;
  output wire [H-1:0] map_busy;

  // forward map ports for pd_rcfg
  input wire [H-1:0] rcfg_fwd_en;
  input wire rcfg_fwd_we;
  input wire [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  input wire [H*PD_FWD_W-1:0] rcfg_fwd_wdata;
  output wire [H*PD_FWD_W-1:0] map_fwd_rdata;

  // reverse table: pd_rcfg first, then snoop pipe 0 and pd_bg; the copy
  // serves snoop pipe 1 between the writes of pd_rcfg
  input wire rcfg_rev_en;
  input wire rcfg_rev_we;
  input wire [PD_BLK_W-1:0] rcfg_rev_addr;
  input wire [PD_REV_W-1:0] rcfg_rev_wdata;
  output wire [PD_REV_W-1:0] map_rev_rdata;
  output wire [PD_REV_W-1:0] map_rev_copy_rdata;
  input wire [P-1:0] sf_rev_req;
  input wire [P*PD_BLK_W-1:0] sf_rev_addr;
  output wire [P-1:0] map_rev_gnt;
  input wire bg_rev_req;
  input wire [PD_BLK_W-1:0] bg_rev_addr;
  output wire map_rev_bg_gnt;

  genvar h;

  generate
    for (h = 0; h < H; h = h + 1) begin : g_host
      pd_map_host #(
          .HOST(h)
      ) u_host (
          .clk              (clk),
          .rst_n            (rst_n),
          .dec_vld          (dec_vld[h]),
          .dec_idx          (dec_idx[h*PD_TRK_W+:PD_TRK_W]),
          .dec_op           (dec_op[h*PD_OP_W+:PD_OP_W]),
          .dec_slot         (dec_slot[h*PD_SLOT_W+:PD_SLOT_W]),
          .dec_perr         (dec_perr[h]),
          .dec_err          (dec_err[h]),
          .dec_dpa_line     (dec_dpa_line[h*PD_PLINE_W+:PD_PLINE_W]),
          .rcfg_chan_gran   (rcfg_chan_gran),
          .rcfg_epoch       (rcfg_epoch),
          .rcfg_fwd_en      (rcfg_fwd_en[h]),
          .rcfg_fwd_we      (rcfg_fwd_we),
          .rcfg_fwd_addr    (rcfg_fwd_addr[h*PD_BLK_W+:PD_BLK_W]),
          .rcfg_fwd_wdata   (rcfg_fwd_wdata[h*PD_FWD_W+:PD_FWD_W]),
          .map_fwd_rdata    (map_fwd_rdata[h*PD_FWD_W+:PD_FWD_W]),
          .map_req_vld      (map_req_vld[h]),
          .map_req_chan     (map_req_chan[h]),
          .map_req_desc     (map_req_desc[h*PD_LD_W+:PD_LD_W]),
          .map_err_vld      (map_err_vld[h]),
          .map_err_idx      (map_err_idx[h*PD_TRK_W+:PD_TRK_W]),
          .map_err_status   (map_err_status[h*PD_STATUS_W+:PD_STATUS_W]),
          .map_slot_free_vld(map_slot_free_vld[h]),
          .map_slot_free    (map_slot_free[h*PD_SLOT_W+:PD_SLOT_W]),
          .map_busy         (map_busy[h])
      );
    end
  endgenerate

  // reverse ownership table
  // the filter wins a shared cycle unless pd_bg asked and lost in the cycle
  // before, so neither waits more than one free cycle behind the other.
  reg bg_lost_q;

  wire rev_en = rcfg_rev_en | sf_rev_req[0] | bg_rev_req;
  wire rev_we = rcfg_rev_en & rcfg_rev_we;
  wire [PD_BLK_W-1:0] rev_addr = rcfg_rev_en ? rcfg_rev_addr :
      map_rev_bg_gnt ? bg_rev_addr : sf_rev_addr[0+:PD_BLK_W];

  assign map_rev_bg_gnt = bg_rev_req & ~rcfg_rev_en & (~sf_rev_req[0] | bg_lost_q);
  assign map_rev_gnt[0] = sf_rev_req[0] & ~rcfg_rev_en & ~map_rev_bg_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_lost_q <= 1'b0;
    end else begin
      bg_lost_q <= bg_rev_req & ~map_rev_bg_gnt;
    end
  end

  pd_ram_1p #(
      .DEPTH(PD_BLOCKS),
      .WIDTH(PD_REV_W)
  ) u_rev_ram (
      .clk  (clk),
      .en   (rev_en),
      .we   (rev_we),
      .addr (rev_addr),
      .wdata(rcfg_rev_wdata),
      .rdata(map_rev_rdata)
  );

  // reverse table copy
  wire copy_en = rev_we | sf_rev_req[1];
  wire [PD_BLK_W-1:0] copy_addr = rev_we ? rcfg_rev_addr : sf_rev_addr[PD_BLK_W+:PD_BLK_W];

  assign map_rev_gnt[1] = sf_rev_req[1] & ~rev_we;

  pd_ram_1p #(
      .DEPTH(PD_BLOCKS),
      .WIDTH(PD_REV_W)
  ) u_rev_copy (
      .clk  (clk),
      .en   (copy_en),
      .we   (rev_we),
      .addr (copy_addr),
      .wdata(rcfg_rev_wdata),
      .rdata(map_rev_copy_rdata)
  );

endmodule
