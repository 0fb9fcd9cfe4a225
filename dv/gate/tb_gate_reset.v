`timescale 1ns / 1ps

module tb_gate_reset;

  localparam RESET_CYCLES = 16;
  localparam HOST_RESET_LAG = 8;
  localparam CONTROL_W = 4 + 3 * 8 + 3 * 4 + 5 * 2 + 1 + 4 + 1;

  reg clk;
  reg rst_n;
  reg [3:0] host_rst_n;
  integer check_cycles;

  wire [3:0] host_ready;
  wire [7:0] pd_cdt_req;
  wire [7:0] pd_cdt_wd;
  wire [7:0] pd_cdt_snp_rsp;
  wire [3:0] host_ndc_vld;
  wire [3:0] host_dc_vld;
  wire [3:0] host_snp_vld;
  wire [1:0] axi_awvalid;
  wire [1:0] axi_wvalid;
  wire [1:0] axi_bready;
  wire [1:0] axi_arvalid;
  wire [1:0] axi_rready;
  wire apb_pready;
  wire [3:0] irq_host;
  wire irq_fm;

  // the netlist starts from X, every input is idle and known
  pd_top dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .host_rst_n      (host_rst_n),
      .instance_id     (2'd0),
      .host_req_vld    (4'd0),
      .host_req_op     (8'd0),
      .host_req_tag    (64'd0),
      .host_req_addr   (208'd0),
      .host_req_data   (2048'd0),
      .host_req_mask   (256'd0),
      .host_snp_rsp_vld(4'd0),
      .host_snp_rsp_id (24'd0),
      .host_cdt_ndc    (8'd0),
      .host_cdt_dc     (8'd0),
      .host_cdt_snp    (8'd0),
      .host_ready      (host_ready),
      .pd_cdt_req      (pd_cdt_req),
      .pd_cdt_wd       (pd_cdt_wd),
      .pd_cdt_snp_rsp  (pd_cdt_snp_rsp),
      .host_ndc_vld    (host_ndc_vld),
      .host_ndc_tag    (),
      .host_ndc_status (),
      .host_dc_vld     (host_dc_vld),
      .host_dc_tag     (),
      .host_dc_data    (),
      .host_dc_poison  (),
      .host_dc_load    (),
      .host_snp_vld    (host_snp_vld),
      .host_snp_id     (),
      .host_snp_addr   (),
      .axi_awvalid     (axi_awvalid),
      .axi_awready     (2'b00),
      .axi_awid        (),
      .axi_awaddr      (),
      .axi_awlen       (),
      .axi_awsize      (),
      .axi_awburst     (),
      .axi_awcache     (),
      .axi_awprot      (),
      .axi_wvalid      (axi_wvalid),
      .axi_wready      (2'b00),
      .axi_wdata       (),
      .axi_wstrb       (),
      .axi_wlast       (),
      .axi_bvalid      (2'b00),
      .axi_bready      (axi_bready),
      .axi_bid         (16'd0),
      .axi_bresp       (4'd0),
      .axi_arvalid     (axi_arvalid),
      .axi_arready     (2'b00),
      .axi_arid        (),
      .axi_araddr      (),
      .axi_arlen       (),
      .axi_arsize      (),
      .axi_arburst     (),
      .axi_arcache     (),
      .axi_arprot      (),
      .axi_rvalid      (2'b00),
      .axi_rready      (axi_rready),
      .axi_rid         (16'd0),
      .axi_rdata       (1024'd0),
      .axi_rresp       (4'd0),
      .axi_rlast       (2'b00),
      .axi_ruser       (2'b00),
      .apb_psel        (1'b0),
      .apb_penable     (1'b0),
      .apb_pwrite      (1'b0),
      .apb_paddr       (16'd0),
      .apb_pwdata      (32'd0),
      .apb_pstrb       (4'd0),
      .apb_pprot       (3'd0),
      .apb_prdata      (),
      .apb_pready      (apb_pready),
      .apb_pslverr     (),
      .irq_host        (irq_host),
      .irq_fm          (irq_fm)
  );

  wire [CONTROL_W-1:0] control = {
    host_ready,
    pd_cdt_req,
    pd_cdt_wd,
    pd_cdt_snp_rsp,
    host_ndc_vld,
    host_dc_vld,
    host_snp_vld,
    axi_awvalid,
    axi_wvalid,
    axi_bready,
    axi_arvalid,
    axi_rready,
    apb_pready,
    irq_host,
    irq_fm
  };

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  integer cycle;
  integer bad_cycles;
  integer ready_cycle;
  integer reported;

  // Outputs are sampled on the falling edge, half a cycle after the
  // registers that drive them have settled.
  initial begin
    if (!$value$plusargs("cycles=%d", check_cycles)) begin
      check_cycles = 3000;
    end
    rst_n = 1'b0;
    host_rst_n = 4'h0;
    bad_cycles = 0;
    ready_cycle = -1;
    reported = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    repeat (HOST_RESET_LAG) @(posedge clk);
    host_rst_n = 4'hf;
  end

  initial begin
    @(posedge rst_n);
    for (cycle = 0; cycle < check_cycles; cycle = cycle + 1) begin
      @(negedge clk);
      if (^control === 1'bx) begin
        bad_cycles = bad_cycles + 1;
        if (reported < 20) begin
          reported = reported + 1;
          $display("cycle %0d after reset: unknown control output", cycle);
          $display("  host_ready %b cdt_req %b cdt_wd %b cdt_snp_rsp %b", host_ready, pd_cdt_req,
                   pd_cdt_wd, pd_cdt_snp_rsp);
          $display("  ndc_vld %b dc_vld %b snp_vld %b", host_ndc_vld, host_dc_vld, host_snp_vld);
          $display("  awvalid %b wvalid %b bready %b arvalid %b rready %b", axi_awvalid,
                   axi_wvalid, axi_bready, axi_arvalid, axi_rready);
          $display("  pready %b irq_host %b irq_fm %b", apb_pready, irq_host, irq_fm);
        end
      end
      if (ready_cycle < 0 && host_ready === 4'hf) begin
        ready_cycle = cycle;
      end
    end
    $display("gate reset check: %0d control outputs over %0d cycles, %0d cycles with an unknown",
             CONTROL_W, check_cycles, bad_cycles);
    if (ready_cycle < 0) begin
      $display("gate reset check: host_ready never rose on every port");
    end else begin
      $display("gate reset check: host_ready on every port from cycle %0d", ready_cycle);
    end
    if (bad_cycles == 0 && ready_cycle >= 0) begin
      $display("GATE RESET PASS");
    end else begin
      $display("GATE RESET FAIL");
    end
    $finish;
  end

endmodule
