module pd_top_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] host_rst_n,
    input logic [3:0] port_rst_n,
    input logic [3:0] host_ready,
    input logic [7:0] pd_cdt_req,
    input logic [7:0] pd_cdt_wd,
    input logic [7:0] pd_cdt_snp_rsp,
    input logic [3:0] host_ndc_vld,
    input logic [3:0] host_dc_vld,
    input logic [3:0] host_snp_vld,
    input logic [3:0] rsp_dc_vld_q,
    input logic [3:0] rsp_ndc_vld,
    input logic [3:0] sf_snp_take
);

  // the synchronizers are cleared at the first edge with rst_n low
  logic armed_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n) armed_q <= 1'b1;
  end

  for (genvar h = 0; h < 4; h++) begin : g_port
    logic in_rst;
    logic out_vld;
    assign in_rst  = !host_rst_n[h] || !port_rst_n[h];
    assign out_vld = host_ndc_vld[h] || host_dc_vld[h] || host_snp_vld[h];

    // nothing leaves a port whose reset or synchronized reset is active
    a_rst_no_out :
    assert property (@(posedge clk) disable iff (!armed_q) in_rst |-> !out_vld);
    a_rst_not_ready :
    assert property (@(posedge clk) disable iff (!armed_q) in_rst |-> !host_ready[h]);
    a_rst_no_cdt :
    assert property (@(posedge clk) disable iff (!armed_q)
        in_rst |-> pd_cdt_req[h*2+:2] == 2'd0 && pd_cdt_wd[h*2+:2] == 2'd0 &&
        pd_cdt_snp_rsp[h*2+:2] == 2'd0);
    a_out_when_ready :
    assert property (@(posedge clk) disable iff (!armed_q) out_vld |-> host_ready[h]);

    // a completion or snoop already loaded when the reset began
    c_dc_held_back :
    cover property (@(posedge clk) disable iff (!rst_n) rsp_dc_vld_q[h] && !host_ready[h]);
    c_ndc_held_back :
    cover property (@(posedge clk) disable iff (!rst_n) rsp_ndc_vld[h] && !host_ready[h]);
    c_snp_held_back :
    cover property (@(posedge clk) disable iff (!rst_n) $past(sf_snp_take[h]) && !host_ready[h]);
  end

endmodule

bind pd_top pd_top_sva u_pd_top_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .host_rst_n    (host_rst_n),
    .port_rst_n    (port_rst_n),
    .host_ready    (host_ready),
    .pd_cdt_req    (pd_cdt_req),
    .pd_cdt_wd     (pd_cdt_wd),
    .pd_cdt_snp_rsp(pd_cdt_snp_rsp),
    .host_ndc_vld  (host_ndc_vld),
    .host_dc_vld   (host_dc_vld),
    .host_snp_vld  (host_snp_vld),
    .rsp_dc_vld_q  (u_rsp.dc_vld_q),
    .rsp_ndc_vld   (u_rsp.ndc_vld),
    .sf_snp_take   (sf_snp_take)
);
