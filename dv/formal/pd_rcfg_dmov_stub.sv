// the decoder move check is left free, so it may refuse any commit
module pd_rcfg_dmov (
    clk,
    rst_n,
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_fwd_addr,
    rcfg_fwd_wdata,
    rcfg_dcfg,
    dcfg_next,
    chk_start,
    chk_done,
    chk_fail,
    chk_index
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam H = PD_HOSTS;
  localparam NDEC = PD_HOSTS * PD_DECS;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] rcfg_fwd_en;
  input logic rcfg_fwd_we;
  input logic [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  input logic [H*PD_FWD_W-1:0] rcfg_fwd_wdata;
  input logic [NDEC*PD_DCFG_W-1:0] rcfg_dcfg;
  input logic [NDEC*PD_DCFG_W-1:0] dcfg_next;
  input logic chk_start;
  output logic chk_done;
  output logic chk_fail;
  output logic [3:0] chk_index;

endmodule
