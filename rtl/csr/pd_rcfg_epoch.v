module pd_rcfg_epoch (
    clk,
    rst_n,
    map_req_vld,
    map_req_epoch,
    mem_r_vld,
    mem_r_epoch,
    mem_b_vld,
    mem_b_epoch,
    rcfg_epoch_cnt0,
    rcfg_epoch_cnt1
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [PD_HOSTS-1:0] map_req_vld;
  input wire [PD_HOSTS-1:0] map_req_epoch;
  input wire [PD_CHANS-1:0] mem_r_vld;
  input wire [PD_CHANS-1:0] mem_r_epoch;
  input wire [PD_CHANS-1:0] mem_b_vld;
  input wire [PD_CHANS-1:0] mem_b_epoch;

  output reg [PD_EPOCH_CNT_W-1:0] rcfg_epoch_cnt0;
  output reg [PD_EPOCH_CNT_W-1:0] rcfg_epoch_cnt1;

  // input register
  reg [3:0] map_vld_q;
  reg [3:0] map_epoch_q;
  reg [3:0] ret_vld_q;
  reg [3:0] ret_epoch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_vld_q <= 4'd0;
      ret_vld_q <= 4'd0;
    end else begin
      map_vld_q <= map_req_vld;
      ret_vld_q <= {mem_b_vld, mem_r_vld};
    end
  end

  always @(posedge clk) begin
    map_epoch_q <= map_req_epoch;
    ret_epoch_q <= {mem_b_epoch, mem_r_epoch};
  end

  // per-epoch event counts
  wire [3:0] up0 = map_vld_q & ~map_epoch_q;
  wire [3:0] up1 = map_vld_q & map_epoch_q;
  wire [3:0] down0 = ret_vld_q & ~ret_epoch_q;
  wire [3:0] down1 = ret_vld_q & ret_epoch_q;

  function [2:0] ones;
    input [3:0] bits;
    begin
      ones = {2'b00, bits[0]} + {2'b00, bits[1]} + {2'b00, bits[2]} + {2'b00, bits[3]};
    end
  endfunction

  wire [15:0] delta0 = {13'd0, ones(up0)} - {13'd0, ones(down0)};
  wire [15:0] delta1 = {13'd0, ones(up1)} - {13'd0, ones(down1)};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcfg_epoch_cnt0 <= 16'd0;
      rcfg_epoch_cnt1 <= 16'd0;
    end else begin
      rcfg_epoch_cnt0 <= rcfg_epoch_cnt0 + delta0;
      rcfg_epoch_cnt1 <= rcfg_epoch_cnt1 + delta1;
    end
  end

endmodule
