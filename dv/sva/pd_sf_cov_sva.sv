module pd_sf_lane_cov_sva (
    clk,
    rst_n,
    req_vld_s2,
    rd_s2,
    wr_s2,
    line_s2,
    same_set_s2,
    host_s2,
    install_s2,
    match,
    match_id,
    any_free,
    rd_evict,
    alloc_mask,
    rd_install,
    wr_owner,
    wr_alloc,
    trk_free_id,
    trk_rel_vld,
    trk_rel_id
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int E = PD_TRK_ENTRIES;
  localparam int H = PD_HOSTS;
  localparam int ID_W = PD_TRK_ID_W;

  input logic clk;
  input logic rst_n;
  input logic req_vld_s2;
  input logic rd_s2;
  input logic wr_s2;
  input logic [PD_CLINE_W-1:0] line_s2;
  input logic same_set_s2;
  input logic [H-1:0] host_s2;
  input logic [H-1:0] install_s2;
  input logic match;
  input logic [ID_W-1:0] match_id;
  input logic any_free;
  input logic rd_evict;
  input logic [H-1:0] alloc_mask;
  input logic rd_install;
  input logic wr_owner;
  input logic wr_alloc;
  input logic [ID_W-1:0] trk_free_id;
  input logic trk_rel_vld;
  input logic [ID_W-1:0] trk_rel_id;

  // tracker entries this lane took for an eviction
  logic [E-1:0] evict_q;
  logic [H-1:0] evict_hosts_q[E];
  logic read_q;
  logic [PD_CLINE_W-1:0] line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_q <= '0;
      read_q  <= 1'b0;
    end else begin
      if (trk_rel_vld) evict_q[trk_rel_id] <= 1'b0;
      if (rd_evict) evict_q[trk_free_id] <= 1'b1;
      read_q <= req_vld_s2 && rd_s2;
    end
  end

  always_ff @(posedge clk) line_q <= line_s2;

  always_ff @(posedge clk) if (rd_evict) evict_hosts_q[trk_free_id] <= alloc_mask;

  logic same_set_reads;
  assign same_set_reads = req_vld_s2 && rd_s2 && same_set_s2 && read_q && (line_s2 != line_q);

  c_same_set_reads :
  cover property (@(posedge clk) disable iff (!rst_n) same_set_reads && any_free);

  c_same_set_reads_full :
  cover property (@(posedge clk) disable iff (!rst_n) same_set_reads && !any_free);

  // a write re-injected after its read finds the eviction of its line pending
  c_write_meets_evict :
  cover property (@(posedge clk) disable iff (!rst_n) req_vld_s2 && wr_s2 && match && evict_q[match_id]);

  // the writer is one of the holders that the eviction snoops
  c_evict_own_write :
  cover property (@(posedge clk) disable iff (!rst_n)
    req_vld_s2 && wr_s2 && match && evict_q[match_id] && |(evict_hosts_q[match_id] & host_s2));

  c_owner_snooped :
  cover property (@(posedge clk) disable iff (!rst_n) wr_owner && wr_alloc);

  c_owner_installed :
  cover property (@(posedge clk) disable iff (!rst_n) rd_install && |(install_s2 & ~host_s2));

endmodule

module pd_sf_trk_cov_sva (
    clk,
    rst_n,
    lane_alloc_vld,
    trk_free_id,
    trk_rel_vld,
    trk_rel_id,
    wr_q,
    hin_port_rst,
    hin_srsp_vld,
    hin_srsp_id,
    sf_srsp_bad,
    sf_srsp_bad_id,
    sf_to_vld,
    sf_to_hosts,
    snp_send,
    snp_send_id
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int E = PD_TRK_ENTRIES;
  localparam int H = PD_HOSTS;
  localparam int C = PD_CHANS;
  localparam int ID_W = PD_TRK_ID_W;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] lane_alloc_vld;
  input logic [C*ID_W-1:0] trk_free_id;
  input logic [C-1:0] trk_rel_vld;
  input logic [C*ID_W-1:0] trk_rel_id;
  input logic [E-1:0] wr_q;
  input logic [H-1:0] hin_port_rst;
  input logic [H-1:0] hin_srsp_vld;
  input logic [H*ID_W-1:0] hin_srsp_id;
  input logic [H-1:0] sf_srsp_bad;
  input logic [H*ID_W-1:0] sf_srsp_bad_id;
  input logic sf_to_vld;
  input logic [H-1:0] sf_to_hosts;
  input logic [H-1:0] snp_send;
  input logic [H*ID_W-1:0] snp_send_id;

  // snoops sent and unanswered, and snoops sent since the entry was taken
  logic [H*E-1:0] open_q;
  logic [H*E-1:0] sent_q;
  logic [  H-1:0] rst_q;
  logic [  H-1:0] timed_out_q;
  logic [  H-1:0] bad_sent;
  logic [  H-1:0] write_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q      <= '0;
      sent_q      <= '0;
      rst_q       <= '0;
      timed_out_q <= '0;
    end else begin
      for (int c = 0; c < C; c++) begin
        if (lane_alloc_vld[c]) begin
          for (int h = 0; h < H; h++) sent_q[h*E+trk_free_id[c*ID_W+:ID_W]] <= 1'b0;
        end
        if (trk_rel_vld[c]) begin
          for (int h = 0; h < H; h++) open_q[h*E+trk_rel_id[c*ID_W+:ID_W]] <= 1'b0;
        end
      end
      for (int h = 0; h < H; h++) begin
        if (hin_srsp_vld[h] && int'(hin_srsp_id[h*ID_W+:ID_W]) < E)
          open_q[h*E+hin_srsp_id[h*ID_W+:ID_W]] <= 1'b0;
        if (hin_port_rst[h]) open_q[h*E+:E] <= '0;
        if (snp_send[h]) begin
          open_q[h*E+snp_send_id[h*ID_W+:ID_W]] <= 1'b1;
          sent_q[h*E+snp_send_id[h*ID_W+:ID_W]] <= 1'b1;
        end
        if (sf_to_vld && sf_to_hosts[h]) timed_out_q[h] <= 1'b1;
      end
      rst_q <= hin_port_rst;
    end
  end

  always_comb begin
    for (int h = 0; h < H; h++) begin
      bad_sent[h] = sf_srsp_bad[h] && int'(sf_srsp_bad_id[h*ID_W+:ID_W]) < E &&
          sent_q[h*E+sf_srsp_bad_id[h*ID_W+:ID_W]];
      write_open[h] = hin_port_rst[h] && !rst_q[h] && |(open_q[h*E+:E] & wr_q);
    end
  end

  c_reset_holds_write :
  cover property (@(posedge clk) disable iff (!rst_n) |write_open);

  c_snoop_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) sf_to_vld);

  c_late_answer :
  cover property (@(posedge clk) disable iff (!rst_n) |(sf_srsp_bad & timed_out_q));

  c_answer_twice :
  cover property (@(posedge clk) disable iff (!rst_n) |bad_sent);

  c_answer_not_snooped :
  cover property (@(posedge clk) disable iff (!rst_n) |(sf_srsp_bad & ~bad_sent));

endmodule

module pd_sf_snp_cov_sva (
    clk,
    rst_n,
    ready,
    hin_snp_cdt_ok,
    hin_port_rst
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] ready;
  input logic [H-1:0] hin_snp_cdt_ok;
  input logic [H-1:0] hin_port_rst;

  c_snoop_no_credit :
  cover property (@(posedge clk) disable iff (!rst_n) |(ready & ~hin_snp_cdt_ok & ~hin_port_rst));

endmodule

bind pd_sf_lane pd_sf_lane_cov_sva u_pd_sf_lane_cov_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_vld_s2 (req_vld_s2),
    .rd_s2      (rd_s2),
    .wr_s2      (wr_s2),
    .line_s2    (line_s2),
    .same_set_s2(same_set_s2),
    .host_s2    (host_s2),
    .install_s2 (install_s2),
    .match      (match),
    .match_id   (match_id),
    .any_free   (u_row.any_free),
    .rd_evict   (u_row.rd_evict),
    .alloc_mask (u_row.alloc_mask),
    .rd_install (u_row.rd_install),
    .wr_owner   (u_row.wr_owner),
    .wr_alloc   (u_row.wr_alloc),
    .trk_free_id(trk_free_id),
    .trk_rel_vld(trk_rel_vld),
    .trk_rel_id (trk_rel_id)
);

bind pd_sf_trk pd_sf_trk_cov_sva u_pd_sf_trk_cov_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_alloc_vld(lane_alloc_vld),
    .trk_free_id   (trk_free_id),
    .trk_rel_vld   (trk_rel_vld),
    .trk_rel_id    (trk_rel_id),
    .wr_q          (wr_q),
    .hin_port_rst  (hin_port_rst),
    .hin_srsp_vld  (hin_srsp_vld),
    .hin_srsp_id   (hin_srsp_id),
    .sf_srsp_bad   (sf_srsp_bad),
    .sf_srsp_bad_id(sf_srsp_bad_id),
    .sf_to_vld     (sf_to_vld),
    .sf_to_hosts   (sf_to_hosts),
    .snp_send      (snp_send),
    .snp_send_id   (snp_send_id)
);

bind pd_sf_snp pd_sf_snp_cov_sva u_pd_sf_snp_cov_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .ready         ({g_host[3].p2_live, g_host[2].p2_live, g_host[1].p2_live, g_host[0].p2_live}),
    .hin_snp_cdt_ok(hin_snp_cdt_ok),
    .hin_port_rst  (hin_port_rst)
);
