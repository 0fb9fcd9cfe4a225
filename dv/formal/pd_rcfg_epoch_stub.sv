// epoch counts are left free, so a drain may end in any cycle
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

  input logic clk;
  input logic rst_n;
  input logic [PD_HOSTS-1:0] map_req_vld;
  input logic [PD_HOSTS-1:0] map_req_epoch;
  input logic [PD_CHANS-1:0] mem_r_vld;
  input logic [PD_CHANS-1:0] mem_r_epoch;
  input logic [PD_CHANS-1:0] mem_b_vld;
  input logic [PD_CHANS-1:0] mem_b_epoch;
  output logic [15:0] rcfg_epoch_cnt0;
  output logic [15:0] rcfg_epoch_cnt1;

endmodule
