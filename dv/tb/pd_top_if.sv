interface pd_top_if (
    input logic clk
);

  // clock, resets, strap, interrupts
  logic         rst_n;
  logic [3:0]   host_rst_n;
  logic [1:0]   instance_id;
  logic [3:0]   irq_host;
  logic         irq_fm;

  // host ports, inbound
  logic [3:0]   host_req_vld;
  logic [7:0]   host_req_op;
  logic [63:0]  host_req_tag;
  logic [207:0] host_req_addr;
  logic [2047:0] host_req_data;
  logic [255:0] host_req_mask;
  logic [3:0]   host_snp_rsp_vld;
  logic [23:0]  host_snp_rsp_id;
  logic [7:0]   host_cdt_ndc;
  logic [7:0]   host_cdt_dc;
  logic [7:0]   host_cdt_snp;

  // host ports, outbound
  logic [3:0]   host_ready;
  logic [7:0]   pd_cdt_req;
  logic [7:0]   pd_cdt_wd;
  logic [7:0]   pd_cdt_snp_rsp;
  logic [3:0]   host_ndc_vld;
  logic [63:0]  host_ndc_tag;
  logic [7:0]   host_ndc_status;
  logic [3:0]   host_dc_vld;
  logic [63:0]  host_dc_tag;
  logic [2047:0] host_dc_data;
  logic [3:0]   host_dc_poison;
  logic [7:0]   host_dc_load;
  logic [3:0]   host_snp_vld;
  logic [23:0]  host_snp_id;
  logic [183:0] host_snp_addr;

  // axi write address
  logic [1:0]   axi_awvalid;
  logic [1:0]   axi_awready;
  logic [15:0]  axi_awid;
  logic [79:0]  axi_awaddr;
  logic [15:0]  axi_awlen;
  logic [5:0]   axi_awsize;
  logic [3:0]   axi_awburst;
  logic [7:0]   axi_awcache;
  logic [5:0]   axi_awprot;

  // axi write data
  logic [1:0]   axi_wvalid;
  logic [1:0]   axi_wready;
  logic [1023:0] axi_wdata;
  logic [127:0] axi_wstrb;
  logic [1:0]   axi_wlast;

  // axi write response
  logic [1:0]   axi_bvalid;
  logic [1:0]   axi_bready;
  logic [15:0]  axi_bid;
  logic [3:0]   axi_bresp;

  // axi read address
  logic [1:0]   axi_arvalid;
  logic [1:0]   axi_arready;
  logic [15:0]  axi_arid;
  logic [79:0]  axi_araddr;
  logic [15:0]  axi_arlen;
  logic [5:0]   axi_arsize;
  logic [3:0]   axi_arburst;
  logic [7:0]   axi_arcache;
  logic [5:0]   axi_arprot;

  // axi read data
  logic [1:0]   axi_rvalid;
  logic [1:0]   axi_rready;
  logic [15:0]  axi_rid;
  logic [1023:0] axi_rdata;
  logic [3:0]   axi_rresp;
  logic [1:0]   axi_rlast;
  logic [1:0]   axi_ruser;

  // apb
  logic         apb_psel;
  logic         apb_penable;
  logic         apb_pwrite;
  logic [15:0]  apb_paddr;
  logic [31:0]  apb_pwdata;
  logic [3:0]   apb_pstrb;
  logic [2:0]   apb_pprot;
  logic [31:0]  apb_prdata;
  logic         apb_pready;
  logic         apb_pslverr;

  // testbench backdoor into the reverse table
  logic [2047:0] backdoor_free;
  logic         backdoor_go;

endinterface
