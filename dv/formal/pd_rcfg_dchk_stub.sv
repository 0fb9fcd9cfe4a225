// decoder checks are left free, so a commit may pass or be refused after any number of cycles
module pd_rcfg_dchk (
    clk,
    rst_n,
    csr_dec_en,
    csr_dec_ways,
    csr_dec_gran,
    csr_dec_pos,
    csr_dec_base,
    csr_dec_size,
    csr_dec_dbase,
    chk_start,
    chk_done,
    chk_fail,
    chk_code,
    chk_index,
    dcfg_load,
    dcfg_next,
    rcfg_dcfg
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam NDEC = PD_HOSTS * PD_DECS;

  input logic clk;
  input logic rst_n;
  input logic [NDEC-1:0] csr_dec_en;
  input logic [NDEC*PD_WAYS_CODE_W-1:0] csr_dec_ways;
  input logic [NDEC*PD_GRAN_W-1:0] csr_dec_gran;
  input logic [NDEC*PD_POS_W-1:0] csr_dec_pos;
  input logic [NDEC*PD_HPA_UNIT_W-1:0] csr_dec_base;
  input logic [NDEC*PD_BLK_W-1:0] csr_dec_size;
  input logic [NDEC*PD_DPA_UNIT_W-1:0] csr_dec_dbase;
  input logic chk_start;
  output logic chk_done;
  output logic chk_fail;
  output logic [3:0] chk_code;
  output logic [3:0] chk_index;
  input logic dcfg_load;
  output logic [NDEC*PD_DCFG_W-1:0] dcfg_next;
  output logic [NDEC*PD_DCFG_W-1:0] rcfg_dcfg;

endmodule
