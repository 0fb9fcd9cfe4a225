module pd_rsp (
    clk,
    rst_n,
    mem_r_vld,
    mem_r_rdid,
    mem_r_rid,
    mem_r_hidx,
    mem_r_epoch,
    mem_r_data,
    mem_r_poison,
    mem_r_corr,
    mem_b_vld,
    mem_b_rid,
    mem_b_hidx,
    mem_b_epoch,
    mem_b_err,
    rsp_rdid_free_vld,
    rsp_rdid_free,
    rsp_rd_retire_vld,
    rsp_rd_retire_src,
    map_err_vld,
    map_err_idx,
    map_err_status,
    rsp_dc_idx,
    rsp_ndc_idx,
    hin_dc_tag,
    hin_ndc_tag,
    rsp_dc_free,
    rsp_ndc_free,
    hin_dc_cdt_ok,
    hin_ndc_cdt_ok,
    rsp_dc_take,
    rsp_ndc_take,
    hin_port_rst,
    host_ready,
    qos_load,
    host_ndc_vld,
    host_ndc_tag,
    host_ndc_status,
    host_dc_vld,
    host_dc_tag,
    host_dc_data,
    host_dc_poison,
    host_dc_load
);

  // shared sizes, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // read and write returns of both channels
  input wire [PD_CHANS-1:0] mem_r_vld;
  input wire [PD_CHANS*PD_AXI_ID_W-1:0] mem_r_rdid;
  input wire [PD_CHANS*PD_RID_W-1:0] mem_r_rid;
  input wire [PD_CHANS*PD_HAZ_W-1:0] mem_r_hidx;
  input wire [PD_CHANS-1:0] mem_r_epoch;
  input wire [PD_CHANS*PD_DATA_W-1:0] mem_r_data;
  input wire [PD_CHANS-1:0] mem_r_poison;
  input wire [PD_CHANS-1:0] mem_r_corr;
  input wire [PD_CHANS-1:0] mem_b_vld;
  input wire [PD_CHANS*PD_RID_W-1:0] mem_b_rid;
  input wire [PD_CHANS*PD_HAZ_W-1:0] mem_b_hidx;
  input wire [PD_CHANS-1:0] mem_b_epoch;
  input wire [PD_CHANS-1:0] mem_b_err;

  // read id and cap release per channel
  output wire [PD_CHANS-1:0] rsp_rdid_free_vld;
  output wire [PD_CHANS*PD_AXI_ID_W-1:0] rsp_rdid_free;
  output wire [PD_CHANS-1:0] rsp_rd_retire_vld;
  output wire [PD_CHANS*PD_SRC_W-1:0] rsp_rd_retire_src;

  // map errors per host
  input wire [PD_HOSTS-1:0] map_err_vld;
  input wire [PD_HOSTS*PD_TRK_W-1:0] map_err_idx;
  input wire [PD_HOSTS*PD_STATUS_W-1:0] map_err_status;

  // tracker and credits in pd_hin
  output reg [PD_HOSTS*PD_TRK_W-1:0] rsp_dc_idx;
  output wire [PD_HOSTS*PD_TRK_W-1:0] rsp_ndc_idx;
  input wire [PD_HOSTS*PD_TAG_W-1:0] hin_dc_tag;
  input wire [PD_HOSTS*PD_TAG_W-1:0] hin_ndc_tag;
  output wire [PD_HOSTS-1:0] rsp_dc_free;
  output wire [PD_HOSTS-1:0] rsp_ndc_free;
  input wire [PD_HOSTS-1:0] hin_dc_cdt_ok;
  input wire [PD_HOSTS-1:0] hin_ndc_cdt_ok;
  output wire [PD_HOSTS-1:0] rsp_dc_take;
  output wire [PD_HOSTS-1:0] rsp_ndc_take;
  input wire [PD_HOSTS-1:0] hin_port_rst;
  input wire [PD_HOSTS-1:0] host_ready;
  input wire [PD_HOSTS*PD_LOAD_W-1:0] qos_load;

  // host completion ports
  output wire [PD_HOSTS-1:0] host_ndc_vld;
  output wire [PD_HOSTS*PD_TAG_W-1:0] host_ndc_tag;
  output wire [PD_HOSTS*PD_STATUS_W-1:0] host_ndc_status;
  output wire [PD_HOSTS-1:0] host_dc_vld;
  output reg [PD_HOSTS*PD_TAG_W-1:0] host_dc_tag;
  output reg [PD_HOSTS*PD_DATA_W-1:0] host_dc_data;
  output reg [PD_HOSTS-1:0] host_dc_poison;
  output reg [PD_HOSTS*PD_LOAD_W-1:0] host_dc_load;

  localparam C = PD_CHANS;
  localparam H = PD_HOSTS;
  localparam ID_W = PD_AXI_ID_W;
  localparam SRC_LSB = PD_TRK_W;

  genvar c;
  genvar h;

  // port reset input register
  // hin_port_rst is registered here to keep the input delay off the select and list
  // logic. A port's completions start to drain without credit a cycle after pd_hin
  // enters the reset, and its credit count is already zero in that cycle.
  reg [H-1:0] port_rst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rst_q <= {H{1'b1}};
    end else begin
      port_rst_q <= hin_port_rst;
    end
  end

  // return buffers
  wire [        C*H-1:0] ready;
  reg  [          C-1:0] sel_vld;
  reg  [C*PD_HOST_W-1:0] sel_host;
  wire [          C-1:0] sel_drop;
  wire [          C-1:0] out_vld;
  wire [C*PD_HOST_W-1:0] out_host;
  wire [ C*PD_TRK_W-1:0] out_idx;
  wire [     C*ID_W-1:0] out_rdid;
  wire [          C-1:0] out_drop;
  wire [C*PD_DATA_W-1:0] out_data;
  wire [          C-1:0] out_poison;

  // scrub read release
  // A scrub read is released three cycles after its return. Its first stage
  // blocks the buffer's select, so the free port is empty when it gets there.
  reg  [          C-1:0] scrub_vld_s1;
  reg  [          C-1:0] scrub_vld_s2;
  reg  [          C-1:0] scrub_vld_s3;
  reg  [     C*ID_W-1:0] scrub_rdid_s1;
  reg  [     C*ID_W-1:0] scrub_rdid_s2;
  reg  [     C*ID_W-1:0] scrub_rdid_s3;

  generate
    for (c = 0; c < C; c = c + 1) begin : g_buf
      assign sel_drop[c] = port_rst_q[sel_host[c*PD_HOST_W+:PD_HOST_W]];

      // background reads have no host port, so they never enter a ready list
      wire scrub_read = mem_r_vld[c] && (mem_r_rid[c*PD_RID_W+SRC_LSB+:PD_SRC_W] == PD_SRC_BG);
      wire host_read = mem_r_vld[c] && !scrub_read;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          scrub_vld_s1[c] <= 1'b0;
          scrub_vld_s2[c] <= 1'b0;
          scrub_vld_s3[c] <= 1'b0;
        end else begin
          scrub_vld_s1[c] <= scrub_read;
          scrub_vld_s2[c] <= scrub_vld_s1[c];
          scrub_vld_s3[c] <= scrub_vld_s2[c];
        end
      end

      always @(posedge clk) begin
        scrub_rdid_s1[c*ID_W+:ID_W] <= mem_r_rdid[c*ID_W+:ID_W];
        scrub_rdid_s2[c*ID_W+:ID_W] <= scrub_rdid_s1[c*ID_W+:ID_W];
        scrub_rdid_s3[c*ID_W+:ID_W] <= scrub_rdid_s2[c*ID_W+:ID_W];
      end

      pd_rsp_rbuf u_rbuf (
          .clk       (clk),
          .rst_n     (rst_n),
          .wr_vld    (host_read),
          .wr_rdid   (mem_r_rdid[c*ID_W+:ID_W]),
          .wr_host   (mem_r_rid[c*PD_RID_W+SRC_LSB+:PD_HOST_W]),
          .wr_idx    (mem_r_rid[c*PD_RID_W+:PD_TRK_W]),
          .wr_data   (mem_r_data[c*PD_DATA_W+:PD_DATA_W]),
          .wr_poison (mem_r_poison[c]),
          .ready     (ready[c*H+:H]),
          .sel_vld   (sel_vld[c]),
          .sel_host  (sel_host[c*PD_HOST_W+:PD_HOST_W]),
          .sel_drop  (sel_drop[c]),
          .out_vld   (out_vld[c]),
          .out_host  (out_host[c*PD_HOST_W+:PD_HOST_W]),
          .out_idx   (out_idx[c*PD_TRK_W+:PD_TRK_W]),
          .out_rdid  (out_rdid[c*ID_W+:ID_W]),
          .out_drop  (out_drop[c]),
          .out_data  (out_data[c*PD_DATA_W+:PD_DATA_W]),
          .out_poison(out_poison[c])
      );

      assign rsp_rdid_free_vld[c] = out_vld[c] || scrub_vld_s3[c];
      assign rsp_rdid_free[c*ID_W+:ID_W] = scrub_vld_s3[c] ? scrub_rdid_s3[c*ID_W+:ID_W] :
          out_rdid[c*ID_W+:ID_W];
      assign rsp_rd_retire_vld[c] = out_vld[c] || scrub_vld_s3[c];
      assign rsp_rd_retire_src[c*PD_SRC_W+:PD_SRC_W] = scrub_vld_s3[c] ? PD_SRC_BG :
          {{(PD_SRC_W - PD_HOST_W) {1'b0}}, out_host[c*PD_HOST_W+:PD_HOST_W]};
    end
  endgenerate

  // host select per buffer
  // the buffers take turns choosing first, and the second never picks the first one's host
  wire [        H-1:0] dc_ok = hin_dc_cdt_ok | port_rst_q;
  wire [        H-1:0] elig0 = ready[0*H+:H] & dc_ok & {H{!scrub_vld_s1[0]}};
  wire [        H-1:0] elig1 = ready[1*H+:H] & dc_ok & {H{!scrub_vld_s1[1]}};
  reg                  turn_q;
  reg  [PD_HOST_W-1:0] rr0_q;
  reg  [PD_HOST_W-1:0] rr1_q;

  // round robin over four requesters from a pointer
  function [PD_HOST_W:0] rr_pick;
    input [H-1:0] req;
    input [PD_HOST_W-1:0] ptr;
    integer i;
    reg [PD_HOST_W-1:0] cand;
    begin
      rr_pick = {(PD_HOST_W + 1) {1'b0}};
      for (i = H - 1; i >= 0; i = i - 1) begin
        cand = ptr + i[PD_HOST_W-1:0];
        if (req[cand]) begin
          rr_pick = {1'b1, cand};
        end
      end
    end
  endfunction

  reg [PD_HOST_W:0] first_pick;
  reg [PD_HOST_W:0] second_pick;
  reg [H-1:0] first_mask;

  always @(*) begin
    first_pick = turn_q ? rr_pick(elig1, rr1_q) : rr_pick(elig0, rr0_q);
    first_mask = {H{1'b1}};
    if (first_pick[PD_HOST_W]) begin
      first_mask[first_pick[PD_HOST_W-1:0]] = 1'b0;
    end
    second_pick = turn_q ? rr_pick(elig0 & first_mask, rr0_q) : rr_pick(elig1 & first_mask, rr1_q);
    if (turn_q) begin
      sel_vld  = {first_pick[PD_HOST_W], second_pick[PD_HOST_W]};
      sel_host = {first_pick[PD_HOST_W-1:0], second_pick[PD_HOST_W-1:0]};
    end else begin
      sel_vld  = {second_pick[PD_HOST_W], first_pick[PD_HOST_W]};
      sel_host = {second_pick[PD_HOST_W-1:0], first_pick[PD_HOST_W-1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
      rr0_q  <= {PD_HOST_W{1'b0}};
      rr1_q  <= {PD_HOST_W{1'b0}};
    end else begin
      turn_q <= !turn_q;
      if (sel_vld[0]) begin
        rr0_q <= sel_host[0+:PD_HOST_W] + 1'b1;
      end
      if (sel_vld[1]) begin
        rr1_q <= sel_host[PD_HOST_W+:PD_HOST_W] + 1'b1;
      end
    end
  end

  // credit taken at the select
  generate
    for (h = 0; h < H; h = h + 1) begin : g_take
      assign rsp_dc_take[h] = !port_rst_q[h] &&
          ((sel_vld[0] && (sel_host[0+:PD_HOST_W] == h)) ||
           (sel_vld[1] && (sel_host[PD_HOST_W+:PD_HOST_W] == h)));
    end
  endgenerate

  // data completion output per host
  wire [H-1:0] serve0;
  wire [H-1:0] serve1;
  reg  [H-1:0] dc_vld_q;
  wire [H-1:0] ndc_vld;

  // a completion loaded before port_rst_q rises must not reach a port whose reset has begun
  assign host_dc_vld  = dc_vld_q & host_ready;
  assign host_ndc_vld = ndc_vld & host_ready;

  generate
    for (h = 0; h < H; h = h + 1) begin : g_dc
      assign serve0[h] = out_vld[0] && (out_host[0+:PD_HOST_W] == h);
      assign serve1[h] = out_vld[1] && (out_host[PD_HOST_W+:PD_HOST_W] == h);
      assign rsp_dc_free[h] = serve0[h] || serve1[h];

      always @(*) begin
        rsp_dc_idx[h*PD_TRK_W+:PD_TRK_W] = serve1[h] ? out_idx[PD_TRK_W+:PD_TRK_W] :
            out_idx[0+:PD_TRK_W];
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_vld_q[h] <= 1'b0;
        end else begin
          dc_vld_q[h] <= ((serve0[h] && !out_drop[0]) || (serve1[h] && !out_drop[1])) &&
              !port_rst_q[h];
        end
      end

      always @(posedge clk) begin
        host_dc_tag[h*PD_TAG_W+:PD_TAG_W] <= hin_dc_tag[h*PD_TAG_W+:PD_TAG_W];
        host_dc_data[h*PD_DATA_W+:PD_DATA_W] <= serve1[h] ? out_data[PD_DATA_W+:PD_DATA_W] :
            out_data[0+:PD_DATA_W];
        host_dc_poison[h] <= serve1[h] ? out_poison[1] : out_poison[0];
        host_dc_load[h*PD_LOAD_W+:PD_LOAD_W] <= qos_load[h*PD_LOAD_W+:PD_LOAD_W];
      end
    end
  endgenerate

  // no-data completions per host
  generate
    for (h = 0; h < H; h = h + 1) begin : g_ndc
      wire [C-1:0] b_mine;
      wire [C*PD_TRK_W-1:0] b_idx;

      for (c = 0; c < C; c = c + 1) begin : g_src
        assign b_mine[c] = mem_b_vld[c] && (mem_b_rid[c*PD_RID_W+SRC_LSB+:PD_SRC_W] == h);
        assign b_idx[c*PD_TRK_W+:PD_TRK_W] = mem_b_rid[c*PD_RID_W+:PD_TRK_W];
      end

      pd_rsp_ndc u_ndc (
          .clk            (clk),
          .rst_n          (rst_n),
          .b_vld          (b_mine),
          .b_idx          (b_idx),
          .b_err          (mem_b_err),
          .err_vld        (map_err_vld[h]),
          .err_idx        (map_err_idx[h*PD_TRK_W+:PD_TRK_W]),
          .err_status     (map_err_status[h*PD_STATUS_W+:PD_STATUS_W]),
          .cdt_ok         (hin_ndc_cdt_ok[h]),
          .port_rst       (port_rst_q[h]),
          .take           (rsp_ndc_take[h]),
          .free           (rsp_ndc_free[h]),
          .free_idx       (rsp_ndc_idx[h*PD_TRK_W+:PD_TRK_W]),
          .tag            (hin_ndc_tag[h*PD_TAG_W+:PD_TAG_W]),
          .host_ndc_vld   (ndc_vld[h]),
          .host_ndc_tag   (host_ndc_tag[h*PD_TAG_W+:PD_TAG_W]),
          .host_ndc_status(host_ndc_status[h*PD_STATUS_W+:PD_STATUS_W])
      );
    end
  endgenerate

  /* verilator lint_off UNUSEDSIGNAL */
  // hazard entry, epoch and corrected flag are consumed by pd_haz, pd_rcfg and the scrub path
  wire unused_rsp = (^mem_r_hidx) ^ (^mem_r_epoch) ^ (^mem_r_corr) ^ (^mem_b_hidx) ^
      (^mem_b_epoch) ^ (^mem_r_rid) ^ (^mem_b_rid);
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
