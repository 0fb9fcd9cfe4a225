`timescale 1ns / 1ps

module tb_top;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  pd_top_if vif (.clk(clk));

  pd_top dut (
      .clk             (clk),
      .rst_n           (vif.rst_n),
      .host_rst_n      (vif.host_rst_n),
      .instance_id     (vif.instance_id),
      .irq_host        (vif.irq_host),
      .irq_fm          (vif.irq_fm),
      .host_req_vld    (vif.host_req_vld),
      .host_req_op     (vif.host_req_op),
      .host_req_tag    (vif.host_req_tag),
      .host_req_addr   (vif.host_req_addr),
      .host_req_data   (vif.host_req_data),
      .host_req_mask   (vif.host_req_mask),
      .host_snp_rsp_vld(vif.host_snp_rsp_vld),
      .host_snp_rsp_id (vif.host_snp_rsp_id),
      .host_cdt_ndc    (vif.host_cdt_ndc),
      .host_cdt_dc     (vif.host_cdt_dc),
      .host_cdt_snp    (vif.host_cdt_snp),
      .host_ready      (vif.host_ready),
      .pd_cdt_req      (vif.pd_cdt_req),
      .pd_cdt_wd       (vif.pd_cdt_wd),
      .pd_cdt_snp_rsp  (vif.pd_cdt_snp_rsp),
      .host_ndc_vld    (vif.host_ndc_vld),
      .host_ndc_tag    (vif.host_ndc_tag),
      .host_ndc_status (vif.host_ndc_status),
      .host_dc_vld     (vif.host_dc_vld),
      .host_dc_tag     (vif.host_dc_tag),
      .host_dc_data    (vif.host_dc_data),
      .host_dc_poison  (vif.host_dc_poison),
      .host_dc_load    (vif.host_dc_load),
      .host_snp_vld    (vif.host_snp_vld),
      .host_snp_id     (vif.host_snp_id),
      .host_snp_addr   (vif.host_snp_addr),
      .axi_awvalid     (vif.axi_awvalid),
      .axi_awready     (vif.axi_awready),
      .axi_awid        (vif.axi_awid),
      .axi_awaddr      (vif.axi_awaddr),
      .axi_awlen       (vif.axi_awlen),
      .axi_awsize      (vif.axi_awsize),
      .axi_awburst     (vif.axi_awburst),
      .axi_awcache     (vif.axi_awcache),
      .axi_awprot      (vif.axi_awprot),
      .axi_wvalid      (vif.axi_wvalid),
      .axi_wready      (vif.axi_wready),
      .axi_wdata       (vif.axi_wdata),
      .axi_wstrb       (vif.axi_wstrb),
      .axi_wlast       (vif.axi_wlast),
      .axi_bvalid      (vif.axi_bvalid),
      .axi_bready      (vif.axi_bready),
      .axi_bid         (vif.axi_bid),
      .axi_bresp       (vif.axi_bresp),
      .axi_arvalid     (vif.axi_arvalid),
      .axi_arready     (vif.axi_arready),
      .axi_arid        (vif.axi_arid),
      .axi_araddr      (vif.axi_araddr),
      .axi_arlen       (vif.axi_arlen),
      .axi_arsize      (vif.axi_arsize),
      .axi_arburst     (vif.axi_arburst),
      .axi_arcache     (vif.axi_arcache),
      .axi_arprot      (vif.axi_arprot),
      .axi_rvalid      (vif.axi_rvalid),
      .axi_rready      (vif.axi_rready),
      .axi_rid         (vif.axi_rid),
      .axi_rdata       (vif.axi_rdata),
      .axi_rresp       (vif.axi_rresp),
      .axi_rlast       (vif.axi_rlast),
      .axi_ruser       (vif.axi_ruser),
      .apb_psel        (vif.apb_psel),
      .apb_penable     (vif.apb_penable),
      .apb_pwrite      (vif.apb_pwrite),
      .apb_paddr       (vif.apb_paddr),
      .apb_pwdata      (vif.apb_pwdata),
      .apb_pstrb       (vif.apb_pstrb),
      .apb_pprot       (vif.apb_pprot),
      .apb_prdata      (vif.apb_prdata),
      .apb_pready      (vif.apb_pready),
      .apb_pslverr     (vif.apb_pslverr)
  );

  // test-only backdoor that marks pool blocks free in both copies of the reverse table, because
  // sanitizing a dirty block takes over two million cycles
`ifndef PD_GATE
  always @(vif.backdoor_go)
    for (int b = 0; b < 2048; b++)
      if (vif.backdoor_free[b] === 1'b1) begin
        dut.u_map.u_rev_ram.g_flop.mem_q[b][2:0]  = 3'd0;
        dut.u_map.u_rev_copy.g_flop.mem_q[b][2:0] = 3'd0;
      end
`else
  // In the netlist the table is two macro tiles, and the state field sits in the low bits of the
  // first. The path follows the flow's flattened instance names.
  always @(vif.backdoor_go)
    for (int b = 0; b < 2048; b++)
      if (vif.backdoor_free[b] === 1'b1) begin
        dut.\u_map.u_rev_ram.g_macro.g_row[0].g_col[0].u_tile .\g_2048x39.u_macro .u_model.mem[b][2:0] = 3'd0;
        dut.\u_map.u_rev_copy.g_macro.g_row[0].g_col[0].u_tile .\g_2048x39.u_macro .u_model.mem[b][2:0] = 3'd0;
      end
`endif

  initial begin
    pd_tb_pkg::pd_tests tests;
    tests = new(vif);
    tests.run();
  end

endmodule
