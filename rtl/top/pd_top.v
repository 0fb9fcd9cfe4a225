module pd_top (
    clk,
    rst_n,
    host_rst_n,
    instance_id,
    host_req_vld,
    host_req_op,
    host_req_tag,
    host_req_addr,
    host_req_data,
    host_req_mask,
    host_snp_rsp_vld,
    host_snp_rsp_id,
    host_cdt_ndc,
    host_cdt_dc,
    host_cdt_snp,
    host_ready,
    pd_cdt_req,
    pd_cdt_wd,
    pd_cdt_snp_rsp,
    host_ndc_vld,
    host_ndc_tag,
    host_ndc_status,
    host_dc_vld,
    host_dc_tag,
    host_dc_data,
    host_dc_poison,
    host_dc_load,
    host_snp_vld,
    host_snp_id,
    host_snp_addr,
    axi_awvalid,
    axi_awready,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awcache,
    axi_awprot,
    axi_wvalid,
    axi_wready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_bvalid,
    axi_bready,
    axi_bid,
    axi_bresp,
    axi_arvalid,
    axi_arready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arcache,
    axi_arprot,
    axi_rvalid,
    axi_rready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_ruser,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    irq_host,
    irq_fm
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire [PD_HOSTS-1:0] host_rst_n;
  input wire [PD_INSTANCE_W-1:0] instance_id;

  // host ports, inbound
  input wire [PD_HOSTS-1:0] host_req_vld;
  input wire [PD_HOSTS*PD_OP_W-1:0] host_req_op;
  input wire [PD_HOSTS*PD_TAG_W-1:0] host_req_tag;
  input wire [PD_HOSTS*PD_HPA_W-1:0] host_req_addr;
  input wire [PD_HOSTS*PD_DATA_W-1:0] host_req_data;
  input wire [PD_HOSTS*PD_MASK_W-1:0] host_req_mask;
  input wire [PD_HOSTS-1:0] host_snp_rsp_vld;
  input wire [PD_HOSTS*PD_SNP_ID_W-1:0] host_snp_rsp_id;
  input wire [PD_HOSTS*PD_CDT_W-1:0] host_cdt_ndc;
  input wire [PD_HOSTS*PD_CDT_W-1:0] host_cdt_dc;
  input wire [PD_HOSTS*PD_CDT_W-1:0] host_cdt_snp;

  // host ports, outbound
  output wire [PD_HOSTS-1:0] host_ready;
  output wire [PD_HOSTS*PD_CDT_W-1:0] pd_cdt_req;
  output wire [PD_HOSTS*PD_CDT_W-1:0] pd_cdt_wd;
  output wire [PD_HOSTS*PD_CDT_W-1:0] pd_cdt_snp_rsp;
  output wire [PD_HOSTS-1:0] host_ndc_vld;
  output wire [PD_HOSTS*PD_TAG_W-1:0] host_ndc_tag;
  output wire [PD_HOSTS*PD_STATUS_W-1:0] host_ndc_status;
  output wire [PD_HOSTS-1:0] host_dc_vld;
  output wire [PD_HOSTS*PD_TAG_W-1:0] host_dc_tag;
  output wire [PD_HOSTS*PD_DATA_W-1:0] host_dc_data;
  output wire [PD_HOSTS-1:0] host_dc_poison;
  output wire [PD_HOSTS*PD_LOAD_W-1:0] host_dc_load;
  output wire [PD_HOSTS-1:0] host_snp_vld;
  output wire [PD_HOSTS*PD_SNP_ID_W-1:0] host_snp_id;
  output wire [PD_HOSTS*PD_HLINE_W-1:0] host_snp_addr;

  // axi managers
  output wire [PD_CHANS-1:0] axi_awvalid;
  input wire [PD_CHANS-1:0] axi_awready;
  output wire [PD_CHANS*PD_AXI_ID_W-1:0] axi_awid;
  output wire [PD_CHANS*PD_AXI_ADDR_W-1:0] axi_awaddr;
  output wire [PD_CHANS*PD_AXI_LEN_W-1:0] axi_awlen;
  output wire [PD_CHANS*PD_AXI_SIZE_W-1:0] axi_awsize;
  output wire [PD_CHANS*PD_AXI_BURST_W-1:0] axi_awburst;
  output wire [PD_CHANS*PD_AXI_CACHE_W-1:0] axi_awcache;
  output wire [PD_CHANS*PD_AXI_PROT_W-1:0] axi_awprot;
  output wire [PD_CHANS-1:0] axi_wvalid;
  input wire [PD_CHANS-1:0] axi_wready;
  output wire [PD_CHANS*PD_DATA_W-1:0] axi_wdata;
  output wire [PD_CHANS*PD_MASK_W-1:0] axi_wstrb;
  output wire [PD_CHANS-1:0] axi_wlast;
  input wire [PD_CHANS-1:0] axi_bvalid;
  output wire [PD_CHANS-1:0] axi_bready;
  input wire [PD_CHANS*PD_AXI_ID_W-1:0] axi_bid;
  input wire [PD_CHANS*PD_AXI_RESP_W-1:0] axi_bresp;
  output wire [PD_CHANS-1:0] axi_arvalid;
  input wire [PD_CHANS-1:0] axi_arready;
  output wire [PD_CHANS*PD_AXI_ID_W-1:0] axi_arid;
  output wire [PD_CHANS*PD_AXI_ADDR_W-1:0] axi_araddr;
  output wire [PD_CHANS*PD_AXI_LEN_W-1:0] axi_arlen;
  output wire [PD_CHANS*PD_AXI_SIZE_W-1:0] axi_arsize;
  output wire [PD_CHANS*PD_AXI_BURST_W-1:0] axi_arburst;
  output wire [PD_CHANS*PD_AXI_CACHE_W-1:0] axi_arcache;
  output wire [PD_CHANS*PD_AXI_PROT_W-1:0] axi_arprot;
  input wire [PD_CHANS-1:0] axi_rvalid;
  output wire [PD_CHANS-1:0] axi_rready;
  input wire [PD_CHANS*PD_AXI_ID_W-1:0] axi_rid;
  input wire [PD_CHANS*PD_DATA_W-1:0] axi_rdata;
  input wire [PD_CHANS*PD_AXI_RESP_W-1:0] axi_rresp;
  input wire [PD_CHANS-1:0] axi_rlast;
  input wire [PD_CHANS*PD_AXI_USER_W-1:0] axi_ruser;

  // apb4 subordinate
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [PD_APB_ADDR_W-1:0] apb_paddr;
  input wire [PD_APB_DATA_W-1:0] apb_pwdata;
  input wire [PD_APB_STRB_W-1:0] apb_pstrb;
  input wire [PD_APB_PROT_W-1:0] apb_pprot;
  output wire [PD_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  // interrupts
  output wire [PD_HOSTS-1:0] irq_host;
  output wire irq_fm;

  localparam H = PD_HOSTS;
  localparam C = PD_CHANS;
  localparam LDW = PD_LD_W;
  // slot release sources
  localparam SLOT_SRCS = C + 1;
  localparam SLOT_FREE_W = SLOT_SRCS * PD_SLOT_W;

  // resets
  wire                     core_rst_n;
  wire [            H-1:0] port_rst_n;

  // ingress to decode
  wire [            H-1:0] hin_req_vld;
  wire [H*PD_TRK_W-1:0] hin_req_idx;
  wire [H*PD_OP_W-1:0] hin_req_op;
  wire [H*PD_HLINE_W-1:0] hin_req_line;
  wire [H*PD_SLOT_W-1:0] hin_req_slot;
  wire [            H-1:0] hin_req_perr;

  // write data into the store
  wire [            H-1:0] hin_wd_vld;
  wire [H*PD_SLOT_W-1:0] hin_wd_slot;
  wire [H*PD_DATA_W-1:0] hin_wd_data;
  wire [H*PD_MASK_W-1:0] hin_wd_mask;

  // store reads
  wire [            C-1:0] mem_wd_rd_vld;
  wire [C*PD_WSLOT_W-1:0] mem_wd_rd_slot;
  wire [            C-1:0] wds_wd_rd_gnt;
  wire [            C-1:0] wds_wd_rd_dvld;
  wire [C*PD_DATA_W-1:0] wds_wd_rd_data;
  wire [C*PD_MASK_W-1:0] wds_wd_rd_mask;

  // slot release per host: channel 0, channel 1, map error
  wire [  H*SLOT_SRCS-1:0] slot_free_vld;
  wire [H*SLOT_FREE_W-1:0] slot_free;

  // tracker and credits between pd_rsp and pd_hin
  wire [H*PD_TRK_W-1:0] rsp_dc_idx;
  wire [H*PD_TRK_W-1:0] rsp_ndc_idx;
  wire [H*PD_TAG_W-1:0] hin_dc_tag;
  wire [H*PD_TAG_W-1:0] hin_ndc_tag;
  wire [            H-1:0] rsp_dc_free;
  wire [            H-1:0] rsp_ndc_free;
  wire [            H-1:0] hin_dc_cdt_ok;
  wire [            H-1:0] hin_ndc_cdt_ok;
  wire [            H-1:0] hin_snp_cdt_ok;
  wire [            H-1:0] rsp_dc_take;
  wire [            H-1:0] rsp_ndc_take;
  wire [            H-1:0] hin_port_rst;
  wire [            H-1:0] hin_srsp_vld;
  wire [H*PD_SNP_ID_W-1:0] hin_srsp_id;
  wire [            H-1:0] hin_perr_vld;
  wire [          H*3-1:0] hin_perr_kind;
  wire [H*PD_TAG_W-1:0] hin_perr_tag;
  wire [            H-1:0] hin_perr_lost;

  // decode to map
  wire [            H-1:0] dec_vld;
  wire [H*PD_TRK_W-1:0] dec_idx;
  wire [H*PD_OP_W-1:0] dec_op;
  wire [H*PD_SLOT_W-1:0] dec_slot;
  wire [            H-1:0] dec_perr;
  wire [            H-1:0] dec_err;
  wire [H*PD_PLINE_W-1:0] dec_dpa_line;
  wire [            H-1:0] dec_busy;

  // map to arbitration and completions
  wire [            H-1:0] map_req_vld;
  wire [            H-1:0] map_req_chan;
  wire [        H*LDW-1:0] map_req_desc;
  wire [            H-1:0] map_err_vld;
  wire [H*PD_TRK_W-1:0] map_err_idx;
  wire [H*PD_STATUS_W-1:0] map_err_status;
  wire [            H-1:0] map_slot_free_vld;
  wire [H*PD_SLOT_W-1:0] map_slot_free;
  wire [            H-1:0] map_busy;

  // configuration
  wire [            H-1:0] rcfg_hold;
  wire                     rcfg_init_done;
  wire [H*4*PD_DCFG_W-1:0] rcfg_dcfg;
  wire [PD_CHAN_GRAN_W-1:0] rcfg_chan_gran;
  wire                     rcfg_epoch;

  // map table ports
  wire [            H-1:0] rcfg_fwd_en;
  wire                     rcfg_fwd_we;
  wire [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  wire [   H*PD_FWD_W-1:0] rcfg_fwd_wdata;
  wire [   H*PD_FWD_W-1:0] map_fwd_rdata;
  wire                     rcfg_rev_en;
  wire                     rcfg_rev_we;
  wire [PD_BLK_W-1:0] rcfg_rev_addr;
  wire [     PD_REV_W-1:0] rcfg_rev_wdata;
  wire [     PD_REV_W-1:0] map_rev_rdata;
  wire [     PD_REV_W-1:0] map_rev_copy_rdata;

  // qos configuration
  wire [          5*8-1:0] csr_qos_weight;
  wire [         5*16-1:0] csr_qos_peak_int;
  wire [         5*24-1:0] csr_qos_peak_tol;
  wire [         5*16-1:0] csr_qos_sust_int;
  wire [         5*24-1:0] csr_qos_sust_tol;
  wire [         5*16-1:0] csr_qos_guar_int;
  wire [         5*24-1:0] csr_qos_guar_lim;
  wire [        5*2*9-1:0] csr_qos_cap;
  wire [        5*2*7-1:0] csr_qos_park;
  wire [        4*3*9-1:0] csr_qos_load_thr;

  // arbitration to lanes
  wire [H*C-1:0] qos_buf_pop;
  wire [H*PD_LOAD_W-1:0] qos_load;
  wire [          H*2-1:0] qos_reg_held;
  wire [            C-1:0] qos_gnt_vld;
  wire [        C*LDW-1:0] qos_gnt_desc;
  wire [            C-1:0] haz_stop;
  wire [            C-1:0] sf_pass_vld;
  wire [C*PD_SRC_W-1:0] sf_pass_src;
  // background requester
  wire                     qos_bg_pop;
  wire                     bg_req_vld;
  wire                     bg_req_chan;
  wire [          LDW-1:0] bg_req_desc;
  wire                     rcfg_san_vld;
  wire [PD_BLK_W-1:0] rcfg_san_block;
  wire                     bg_san_busy;
  wire                     bg_san_done;
  wire                     csr_bg_req;
  wire                     csr_bg_we;
  wire [              7:0] csr_bg_addr;
  wire [PD_APB_DATA_W-1:0] csr_bg_wdata;
  wire [PD_APB_STRB_W-1:0] csr_bg_strb;
  wire                     bg_csr_done;
  wire [PD_APB_DATA_W-1:0] bg_csr_rdata;
  wire                     bg_csr_err;

  // hazard stage to snoop filter
  wire [            C-1:0] haz_nxt_vld;
  wire [            C-1:0] haz_nxt_shared;
  wire [ C*PD_CLINE_W-1:0] haz_nxt_line;
  wire [            C-1:0] haz_iss_vld;
  wire [        C*LDW-1:0] haz_iss_desc;
  wire [   C*PD_HAZ_W-1:0] haz_iss_hidx;
  wire [            C-1:0] sf_stop;

  // snoop filter to memory
  wire [            C-1:0] sf_iss_vld;
  wire [        C*LDW-1:0] sf_iss_desc;
  wire [   C*PD_HAZ_W-1:0] sf_iss_hidx;
  wire [            C-1:0] mem_stop;

  // snoops, responses and the reverse table
  wire [            H-1:0] sf_snp_take;
  wire [            H-1:0] sf_srsp_bad;
  wire [H*PD_SNP_ID_W-1:0] sf_srsp_bad_id;
  wire [PD_SF_XLT_PIPES-1:0] sf_rev_req;
  wire [PD_SF_XLT_PIPES*PD_BLK_W-1:0] sf_rev_addr;
  wire [PD_SF_XLT_PIPES-1:0] map_rev_gnt;
  wire                     sf_to_vld;
  wire [            H-1:0] sf_to_hosts;
  wire [              6:0] sf_trk_count;
  wire [             15:0] csr_sf_tick;

  // memory returns
  wire [            C-1:0] mem_r_vld;
  wire [C*PD_AXI_ID_W-1:0] mem_r_rdid;
  wire [   C*PD_RID_W-1:0] mem_r_rid;
  wire [   C*PD_HAZ_W-1:0] mem_r_hidx;
  wire [            C-1:0] mem_r_epoch;
  wire [C*PD_DATA_W-1:0] mem_r_data;
  wire [            C-1:0] mem_r_poison;
  wire [            C-1:0] mem_r_corr;
  wire [            C-1:0] mem_r_drop;
  wire [            C-1:0] mem_r_drop_id;
  wire [            C-1:0] mem_r_drop_last;
  wire [            C-1:0] mem_b_vld;
  wire [   C*PD_RID_W-1:0] mem_b_rid;
  wire [   C*PD_HAZ_W-1:0] mem_b_hidx;
  wire [            C-1:0] mem_b_epoch;
  wire [            C-1:0] mem_b_err;
  wire [            C-1:0] mem_b_drop;
  wire [            C-1:0] mem_slot_free_vld;
  wire [C*PD_WSLOT_W-1:0] mem_slot_free;
  wire [            C-1:0] rsp_rdid_free_vld;
  wire [C*PD_AXI_ID_W-1:0] rsp_rdid_free;
  wire [            C-1:0] rsp_rd_retire_vld;
  wire [C*PD_SRC_W-1:0] rsp_rd_retire_src;

  // scrub write-back, error log sources and the background table ports
  wire [            C-1:0] mem_r_keep;
  wire [            C-1:0] haz_r_vld;
  wire [            C-1:0] qos_b_vld;
  wire [ C*PD_CLINE_W-1:0] mem_r_line;
  wire [ C*PD_CLINE_W-1:0] mem_b_line;
  wire [            C-1:0] bg_wb_vld;
  wire [        C*LDW-1:0] bg_wb_desc;
  wire [   C*PD_HAZ_W-1:0] bg_wb_hidx;
  wire [            C-1:0] haz_wb_take;
  wire [            C-1:0] mem_wb_rd_vld;
  wire [C*PD_SCRUB_SLOT_W-1:0] mem_wb_rd_slot;
  wire [C*PD_DATA_W-1:0] bg_wb_rd_data;
  wire                     bg_rev_req;
  wire [PD_BLK_W-1:0] bg_rev_addr;
  wire                     map_rev_bg_gnt;
  wire                     bg_xlt_vld;
  wire [PD_HOST_W-1:0] bg_xlt_host;
  wire [PD_PLINE_W-1:0] bg_xlt_dpa_line;
  wire                     dec_bg_xlt_vld;
  wire                     dec_bg_xlt_hit;
  wire [PD_HLINE_W-1:0] dec_bg_xlt_line;
  wire [            H-1:0] bg_err_event;
  wire                     bg_fm_event;

  // reverse translation for snoops
  wire [PD_SF_XLT_PIPES-1:0] sf_xlt_vld;
  wire [PD_SF_XLT_PIPES*PD_HOST_W-1:0] sf_xlt_host;
  wire [PD_SF_XLT_PIPES*PD_PLINE_W-1:0] sf_xlt_dpa_line;
  wire [PD_SF_XLT_PIPES-1:0] dec_xlt_vld;
  wire [PD_SF_XLT_PIPES-1:0] dec_xlt_hit;
  wire [PD_SF_XLT_PIPES*PD_HLINE_W-1:0] dec_xlt_line;

  // filter sweeps and reconfiguration events
  wire                     rcfg_sw_vld;
  wire [PD_BLK_W-1:0] rcfg_sw_block;
  wire                     rcfg_sw_host_only;
  wire [PD_HOST_W-1:0] rcfg_sw_host;
  wire                     sf_sw_busy;
  wire                     sf_sw_done;
  wire                     rcfg_release_done;
  wire                     rcfg_unshare_done;
  wire                     rcfg_dirty_add_done;

  // telemetry registers
  wire                     csr_tel_req;
  wire                     csr_tel_we;
  wire [              9:0] csr_tel_addr;
  wire [PD_APB_DATA_W-1:0] csr_tel_wdata;
  wire [PD_APB_STRB_W-1:0] csr_tel_strb;
  wire                     tel_csr_done;
  wire [PD_APB_DATA_W-1:0] tel_csr_rdata;
  wire                     tel_csr_err;

  // reset synchronizers
  pd_rst_sync u_core_rst_sync (
      .clk      (clk),
      .rst_in_n (rst_n),
      .rst_out_n(core_rst_n)
  );

  genvar h;
  genvar c;
  genvar x;

  generate
    for (h = 0; h < H; h = h + 1) begin : g_host

      pd_rst_sync u_port_rst_sync (
          .clk      (clk),
          .rst_in_n (host_rst_n[h] & rst_n),
          .rst_out_n(port_rst_n[h])
      );

      // slot release routed to the owning bank
      assign slot_free_vld[h*SLOT_SRCS+0] = mem_slot_free_vld[0] &&
          (mem_slot_free[0*PD_WSLOT_W+PD_SLOT_W+:PD_HOST_W] == h);
      assign slot_free_vld[h*SLOT_SRCS+1] = mem_slot_free_vld[1] &&
          (mem_slot_free[1*PD_WSLOT_W+PD_SLOT_W+:PD_HOST_W] == h);
      assign slot_free_vld[h*SLOT_SRCS+2] = map_slot_free_vld[h];
      assign slot_free[h*SLOT_FREE_W+0*PD_SLOT_W+:PD_SLOT_W] = mem_slot_free[0*PD_WSLOT_W+:PD_SLOT_W];
      assign slot_free[h*SLOT_FREE_W+1*PD_SLOT_W+:PD_SLOT_W] = mem_slot_free[1*PD_WSLOT_W+:PD_SLOT_W];
      assign slot_free[h*SLOT_FREE_W+2*PD_SLOT_W+:PD_SLOT_W] = map_slot_free[h*PD_SLOT_W+:PD_SLOT_W];

      pd_hin #(
          .HOST(h)
      ) u_hin (
          .clk             (clk),
          .rst_n           (core_rst_n),
          .port_rst_n      (port_rst_n[h]),
          .rcfg_init_done  (rcfg_init_done),
          .host_req_vld    (host_req_vld[h]),
          .host_req_op     (host_req_op[h*PD_OP_W+:PD_OP_W]),
          .host_req_tag    (host_req_tag[h*PD_TAG_W+:PD_TAG_W]),
          .host_req_addr   (host_req_addr[h*PD_HPA_W+:PD_HPA_W]),
          .host_req_data   (host_req_data[h*PD_DATA_W+:PD_DATA_W]),
          .host_req_mask   (host_req_mask[h*PD_MASK_W+:PD_MASK_W]),
          .host_snp_rsp_vld(host_snp_rsp_vld[h]),
          .host_snp_rsp_id (host_snp_rsp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W]),
          .host_cdt_ndc    (host_cdt_ndc[h*PD_CDT_W+:PD_CDT_W]),
          .host_cdt_dc     (host_cdt_dc[h*PD_CDT_W+:PD_CDT_W]),
          .host_cdt_snp    (host_cdt_snp[h*PD_CDT_W+:PD_CDT_W]),
          .host_ready      (host_ready[h]),
          .pd_cdt_req      (pd_cdt_req[h*PD_CDT_W+:PD_CDT_W]),
          .pd_cdt_wd       (pd_cdt_wd[h*PD_CDT_W+:PD_CDT_W]),
          .pd_cdt_snp_rsp  (pd_cdt_snp_rsp[h*PD_CDT_W+:PD_CDT_W]),
          .hin_req_vld     (hin_req_vld[h]),
          .hin_req_idx     (hin_req_idx[h*PD_TRK_W+:PD_TRK_W]),
          .hin_req_op      (hin_req_op[h*PD_OP_W+:PD_OP_W]),
          .hin_req_line    (hin_req_line[h*PD_HLINE_W+:PD_HLINE_W]),
          .hin_req_slot    (hin_req_slot[h*PD_SLOT_W+:PD_SLOT_W]),
          .hin_req_perr    (hin_req_perr[h]),
          .rcfg_hold       (rcfg_hold[h]),
          .qos_buf_pop     (qos_buf_pop[h*C+:C]),
          .map_drop        (map_err_vld[h]),
          .hin_wd_vld      (hin_wd_vld[h]),
          .hin_wd_slot     (hin_wd_slot[h*PD_SLOT_W+:PD_SLOT_W]),
          .hin_wd_data     (hin_wd_data[h*PD_DATA_W+:PD_DATA_W]),
          .hin_wd_mask     (hin_wd_mask[h*PD_MASK_W+:PD_MASK_W]),
          .slot_free_vld   (slot_free_vld[h*SLOT_SRCS+:SLOT_SRCS]),
          .slot_free       (slot_free[h*SLOT_FREE_W+:SLOT_FREE_W]),
          .rsp_dc_idx      (rsp_dc_idx[h*PD_TRK_W+:PD_TRK_W]),
          .rsp_ndc_idx     (rsp_ndc_idx[h*PD_TRK_W+:PD_TRK_W]),
          .hin_dc_tag      (hin_dc_tag[h*PD_TAG_W+:PD_TAG_W]),
          .hin_ndc_tag     (hin_ndc_tag[h*PD_TAG_W+:PD_TAG_W]),
          .rsp_dc_free     (rsp_dc_free[h]),
          .rsp_ndc_free    (rsp_ndc_free[h]),
          .hin_dc_cdt_ok   (hin_dc_cdt_ok[h]),
          .hin_ndc_cdt_ok  (hin_ndc_cdt_ok[h]),
          .hin_snp_cdt_ok  (hin_snp_cdt_ok[h]),
          .rsp_dc_take     (rsp_dc_take[h]),
          .rsp_ndc_take    (rsp_ndc_take[h]),
          .snp_take        (sf_snp_take[h]),
          .hin_port_rst    (hin_port_rst[h]),
          .hin_srsp_vld    (hin_srsp_vld[h]),
          .hin_srsp_id     (hin_srsp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W]),
          .sf_srsp_bad     (sf_srsp_bad[h]),
          .sf_srsp_bad_id  (sf_srsp_bad_id[h*PD_SNP_ID_W+:PD_SNP_ID_W]),
          .hin_perr_vld    (hin_perr_vld[h]),
          .hin_perr_kind   (hin_perr_kind[h*3+:3]),
          .hin_perr_tag    (hin_perr_tag[h*PD_TAG_W+:PD_TAG_W]),
          .hin_perr_lost   (hin_perr_lost[h])
      );

      pd_dec u_dec (
          .clk         (clk),
          .rst_n       (core_rst_n),
          .rcfg_dcfg   (rcfg_dcfg[h*4*PD_DCFG_W+:4*PD_DCFG_W]),
          .hin_req_vld (hin_req_vld[h]),
          .hin_req_idx (hin_req_idx[h*PD_TRK_W+:PD_TRK_W]),
          .hin_req_op  (hin_req_op[h*PD_OP_W+:PD_OP_W]),
          .hin_req_line(hin_req_line[h*PD_HLINE_W+:PD_HLINE_W]),
          .hin_req_slot(hin_req_slot[h*PD_SLOT_W+:PD_SLOT_W]),
          .hin_req_perr(hin_req_perr[h]),
          .dec_vld     (dec_vld[h]),
          .dec_idx     (dec_idx[h*PD_TRK_W+:PD_TRK_W]),
          .dec_op      (dec_op[h*PD_OP_W+:PD_OP_W]),
          .dec_slot    (dec_slot[h*PD_SLOT_W+:PD_SLOT_W]),
          .dec_perr    (dec_perr[h]),
          .dec_err     (dec_err[h]),
          .dec_dpa_line(dec_dpa_line[h*PD_PLINE_W+:PD_PLINE_W]),
          .dec_busy    (dec_busy[h])
      );
    end
  endgenerate

  // one reverse translation per snoop pipe
  generate
    for (x = 0; x < PD_SF_XLT_PIPES; x = x + 1) begin : g_dec_rev
      pd_dec_rev u_dec_rev (
          .clk            (clk),
          .rst_n          (core_rst_n),
          .rcfg_dcfg      (rcfg_dcfg),
          .sf_xlt_vld     (sf_xlt_vld[x]),
          .sf_xlt_host    (sf_xlt_host[x*PD_HOST_W+:PD_HOST_W]),
          .sf_xlt_dpa_line(sf_xlt_dpa_line[x*PD_PLINE_W+:PD_PLINE_W]),
          .dec_xlt_vld    (dec_xlt_vld[x]),
          .dec_xlt_hit    (dec_xlt_hit[x]),
          .dec_xlt_line   (dec_xlt_line[x*PD_HLINE_W+:PD_HLINE_W])
      );
    end
  endgenerate

  // the error log translates on a copy of its own, so snoops never wait for it
  pd_dec_rev u_dec_rev_bg (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .rcfg_dcfg      (rcfg_dcfg),
      .sf_xlt_vld     (bg_xlt_vld),
      .sf_xlt_host    (bg_xlt_host),
      .sf_xlt_dpa_line(bg_xlt_dpa_line),
      .dec_xlt_vld    (dec_bg_xlt_vld),
      .dec_xlt_hit    (dec_bg_xlt_hit),
      .dec_xlt_line   (dec_bg_xlt_line)
  );

  pd_wds u_wds (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .hin_wd_vld    (hin_wd_vld),
      .hin_wd_slot   (hin_wd_slot),
      .hin_wd_data   (hin_wd_data),
      .hin_wd_mask   (hin_wd_mask),
      .mem_wd_rd_vld (mem_wd_rd_vld),
      .mem_wd_rd_slot(mem_wd_rd_slot),
      .wds_wd_rd_gnt (wds_wd_rd_gnt),
      .wds_wd_rd_dvld(wds_wd_rd_dvld),
      .wds_wd_rd_data(wds_wd_rd_data),
      .wds_wd_rd_mask(wds_wd_rd_mask)
  );

  pd_map u_map (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .dec_vld          (dec_vld),
      .dec_idx          (dec_idx),
      .dec_op           (dec_op),
      .dec_slot         (dec_slot),
      .dec_perr         (dec_perr),
      .dec_err          (dec_err),
      .dec_dpa_line     (dec_dpa_line),
      .rcfg_chan_gran   (rcfg_chan_gran),
      .rcfg_epoch       (rcfg_epoch),
      .map_req_vld      (map_req_vld),
      .map_req_chan     (map_req_chan),
      .map_req_desc     (map_req_desc),
      .map_err_vld      (map_err_vld),
      .map_err_idx      (map_err_idx),
      .map_err_status   (map_err_status),
      .map_slot_free_vld(map_slot_free_vld),
      .map_slot_free    (map_slot_free),
      .map_busy         (map_busy),
      .rcfg_fwd_en      (rcfg_fwd_en),
      .rcfg_fwd_we      (rcfg_fwd_we),
      .rcfg_fwd_addr    (rcfg_fwd_addr),
      .rcfg_fwd_wdata   (rcfg_fwd_wdata),
      .map_fwd_rdata    (map_fwd_rdata),
      .rcfg_rev_en      (rcfg_rev_en),
      .rcfg_rev_we      (rcfg_rev_we),
      .rcfg_rev_addr    (rcfg_rev_addr),
      .rcfg_rev_wdata   (rcfg_rev_wdata),
      .map_rev_rdata    (map_rev_rdata),
      .map_rev_copy_rdata(map_rev_copy_rdata),
      .sf_rev_req       (sf_rev_req),
      .sf_rev_addr      (sf_rev_addr),
      .map_rev_gnt      (map_rev_gnt),
      .bg_rev_req       (bg_rev_req),
      .bg_rev_addr      (bg_rev_addr),
      .map_rev_bg_gnt   (map_rev_bg_gnt)
  );

  pd_qos u_qos (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .map_req_vld      (map_req_vld),
      .map_req_chan     (map_req_chan),
      .map_req_desc     (map_req_desc),
      .bg_req_vld       (bg_req_vld),
      .bg_req_chan      (bg_req_chan),
      .bg_req_desc      (bg_req_desc),
      .qos_bg_pop       (qos_bg_pop),
      .qos_gnt_vld      (qos_gnt_vld),
      .qos_gnt_desc     (qos_gnt_desc),
      .haz_stop         (haz_stop),
      .sf_pass_vld      (sf_pass_vld),
      .sf_pass_src      (sf_pass_src),
      .mem_b_vld        (qos_b_vld),
      .mem_b_rid        (mem_b_rid),
      .rsp_rd_retire_vld(rsp_rd_retire_vld),
      .rsp_rd_retire_src(rsp_rd_retire_src),
      .qos_buf_pop      (qos_buf_pop),
      .qos_load         (qos_load),
      .qos_reg_held     (qos_reg_held),
      .hin_port_rst     (hin_port_rst),
      .csr_qos_weight   (csr_qos_weight),
      .csr_qos_peak_int (csr_qos_peak_int),
      .csr_qos_peak_tol (csr_qos_peak_tol),
      .csr_qos_sust_int (csr_qos_sust_int),
      .csr_qos_sust_tol (csr_qos_sust_tol),
      .csr_qos_guar_int (csr_qos_guar_int),
      .csr_qos_guar_lim (csr_qos_guar_lim),
      .csr_qos_cap      (csr_qos_cap),
      .csr_qos_park     (csr_qos_park),
      .csr_qos_load_thr (csr_qos_load_thr)
  );

  generate
    for (c = 0; c < C; c = c + 1) begin : g_lane

      pd_haz u_haz (
          .clk           (clk),
          .rst_n         (core_rst_n),
          .qos_gnt_vld   (qos_gnt_vld[c]),
          .qos_gnt_desc  (qos_gnt_desc[c*LDW+:LDW]),
          .haz_stop      (haz_stop[c]),
          .haz_iss_vld   (haz_iss_vld[c]),
          .haz_iss_desc  (haz_iss_desc[c*LDW+:LDW]),
          .haz_iss_hidx  (haz_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .sf_stop       (sf_stop[c]),
          .haz_nxt_vld   (haz_nxt_vld[c]),
          .haz_nxt_shared(haz_nxt_shared[c]),
          .haz_nxt_line  (haz_nxt_line[c*PD_CLINE_W+:PD_CLINE_W]),
          .mem_r_vld     (haz_r_vld[c]),
          .mem_r_hidx    (mem_r_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .mem_b_vld     (mem_b_vld[c]),
          .mem_b_hidx    (mem_b_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .bg_wb_vld     (bg_wb_vld[c]),
          .bg_wb_desc    (bg_wb_desc[c*LDW+:LDW]),
          .bg_wb_hidx    (bg_wb_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .haz_wb_take   (haz_wb_take[c])
      );

      pd_mem #(
          .CHAN(c)
      ) u_mem (
          .clk              (clk),
          .rst_n            (core_rst_n),
          .sf_iss_vld       (sf_iss_vld[c]),
          .sf_iss_desc      (sf_iss_desc[c*LDW+:LDW]),
          .sf_iss_hidx      (sf_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .mem_stop         (mem_stop[c]),
          .axi_awvalid      (axi_awvalid[c]),
          .axi_awready      (axi_awready[c]),
          .axi_awid         (axi_awid[c*PD_AXI_ID_W+:PD_AXI_ID_W]),
          .axi_awaddr       (axi_awaddr[c*PD_AXI_ADDR_W+:PD_AXI_ADDR_W]),
          .axi_awlen        (axi_awlen[c*PD_AXI_LEN_W+:PD_AXI_LEN_W]),
          .axi_awsize       (axi_awsize[c*PD_AXI_SIZE_W+:PD_AXI_SIZE_W]),
          .axi_awburst      (axi_awburst[c*PD_AXI_BURST_W+:PD_AXI_BURST_W]),
          .axi_awcache      (axi_awcache[c*PD_AXI_CACHE_W+:PD_AXI_CACHE_W]),
          .axi_awprot       (axi_awprot[c*PD_AXI_PROT_W+:PD_AXI_PROT_W]),
          .axi_wvalid       (axi_wvalid[c]),
          .axi_wready       (axi_wready[c]),
          .axi_wdata        (axi_wdata[c*PD_DATA_W+:PD_DATA_W]),
          .axi_wstrb        (axi_wstrb[c*PD_MASK_W+:PD_MASK_W]),
          .axi_wlast        (axi_wlast[c]),
          .axi_bvalid       (axi_bvalid[c]),
          .axi_bready       (axi_bready[c]),
          .axi_bid          (axi_bid[c*PD_AXI_ID_W+:PD_AXI_ID_W]),
          .axi_bresp        (axi_bresp[c*PD_AXI_RESP_W+:PD_AXI_RESP_W]),
          .axi_arvalid      (axi_arvalid[c]),
          .axi_arready      (axi_arready[c]),
          .axi_arid         (axi_arid[c*PD_AXI_ID_W+:PD_AXI_ID_W]),
          .axi_araddr       (axi_araddr[c*PD_AXI_ADDR_W+:PD_AXI_ADDR_W]),
          .axi_arlen        (axi_arlen[c*PD_AXI_LEN_W+:PD_AXI_LEN_W]),
          .axi_arsize       (axi_arsize[c*PD_AXI_SIZE_W+:PD_AXI_SIZE_W]),
          .axi_arburst      (axi_arburst[c*PD_AXI_BURST_W+:PD_AXI_BURST_W]),
          .axi_arcache      (axi_arcache[c*PD_AXI_CACHE_W+:PD_AXI_CACHE_W]),
          .axi_arprot       (axi_arprot[c*PD_AXI_PROT_W+:PD_AXI_PROT_W]),
          .axi_rvalid       (axi_rvalid[c]),
          .axi_rready       (axi_rready[c]),
          .axi_rid          (axi_rid[c*PD_AXI_ID_W+:PD_AXI_ID_W]),
          .axi_rdata        (axi_rdata[c*PD_DATA_W+:PD_DATA_W]),
          .axi_rresp        (axi_rresp[c*PD_AXI_RESP_W+:PD_AXI_RESP_W]),
          .axi_rlast        (axi_rlast[c]),
          .axi_ruser        (axi_ruser[c*PD_AXI_USER_W+:PD_AXI_USER_W]),
          .mem_wd_rd_vld    (mem_wd_rd_vld[c]),
          .mem_wd_rd_slot   (mem_wd_rd_slot[c*PD_WSLOT_W+:PD_WSLOT_W]),
          .wds_wd_rd_gnt    (wds_wd_rd_gnt[c]),
          .wds_wd_rd_dvld   (wds_wd_rd_dvld[c]),
          .wds_wd_rd_data   (wds_wd_rd_data[c*PD_DATA_W+:PD_DATA_W]),
          .wds_wd_rd_mask   (wds_wd_rd_mask[c*PD_MASK_W+:PD_MASK_W]),
          .mem_r_vld        (mem_r_vld[c]),
          .mem_r_rdid       (mem_r_rdid[c*PD_AXI_ID_W+:PD_AXI_ID_W]),
          .mem_r_rid        (mem_r_rid[c*PD_RID_W+:PD_RID_W]),
          .mem_r_hidx       (mem_r_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .mem_r_epoch      (mem_r_epoch[c]),
          .mem_r_data       (mem_r_data[c*PD_DATA_W+:PD_DATA_W]),
          .mem_r_poison     (mem_r_poison[c]),
          .mem_r_corr       (mem_r_corr[c]),
          .mem_r_line       (mem_r_line[c*PD_CLINE_W+:PD_CLINE_W]),
          .mem_r_drop       (mem_r_drop[c]),
          .mem_r_drop_id    (mem_r_drop_id[c]),
          .mem_r_drop_last  (mem_r_drop_last[c]),
          .mem_b_vld        (mem_b_vld[c]),
          .mem_b_rid        (mem_b_rid[c*PD_RID_W+:PD_RID_W]),
          .mem_b_hidx       (mem_b_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .mem_b_epoch      (mem_b_epoch[c]),
          .mem_b_err        (mem_b_err[c]),
          .mem_b_line       (mem_b_line[c*PD_CLINE_W+:PD_CLINE_W]),
          .mem_b_drop       (mem_b_drop[c]),
          .mem_wb_rd_vld    (mem_wb_rd_vld[c]),
          .mem_wb_rd_slot   (mem_wb_rd_slot[c*PD_SCRUB_SLOT_W+:PD_SCRUB_SLOT_W]),
          .bg_wb_rd_data    (bg_wb_rd_data[c*PD_DATA_W+:PD_DATA_W]),
          .mem_slot_free_vld(mem_slot_free_vld[c]),
          .mem_slot_free    (mem_slot_free[c*PD_WSLOT_W+:PD_WSLOT_W]),
          .rsp_rdid_free_vld(rsp_rdid_free_vld[c]),
          .rsp_rdid_free    (rsp_rdid_free[c*PD_AXI_ID_W+:PD_AXI_ID_W])
      );
    end
  endgenerate

  pd_sf u_sf (
      .clk            (clk),
      .rcfg_sw_vld      (rcfg_sw_vld),
      .rcfg_sw_block    (rcfg_sw_block),
      .rcfg_sw_host_only(rcfg_sw_host_only),
      .rcfg_sw_host     (rcfg_sw_host),
      .sf_sw_busy       (sf_sw_busy),
      .sf_sw_done       (sf_sw_done),
      .rst_n          (core_rst_n),
      .haz_nxt_vld    (haz_nxt_vld),
      .haz_nxt_shared (haz_nxt_shared),
      .haz_nxt_line   (haz_nxt_line),
      .haz_iss_vld    (haz_iss_vld),
      .haz_iss_desc   (haz_iss_desc),
      .haz_iss_hidx   (haz_iss_hidx),
      .sf_stop        (sf_stop),
      .sf_iss_vld     (sf_iss_vld),
      .sf_iss_desc    (sf_iss_desc),
      .sf_iss_hidx    (sf_iss_hidx),
      .mem_stop       (mem_stop),
      .sf_pass_vld    (sf_pass_vld),
      .sf_pass_src    (sf_pass_src),
      .sf_snp_vld     (host_snp_vld),
      .sf_snp_id      (host_snp_id),
      .sf_snp_line    (host_snp_addr),
      .sf_snp_take    (sf_snp_take),
      .hin_snp_cdt_ok (hin_snp_cdt_ok),
      .hin_port_rst   (hin_port_rst),
      .host_ready     (host_ready),
      .hin_srsp_vld   (hin_srsp_vld),
      .hin_srsp_id    (hin_srsp_id),
      .sf_srsp_bad    (sf_srsp_bad),
      .sf_srsp_bad_id (sf_srsp_bad_id),
      .sf_rev_req     (sf_rev_req),
      .sf_rev_addr    (sf_rev_addr),
      .map_rev_gnt    (map_rev_gnt),
      .map_rev_rdata  ({map_rev_copy_rdata, map_rev_rdata}),
      .sf_xlt_vld     (sf_xlt_vld),
      .sf_xlt_host    (sf_xlt_host),
      .sf_xlt_dpa_line(sf_xlt_dpa_line),
      .dec_xlt_vld    (dec_xlt_vld),
      .dec_xlt_hit    (dec_xlt_hit),
      .dec_xlt_line   (dec_xlt_line),
      .csr_chan_gran  (rcfg_chan_gran),
      .csr_sf_tick    (csr_sf_tick),
      .sf_to_vld      (sf_to_vld),
      .sf_to_hosts    (sf_to_hosts),
      .sf_trk_count   (sf_trk_count)
  );

  pd_rsp u_rsp (
      .clk              (clk),
      .rst_n            (core_rst_n),
      .mem_r_vld        (mem_r_vld),
      .mem_r_rdid       (mem_r_rdid),
      .mem_r_rid        (mem_r_rid),
      .mem_r_hidx       (mem_r_hidx),
      .mem_r_epoch      (mem_r_epoch),
      .mem_r_data       (mem_r_data),
      .mem_r_poison     (mem_r_poison),
      .mem_r_corr       (mem_r_corr),
      .mem_b_vld        (mem_b_vld),
      .mem_b_rid        (mem_b_rid),
      .mem_b_hidx       (mem_b_hidx),
      .mem_b_epoch      (mem_b_epoch),
      .mem_b_err        (mem_b_err),
      .rsp_rdid_free_vld(rsp_rdid_free_vld),
      .rsp_rdid_free    (rsp_rdid_free),
      .rsp_rd_retire_vld(rsp_rd_retire_vld),
      .rsp_rd_retire_src(rsp_rd_retire_src),
      .map_err_vld      (map_err_vld),
      .map_err_idx      (map_err_idx),
      .map_err_status   (map_err_status),
      .rsp_dc_idx       (rsp_dc_idx),
      .rsp_ndc_idx      (rsp_ndc_idx),
      .hin_dc_tag       (hin_dc_tag),
      .hin_ndc_tag      (hin_ndc_tag),
      .rsp_dc_free      (rsp_dc_free),
      .rsp_ndc_free     (rsp_ndc_free),
      .hin_dc_cdt_ok    (hin_dc_cdt_ok),
      .hin_ndc_cdt_ok   (hin_ndc_cdt_ok),
      .rsp_dc_take      (rsp_dc_take),
      .rsp_ndc_take     (rsp_ndc_take),
      .hin_port_rst     (hin_port_rst),
      .host_ready       (host_ready),
      .qos_load         (qos_load),
      .host_ndc_vld     (host_ndc_vld),
      .host_ndc_tag     (host_ndc_tag),
      .host_ndc_status  (host_ndc_status),
      .host_dc_vld      (host_dc_vld),
      .host_dc_tag      (host_dc_tag),
      .host_dc_data     (host_dc_data),
      .host_dc_poison   (host_dc_poison),
      .host_dc_load     (host_dc_load)
  );

  // configuration
  wire         csr_rc_req;
  wire [  1:0] csr_rc_kind;
  wire [PD_APB_DATA_W-1:0] csr_rc_wdata;
  wire [PD_BLK_W-1:0] csr_tbl_index;
  wire [PD_HOST_W-1:0] csr_tbl_host;
  wire         csr_tbl_sel;
  wire         rcfg_rc_done;
  wire         rcfg_rc_err;
  wire [  3:0] rcfg_rc_code;
  wire [  3:0] rcfg_rc_index;
  wire [PD_APB_DATA_W-1:0] rcfg_rc_rdata;
  wire [ 20:0] rcfg_tbl_data1;
  wire [ 15:0] csr_dec_en;
  wire [ 47:0] csr_dec_ways;
  wire [ 47:0] csr_dec_gran;
  wire [ 63:0] csr_dec_pos;
  wire [383:0] csr_dec_base;
  wire [175:0] csr_dec_size;
  wire [159:0] csr_dec_dbase;
  wire [PD_CHAN_GRAN_W-1:0] csr_chan_gran;
  wire         rcfg_commit_busy;
  wire [  3:0] rcfg_queued;
  wire         rcfg_chan_lock;
  wire         rcfg_commit_done;
  wire [ 15:0] rcfg_epoch_cnt0;
  wire [ 15:0] rcfg_epoch_cnt1;
  wire         rcfg_share_busy;
  wire         rcfg_share_done;

  pd_csr u_csr (
      .clk             (clk),
      .rst_n           (core_rst_n),
      .apb_psel        (apb_psel),
      .apb_penable     (apb_penable),
      .apb_pwrite      (apb_pwrite),
      .apb_paddr       (apb_paddr),
      .apb_pwdata      (apb_pwdata),
      .apb_pstrb       (apb_pstrb),
      .apb_pprot       (apb_pprot),
      .apb_prdata      (apb_prdata),
      .apb_pready      (apb_pready),
      .apb_pslverr     (apb_pslverr),
      .instance_id     (instance_id),
      .host_ready      (host_ready),
      .hin_port_rst    (hin_port_rst),
      .hin_perr_vld    (hin_perr_vld),
      .hin_perr_kind   (hin_perr_kind),
      .hin_perr_tag    (hin_perr_tag),
      .hin_perr_lost   (hin_perr_lost),
      .bg_err_event    (bg_err_event),
      .bg_fm_event     (bg_fm_event),
      .rcfg_release_done(rcfg_release_done),
      .rcfg_unshare_done(rcfg_unshare_done),
      .rcfg_dirty_add_done(rcfg_dirty_add_done),
      .csr_tel_req     (csr_tel_req),
      .csr_tel_we      (csr_tel_we),
      .csr_tel_addr    (csr_tel_addr),
      .csr_tel_wdata   (csr_tel_wdata),
      .csr_tel_strb    (csr_tel_strb),
      .tel_csr_done    (tel_csr_done),
      .tel_csr_rdata   (tel_csr_rdata),
      .tel_csr_err     (tel_csr_err),
      .csr_bg_req      (csr_bg_req),
      .csr_bg_we       (csr_bg_we),
      .csr_bg_addr     (csr_bg_addr),
      .csr_bg_wdata    (csr_bg_wdata),
      .csr_bg_strb     (csr_bg_strb),
      .bg_csr_done     (bg_csr_done),
      .bg_csr_rdata    (bg_csr_rdata),
      .bg_csr_err      (bg_csr_err),
      .irq_host        (irq_host),
      .irq_fm          (irq_fm),
      .csr_qos_weight  (csr_qos_weight),
      .csr_qos_peak_int(csr_qos_peak_int),
      .csr_qos_peak_tol(csr_qos_peak_tol),
      .csr_qos_sust_int(csr_qos_sust_int),
      .csr_qos_sust_tol(csr_qos_sust_tol),
      .csr_qos_guar_int(csr_qos_guar_int),
      .csr_qos_guar_lim(csr_qos_guar_lim),
      .csr_qos_cap     (csr_qos_cap),
      .csr_qos_park    (csr_qos_park),
      .csr_qos_load_thr(csr_qos_load_thr),
      .csr_dec_en      (csr_dec_en),
      .csr_dec_ways    (csr_dec_ways),
      .csr_dec_gran    (csr_dec_gran),
      .csr_dec_pos     (csr_dec_pos),
      .csr_dec_base    (csr_dec_base),
      .csr_dec_size    (csr_dec_size),
      .csr_dec_dbase   (csr_dec_dbase),
      .csr_chan_gran   (csr_chan_gran),
      .csr_rc_req      (csr_rc_req),
      .csr_rc_kind     (csr_rc_kind),
      .csr_rc_wdata    (csr_rc_wdata),
      .csr_tbl_index   (csr_tbl_index),
      .csr_tbl_host    (csr_tbl_host),
      .csr_tbl_sel     (csr_tbl_sel),
      .rcfg_rc_done    (rcfg_rc_done),
      .rcfg_rc_err     (rcfg_rc_err),
      .rcfg_rc_code    (rcfg_rc_code),
      .rcfg_rc_index   (rcfg_rc_index),
      .rcfg_rc_rdata   (rcfg_rc_rdata),
      .rcfg_tbl_data1  (rcfg_tbl_data1),
      .rcfg_init_done  (rcfg_init_done),
      .rcfg_commit_busy(rcfg_commit_busy),
      .rcfg_queued     (rcfg_queued),
      .rcfg_chan_lock  (rcfg_chan_lock),
      .rcfg_commit_done(rcfg_commit_done),
      .rcfg_epoch      (rcfg_epoch),
      .rcfg_epoch_cnt0 (rcfg_epoch_cnt0),
      .rcfg_epoch_cnt1 (rcfg_epoch_cnt1),
      .rcfg_share_busy (rcfg_share_busy),
      .rcfg_share_done (rcfg_share_done),
      .sf_to_vld       (sf_to_vld),
      .sf_to_hosts     (sf_to_hosts),
      .sf_trk_count    (sf_trk_count),
      .csr_sf_tick     (csr_sf_tick)
  );

  // telemetry
  pd_tel u_tel (
      .clk            (clk),
      .rst_n          (core_rst_n),
      .hin_req_vld    (hin_req_vld),
      .hin_req_idx    (hin_req_idx),
      .hin_req_op     (hin_req_op),
      .rsp_dc_idx     (rsp_dc_idx),
      .host_dc_vld    (host_dc_vld),
      .host_dc_poison (host_dc_poison),
      .host_ndc_vld   (host_ndc_vld),
      .host_ndc_status(host_ndc_status),
      .qos_reg_held   (qos_reg_held),
      .hin_port_rst   (hin_port_rst),
      .sf_iss_vld     (sf_iss_vld),
      .sf_iss_desc    (sf_iss_desc),
      .csr_tel_req    (csr_tel_req),
      .csr_tel_we     (csr_tel_we),
      .csr_tel_addr   (csr_tel_addr),
      .csr_tel_wdata  (csr_tel_wdata),
      .csr_tel_strb   (csr_tel_strb),
      .tel_csr_done   (tel_csr_done),
      .tel_csr_rdata  (tel_csr_rdata),
      .tel_csr_err    (tel_csr_err)
  );

  // background unit
  pd_bg u_bg (
      .clk           (clk),
      .rst_n         (core_rst_n),
      .rcfg_san_vld  (rcfg_san_vld),
      .rcfg_san_block(rcfg_san_block),
      .rcfg_epoch    (rcfg_epoch),
      .bg_san_busy   (bg_san_busy),
      .bg_san_done   (bg_san_done),
      .bg_req_vld    (bg_req_vld),
      .bg_req_chan   (bg_req_chan),
      .bg_req_desc   (bg_req_desc),
      .qos_bg_pop    (qos_bg_pop),
      .csr_chan_gran (rcfg_chan_gran),
      .mem_r_vld     (mem_r_vld),
      .mem_r_rid     (mem_r_rid),
      .mem_r_hidx    (mem_r_hidx),
      .mem_r_line    (mem_r_line),
      .mem_r_data    (mem_r_data),
      .mem_r_poison  (mem_r_poison),
      .mem_r_corr    (mem_r_corr),
      .mem_r_drop    (mem_r_drop),
      .mem_r_drop_id (mem_r_drop_id),
      .mem_r_drop_last(mem_r_drop_last),
      .mem_b_vld     (mem_b_vld),
      .mem_b_rid     (mem_b_rid),
      .mem_b_line    (mem_b_line),
      .mem_b_err     (mem_b_err),
      .mem_b_drop    (mem_b_drop),
      .bg_wb_vld     (bg_wb_vld),
      .bg_wb_desc    (bg_wb_desc),
      .bg_wb_hidx    (bg_wb_hidx),
      .haz_wb_take   (haz_wb_take),
      .mem_wb_rd_vld (mem_wb_rd_vld),
      .mem_wb_rd_slot(mem_wb_rd_slot),
      .bg_wb_rd_data (bg_wb_rd_data),
      .bg_rev_req    (bg_rev_req),
      .bg_rev_addr   (bg_rev_addr),
      .map_rev_bg_gnt(map_rev_bg_gnt),
      .map_rev_rdata (map_rev_rdata),
      .bg_xlt_vld    (bg_xlt_vld),
      .bg_xlt_host   (bg_xlt_host),
      .bg_xlt_dpa_line(bg_xlt_dpa_line),
      .dec_bg_xlt_vld(dec_bg_xlt_vld),
      .dec_bg_xlt_hit(dec_bg_xlt_hit),
      .dec_bg_xlt_line(dec_bg_xlt_line),
      .sf_to_vld     (sf_to_vld),
      .sf_to_hosts   (sf_to_hosts),
      .bg_err_event  (bg_err_event),
      .bg_fm_event   (bg_fm_event),
      .csr_bg_req    (csr_bg_req),
      .csr_bg_we     (csr_bg_we),
      .csr_bg_addr   (csr_bg_addr),
      .csr_bg_wdata  (csr_bg_wdata),
      .csr_bg_strb   (csr_bg_strb),
      .bg_csr_done   (bg_csr_done),
      .bg_csr_rdata  (bg_csr_rdata),
      .bg_csr_err    (bg_csr_err)
  );

  // A scrub read returned corrected keeps its hazard entry until its
  // write-back's response, and the write-back was never granted, so its
  // response releases no cap count.
  generate
    for (c = 0; c < C; c = c + 1) begin : g_scrub_gate
      assign mem_r_keep[c] = mem_r_vld[c] && mem_r_corr[c] && !mem_r_poison[c] &&
          (mem_r_rid[c*PD_RID_W+PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_BG) &&
          mem_r_rid[c*PD_RID_W+PD_LD_IDX_LSB+PD_IDX_SCRUB];
      assign haz_r_vld[c] = mem_r_vld[c] && !mem_r_keep[c];
      assign qos_b_vld[c] = mem_b_vld[c] &&
          !((mem_b_rid[c*PD_RID_W+PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_BG) &&
            mem_b_rid[c*PD_RID_W+PD_LD_IDX_LSB+PD_IDX_SCRUB]);
    end
  endgenerate

  // the epoch counters see host requests only
  wire [C-1:0] mem_r_host;
  wire [C-1:0] mem_b_host;

  generate
    for (c = 0; c < C; c = c + 1) begin : g_epoch_src
      assign mem_r_host[c] = mem_r_vld[c] &&
          (mem_r_rid[c*PD_RID_W+PD_LD_SRC_LSB+:PD_SRC_W] != PD_SRC_BG);
      assign mem_b_host[c] = mem_b_vld[c] &&
          (mem_b_rid[c*PD_RID_W+PD_LD_SRC_LSB+:PD_SRC_W] != PD_SRC_BG);
    end
  endgenerate

  pd_rcfg u_rcfg (
      .clk             (clk),
      .rcfg_sw_vld      (rcfg_sw_vld),
      .rcfg_sw_block    (rcfg_sw_block),
      .rcfg_sw_host_only(rcfg_sw_host_only),
      .rcfg_sw_host     (rcfg_sw_host),
      .sf_sw_busy       (sf_sw_busy),
      .sf_sw_done       (sf_sw_done),
      .rcfg_release_done(rcfg_release_done),
      .rcfg_unshare_done(rcfg_unshare_done),
      .rcfg_dirty_add_done(rcfg_dirty_add_done),
      .rcfg_san_vld    (rcfg_san_vld),
      .rcfg_san_block  (rcfg_san_block),
      .bg_san_busy     (bg_san_busy),
      .bg_san_done     (bg_san_done),
      .rst_n           (core_rst_n),
      .csr_rc_req      (csr_rc_req),
      .csr_rc_kind     (csr_rc_kind),
      .csr_rc_wdata    (csr_rc_wdata),
      .csr_tbl_index   (csr_tbl_index),
      .csr_tbl_host    (csr_tbl_host),
      .csr_tbl_sel     (csr_tbl_sel),
      .rcfg_rc_done    (rcfg_rc_done),
      .rcfg_rc_err     (rcfg_rc_err),
      .rcfg_rc_code    (rcfg_rc_code),
      .rcfg_rc_index   (rcfg_rc_index),
      .rcfg_rc_rdata   (rcfg_rc_rdata),
      .rcfg_tbl_data1  (rcfg_tbl_data1),
      .csr_dec_en      (csr_dec_en),
      .csr_dec_ways    (csr_dec_ways),
      .csr_dec_gran    (csr_dec_gran),
      .csr_dec_pos     (csr_dec_pos),
      .csr_dec_base    (csr_dec_base),
      .csr_dec_size    (csr_dec_size),
      .csr_dec_dbase   (csr_dec_dbase),
      .csr_chan_gran   (csr_chan_gran),
      .rcfg_init_done  (rcfg_init_done),
      .rcfg_commit_busy(rcfg_commit_busy),
      .rcfg_queued     (rcfg_queued),
      .rcfg_chan_lock  (rcfg_chan_lock),
      .rcfg_commit_done(rcfg_commit_done),
      .rcfg_epoch_cnt0 (rcfg_epoch_cnt0),
      .rcfg_epoch_cnt1 (rcfg_epoch_cnt1),
      .rcfg_share_busy (rcfg_share_busy),
      .rcfg_share_done (rcfg_share_done),
      .rcfg_hold       (rcfg_hold),
      .rcfg_dcfg       (rcfg_dcfg),
      .rcfg_chan_gran  (rcfg_chan_gran),
      .rcfg_epoch      (rcfg_epoch),
      .dec_busy        (dec_busy),
      .map_busy        (map_busy),
      .map_req_vld     (map_req_vld),
      .map_req_desc    (map_req_desc),
      .mem_r_vld       (mem_r_host),
      .mem_r_epoch     (mem_r_epoch),
      .mem_b_vld       (mem_b_host),
      .mem_b_epoch     (mem_b_epoch),
      .rcfg_fwd_en     (rcfg_fwd_en),
      .rcfg_fwd_we     (rcfg_fwd_we),
      .rcfg_fwd_addr   (rcfg_fwd_addr),
      .rcfg_fwd_wdata  (rcfg_fwd_wdata),
      .map_fwd_rdata   (map_fwd_rdata),
      .rcfg_rev_en     (rcfg_rev_en),
      .rcfg_rev_we     (rcfg_rev_we),
      .rcfg_rev_addr   (rcfg_rev_addr),
      .rcfg_rev_wdata  (rcfg_rev_wdata),
      .map_rev_rdata   (map_rev_rdata)
  );

endmodule
