module pd_rsp_ndc (
    clk,
    rst_n,
    b_vld,
    b_idx,
    b_err,
    err_vld,
    err_idx,
    err_status,
    cdt_ok,
    port_rst,
    take,
    free,
    free_idx,
    tag,
    host_ndc_vld,
    host_ndc_tag,
    host_ndc_status
);

  // shared sizes and encodings, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // write responses of this host from both channels
  input wire [PD_CHANS-1:0] b_vld;
  input wire [PD_CHANS*PD_TRK_W-1:0] b_idx;
  input wire [PD_CHANS-1:0] b_err;

  // map error of this host
  input wire err_vld;
  input wire [PD_TRK_W-1:0] err_idx;
  input wire [PD_STATUS_W-1:0] err_status;

  // credits and tag lookup in pd_hin
  input wire cdt_ok;
  input wire port_rst;
  output wire take;
  output wire free;
  output wire [PD_TRK_W-1:0] free_idx;
  input wire [PD_TAG_W-1:0] tag;

  // host port
  output reg host_ndc_vld;
  output reg [PD_TAG_W-1:0] host_ndc_tag;
  output reg [PD_STATUS_W-1:0] host_ndc_status;

  localparam GROUP_W = 16;
  localparam GROUPS = PD_TRK_DEPTH / GROUP_W;
  localparam GROUP_IDX_W = 4;

  // first set bit of 16
  function [GROUP_IDX_W-1:0] first16;
    input [GROUP_W-1:0] bits;
    integer bit_idx;
    begin
      first16 = {GROUP_IDX_W{1'b0}};
      for (bit_idx = GROUP_W - 1; bit_idx >= 0; bit_idx = bit_idx - 1) begin
        if (bits[bit_idx]) begin
          first16 = bit_idx[GROUP_IDX_W-1:0];
        end
      end
    end
  endfunction

  // first set bit of 256, in two levels of 16
  function [PD_TRK_W-1:0] first256;
    input [PD_TRK_DEPTH-1:0] bits;
    reg [GROUP_W-1:0] any;
    reg [GROUP_IDX_W-1:0] group;
    integer g;
    begin
      any = {GROUP_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        any[g] = |bits[g*GROUP_W+:GROUP_W];
      end
      group = first16(any);
      first256 = {group, first16(bits[group*GROUP_W+:GROUP_W])};
    end
  endfunction

  // pending set and status per tracker index
  reg  [PD_TRK_DEPTH-1:0] pend_q;
  reg  [ PD_STATUS_W-1:0] status_q                                        [0:PD_TRK_DEPTH-1];
  reg  [    PD_TRK_W-1:0] ptr_q;

  wire [ PD_STATUS_W-1:0] b0_status = b_err[0] ? PD_ST_ACC_ERR : PD_ST_OK;
  wire [ PD_STATUS_W-1:0] b1_status = b_err[1] ? PD_ST_ACC_ERR : PD_ST_OK;

  always @(posedge clk) begin
    if (b_vld[0]) begin
      status_q[b_idx[0+:PD_TRK_ADDR_W]] <= b0_status;
    end
    if (b_vld[1]) begin
      status_q[b_idx[PD_TRK_W+:PD_TRK_ADDR_W]] <= b1_status;
    end
    if (err_vld) begin
      status_q[err_idx[PD_TRK_ADDR_W-1:0]] <= err_status;
    end
  end

  // round-robin pick from the pointer up
  reg [PD_TRK_DEPTH-1:0] upper;
  integer i;
  always @(*) begin
    for (i = 0; i < PD_TRK_DEPTH; i = i + 1) begin
      upper[i] = (i >= ptr_q);
    end
  end

  wire [PD_TRK_DEPTH-1:0] pend_upper = pend_q & upper;
  wire [    PD_TRK_W-1:0] pick = (|pend_upper) ? first256(pend_upper) : first256(pend_q);
  wire                    sel = (|pend_q) && (cdt_ok || port_rst);

  reg  [PD_TRK_DEPTH-1:0] set_mask;
  reg  [PD_TRK_DEPTH-1:0] clear_mask;
  always @(*) begin
    set_mask   = {PD_TRK_DEPTH{1'b0}};
    clear_mask = {PD_TRK_DEPTH{1'b0}};
    if (b_vld[0]) begin
      set_mask[b_idx[0+:PD_TRK_ADDR_W]] = 1'b1;
    end
    if (b_vld[1]) begin
      set_mask[b_idx[PD_TRK_W+:PD_TRK_ADDR_W]] = 1'b1;
    end
    if (err_vld) begin
      set_mask[err_idx[PD_TRK_ADDR_W-1:0]] = 1'b1;
    end
    if (sel) begin
      clear_mask[pick[PD_TRK_ADDR_W-1:0]] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= {PD_TRK_DEPTH{1'b0}};
      ptr_q  <= {PD_TRK_W{1'b0}};
    end else begin
      pend_q <= (pend_q & ~clear_mask) | set_mask;
      if (sel) begin
        ptr_q <= pick + 1'b1;
      end
    end
  end

  // a host in port reset loses its completions without spending credit
  assign take = sel && !port_rst;

  // tag lookup
  reg                   vld_s1;
  reg                   drop_s1;
  reg [   PD_TRK_W-1:0] idx_s1;
  reg [PD_STATUS_W-1:0] status_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= sel;
    end
  end

  always @(posedge clk) begin
    drop_s1   <= port_rst;
    idx_s1    <= pick;
    status_s1 <= status_q[pick[PD_TRK_ADDR_W-1:0]];
  end

  assign free = vld_s1;
  assign free_idx = idx_s1;

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_ndc_vld <= 1'b0;
    end else begin
      host_ndc_vld <= vld_s1 && !drop_s1 && !port_rst;
    end
  end

  always @(posedge clk) begin
    host_ndc_tag    <= tag;
    host_ndc_status <= status_s1;
  end

  // a reduced tracker hands out no index past its depth, so the upper index bits are zero
  generate
    if (PD_TRK_ADDR_W < PD_TRK_W) begin : g_reduced
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_idx_upper = (^b_idx) ^ (^err_idx);
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
