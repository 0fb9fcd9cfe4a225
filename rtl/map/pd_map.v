module pd_map (
    input wire clk,
    input wire rst_n,

    // from the decoders
    input wire [4-1:0] dec_vld,
    input wire [4*8-1:0] dec_idx,
    input wire [4*2-1:0] dec_op,
    input wire [4*7-1:0] dec_slot,
    input wire [4-1:0] dec_perr,
    input wire [4-1:0] dec_err,
    input wire [4*32-1:0] dec_dpa_line,

    // configuration
    input wire [2:0] rcfg_chan_gran,
    input wire       rcfg_epoch,

    // to pd_qos
    output wire [   4-1:0] map_req_vld,
    output wire [   4-1:0] map_req_chan,
    output wire [4*68-1:0] map_req_desc,

    // error completions
    output wire [  4-1:0] map_err_vld,
    output wire [4*8-1:0] map_err_idx,
    output wire [4*2-1:0] map_err_status,
    output wire [  4-1:0] map_slot_free_vld,
    output wire [4*7-1:0] map_slot_free,
    output wire [  4-1:0] map_busy,

    // forward map ports for pd_rcfg
    input  wire [   4-1:0] rcfg_fwd_en,
    input  wire            rcfg_fwd_we,
    input  wire [    10:0] rcfg_fwd_addr,
    input  wire [    13:0] rcfg_fwd_wdata,
    output wire [4*14-1:0] map_fwd_rdata,

    // reverse table port for pd_rcfg
    input  wire        rcfg_rev_en,
    input  wire        rcfg_rev_we,
    input  wire [10:0] rcfg_rev_addr,
    input  wire [52:0] rcfg_rev_wdata,
    output wire [52:0] map_rev_rdata
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  genvar h;

  generate
    for (h = 0; h < PD_HOSTS; h = h + 1) begin : g_host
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
          .rcfg_fwd_addr    (rcfg_fwd_addr),
          .rcfg_fwd_wdata   (rcfg_fwd_wdata),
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
  pd_ram_1p #(
      .DEPTH(PD_BLOCKS),
      .WIDTH(PD_REV_W)
  ) u_rev_ram (
      .clk  (clk),
      .en   (rcfg_rev_en),
      .we   (rcfg_rev_we),
      .addr (rcfg_rev_addr),
      .wdata(rcfg_rev_wdata),
      .rdata(map_rev_rdata)
  );

endmodule
