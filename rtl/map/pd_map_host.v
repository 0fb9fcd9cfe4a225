module pd_map_host (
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
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_fwd_addr,
    rcfg_fwd_wdata,
    map_fwd_rdata,
    map_req_vld,
    map_req_chan,
    map_req_desc,
    map_err_vld,
    map_err_idx,
    map_err_status,
    map_slot_free_vld,
    map_slot_free,
    map_busy
);

  parameter HOST = 0;

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam LOW_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W - 1;
  localparam [PD_HOST_W-1:0] HOST_ID = HOST;

  input wire clk;
  input wire rst_n;

  // from the decoder
  input wire dec_vld;
  input wire [PD_TRK_W-1:0] dec_idx;
  input wire [PD_OP_W-1:0] dec_op;
  input wire [PD_SLOT_W-1:0] dec_slot;
  input wire dec_perr;
  input wire dec_err;
  input wire [PD_PLINE_W-1:0] dec_dpa_line;

  // configuration
  input wire [PD_CHAN_GRAN_W-1:0] rcfg_chan_gran;
  input wire rcfg_epoch;

  // table port for pd_rcfg
  input wire rcfg_fwd_en;
  input wire rcfg_fwd_we;
  input wire [PD_BLK_W-1:0] rcfg_fwd_addr;
  input wire [PD_FWD_W-1:0] rcfg_fwd_wdata;
  output wire [PD_FWD_W-1:0] map_fwd_rdata;

  // to pd_qos
  output wire map_req_vld;
  output wire map_req_chan;
  output reg [PD_LD_W-1:0] map_req_desc;

  // to pd_rsp and pd_hin
  output wire map_err_vld;
  output wire [PD_TRK_W-1:0] map_err_idx;
  output wire [PD_STATUS_W-1:0] map_err_status;
  output wire map_slot_free_vld;
  output wire [PD_SLOT_W-1:0] map_slot_free;

  output wire map_busy;

  // forward map
  wire ram_en = dec_vld | rcfg_fwd_en;
  wire ram_we = rcfg_fwd_en & rcfg_fwd_we;
  wire [PD_BLK_W-1:0] ram_addr = rcfg_fwd_en ? rcfg_fwd_addr : dec_dpa_line[PD_PLINE_W-1-:PD_BLK_W];
  wire [PD_FWD_W-1:0] entry;

  pd_ram_1p #(
      .DEPTH(PD_BLOCKS),
      .WIDTH(PD_FWD_W)
  ) u_fwd_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(rcfg_fwd_wdata),
      .rdata(entry)
  );

  assign map_fwd_rdata = entry;

  // channel select inside the block offset
  wire [  LOW_W:0] offset_line = dec_dpa_line[LOW_W:0];
  reg              chan_sel;
  reg  [LOW_W-1:0] low_sel;

  always @(*) begin
    case (rcfg_chan_gran)
      3'd1: begin
        chan_sel = offset_line[3];
        low_sel  = {offset_line[LOW_W:4], offset_line[2:0]};
      end
      3'd2: begin
        chan_sel = offset_line[4];
        low_sel  = {offset_line[LOW_W:5], offset_line[3:0]};
      end
      3'd3: begin
        chan_sel = offset_line[5];
        low_sel  = {offset_line[LOW_W:6], offset_line[4:0]};
      end
      3'd4: begin
        chan_sel = offset_line[6];
        low_sel  = {offset_line[LOW_W:7], offset_line[5:0]};
      end
      default: begin
        chan_sel = offset_line[2];
        low_sel  = {offset_line[LOW_W:3], offset_line[1:0]};
      end
    endcase
  end

  // stage 1: table read issued
  reg                 vld_s1;
  reg [ PD_TRK_W-1:0] idx_s1;
  reg [  PD_OP_W-1:0] op_s1;
  reg [PD_SLOT_W-1:0] slot_s1;
  reg                 perr_s1;
  reg                 err_s1;
  reg [ PD_BLK_W-1:0] hblk_s1;
  reg                 chan_s1;
  reg [    LOW_W-1:0] low_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= dec_vld;
    end
  end

  always @(posedge clk) begin
    idx_s1  <= dec_idx;
    op_s1   <= dec_op;
    slot_s1 <= dec_slot;
    perr_s1 <= dec_perr;
    err_s1  <= dec_err;
    hblk_s1 <= dec_dpa_line[PD_PLINE_W-1-:PD_BLK_W];
    chan_s1 <= chan_sel;
    low_s1  <= low_sel;
  end

  // stage 2: entry returned
  reg                 vld_s2;
  reg [ PD_TRK_W-1:0] idx_s2;
  reg [  PD_OP_W-1:0] op_s2;
  reg [PD_SLOT_W-1:0] slot_s2;
  reg                 perr_s2;
  reg                 err_s2;
  reg [ PD_BLK_W-1:0] hblk_s2;
  reg                 chan_s2;
  reg [    LOW_W-1:0] low_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
    end
  end

  always @(posedge clk) begin
    idx_s2  <= idx_s1;
    op_s2   <= op_s1;
    slot_s2 <= slot_s1;
    perr_s2 <= perr_s1;
    err_s2  <= err_s1;
    hblk_s2 <= hblk_s1;
    chan_s2 <= chan_s1;
    low_s2  <= low_s1;
  end

  // access check
  wire pass_s2 = vld_s2 & ~perr_s2 & ~err_s2 & entry[PD_FWD_VALID];
  wire is_write_s2 = (op_s2 == PD_OP_WR) | (op_s2 == PD_OP_PWR);

  assign map_req_vld  = pass_s2;
  assign map_req_chan = chan_s2;

  // lane descriptor
  always @(*) begin
    map_req_desc = {PD_LD_W{1'b0}};
    map_req_desc[PD_LD_IDX_LSB+:PD_TRK_W] = idx_s2;
    map_req_desc[PD_LD_SRC_LSB+:PD_SRC_W] = {1'b0, HOST_ID};
    map_req_desc[PD_LD_OP_LSB+:PD_OP_W] = op_s2;
    map_req_desc[PD_LD_CLINE_LSB+:LOW_W] = low_s2;
    map_req_desc[PD_LD_CLINE_LSB+LOW_W+:PD_BLK_W] = entry[PD_FWD_BLK_LSB+:PD_BLK_W];
    map_req_desc[PD_LD_SLOT_LSB+:PD_SLOT_W] = slot_s2;
    map_req_desc[PD_LD_SLOT_LSB+PD_SLOT_W+:PD_HOST_W] = HOST_ID;
    map_req_desc[PD_LD_SHARED] = entry[PD_FWD_SHARED];
    map_req_desc[PD_LD_OMH] = entry[PD_FWD_OMH];
    map_req_desc[PD_LD_HBLK_LSB+:PD_BLK_W] = hblk_s2;
    map_req_desc[PD_LD_EPOCH] = rcfg_epoch;
    map_req_desc[PD_LD_OWNER_LSB+:PD_HOST_W] = entry[PD_FWD_OWNER_LSB+:PD_HOST_W];
  end

  assign map_err_vld = vld_s2 & ~pass_s2;
  assign map_err_idx = idx_s2;
  assign map_err_status = perr_s2 ? PD_ST_PROTO_ERR : PD_ST_ACC_ERR;
  assign map_slot_free_vld = map_err_vld & ~perr_s2 & is_write_s2;
  assign map_slot_free = slot_s2;

  assign map_busy = vld_s1 | vld_s2;

endmodule
