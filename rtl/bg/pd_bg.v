module pd_bg (
    clk,
    rst_n,
    rcfg_san_vld,
    rcfg_san_block,
    rcfg_epoch,
    bg_san_busy,
    bg_san_done,
    bg_req_vld,
    bg_req_chan,
    bg_req_desc,
    qos_bg_pop,
    mem_b_vld,
    mem_b_rid,
    mem_b_err,
    csr_bg_req,
    csr_bg_we,
    csr_bg_addr,
    csr_bg_wdata,
    csr_bg_strb,
    bg_csr_done,
    bg_csr_rdata,
    bg_csr_err
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam CHANS = PD_CHANS;
  localparam LDW = PD_LD_W;
  localparam BLK_W = PD_BLK_W;
  localparam COUNT_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W + 1;
  localparam ERR_W = 16;
  localparam ADDR_W = 8;

  // register offsets in the background region
  localparam [ADDR_W-1:0] REG_SAN_STATUS = 8'h00;
  localparam [ADDR_W-1:0] REG_SAN_SENT = 8'h04;
  localparam [ADDR_W-1:0] REG_SAN_ACKED = 8'h08;
  localparam [ADDR_W-1:0] REG_SAN_ERR = 8'h0C;
  localparam BLOCK_LSB = 16;

  input wire clk;
  input wire rst_n;
  input wire rcfg_san_vld;
  input wire [BLK_W-1:0] rcfg_san_block;
  input wire rcfg_epoch;
  output wire bg_san_busy;
  output wire bg_san_done;
  output wire bg_req_vld;
  output wire bg_req_chan;
  output wire [LDW-1:0] bg_req_desc;
  input wire qos_bg_pop;
  input wire [CHANS-1:0] mem_b_vld;
  input wire [CHANS*PD_RID_W-1:0] mem_b_rid;
  input wire [CHANS-1:0] mem_b_err;
  input wire csr_bg_req;
  input wire csr_bg_we;
  input wire [ADDR_W-1:0] csr_bg_addr;
  /* verilator lint_off UNUSEDSIGNAL */
  // the only writable register clears on any write, whatever its data and strobes
  input wire [31:0] csr_bg_wdata;
  input wire [3:0] csr_bg_strb;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg bg_csr_done;
  output reg [31:0] bg_csr_rdata;
  output reg bg_csr_err;

  wire [  BLK_W-1:0] san_block;
  wire [COUNT_W-1:0] san_sent;
  wire [COUNT_W-1:0] san_acked;
  wire [  ERR_W-1:0] san_err_count;
  wire [  BLK_W-1:0] san_err_block;
  wire               san_err_clear;

  // sanitize engine
  pd_bg_san u_san (
      .clk           (clk),
      .rst_n         (rst_n),
      .rcfg_san_vld  (rcfg_san_vld),
      .rcfg_san_block(rcfg_san_block),
      .rcfg_epoch    (rcfg_epoch),
      .bg_san_busy   (bg_san_busy),
      .bg_san_done   (bg_san_done),
      .san_req_vld   (bg_req_vld),
      .san_req_chan  (bg_req_chan),
      .san_req_desc  (bg_req_desc),
      .qos_bg_pop    (qos_bg_pop),
      .mem_b_vld     (mem_b_vld),
      .mem_b_rid     (mem_b_rid),
      .mem_b_err     (mem_b_err),
      .san_err_clear (san_err_clear),
      .san_block     (san_block),
      .san_sent      (san_sent),
      .san_acked     (san_acked),
      .san_err_count (san_err_count),
      .san_err_block (san_err_block)
  );

  // register decode
  reg [31:0] read_data;
  reg        read_ok;
  reg        write_ok;

  always @(*) begin
    read_data = 32'd0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    case (csr_bg_addr)
      REG_SAN_STATUS: begin
        read_data[0] = bg_san_busy;
        read_data[BLOCK_LSB+:BLK_W] = san_block;
      end
      REG_SAN_SENT: begin
        read_data[0+:COUNT_W] = san_sent;
      end
      REG_SAN_ACKED: begin
        read_data[0+:COUNT_W] = san_acked;
      end
      REG_SAN_ERR: begin
        read_data[0+:ERR_W] = san_err_count;
        read_data[BLOCK_LSB+:BLK_W] = san_err_block;
        write_ok = 1'b1;
      end
      default: begin
        read_ok = 1'b0;
      end
    endcase
  end

  assign san_err_clear = csr_bg_req && csr_bg_we && write_ok;

  // answer one cycle after the request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_csr_done  <= 1'b0;
      bg_csr_err   <= 1'b0;
      bg_csr_rdata <= 32'd0;
    end else begin
      bg_csr_done <= csr_bg_req;
      bg_csr_err  <= csr_bg_req && (csr_bg_we ? !write_ok : !read_ok);
      if (csr_bg_req) begin
        bg_csr_rdata <= csr_bg_we ? 32'd0 : read_data;
      end
    end
  end

endmodule
