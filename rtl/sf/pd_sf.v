module pd_sf (
    clk,
    rst_n,
    haz_nxt_vld,
    haz_nxt_shared,
    haz_nxt_line,
    haz_iss_vld,
    haz_iss_desc,
    haz_iss_hidx,
    sf_stop,
    sf_iss_vld,
    sf_iss_desc,
    sf_iss_hidx,
    mem_stop,
    sf_pass_vld,
    sf_pass_src,
    sf_snp_vld,
    sf_snp_id,
    sf_snp_line,
    sf_snp_take,
    hin_snp_cdt_ok,
    hin_port_rst,
    host_ready,
    hin_srsp_vld,
    hin_srsp_id,
    sf_srsp_bad,
    sf_srsp_bad_id,
    sf_rev_req,
    sf_rev_addr,
    map_rev_gnt,
    map_rev_rdata,
    sf_xlt_vld,
    sf_xlt_host,
    sf_xlt_dpa_line,
    dec_xlt_vld,
    dec_xlt_hit,
    dec_xlt_line,
    csr_chan_gran,
    csr_sf_tick,
    sf_to_vld,
    sf_to_hosts,
    sf_trk_count,
    rcfg_sw_vld,
    rcfg_sw_block,
    rcfg_sw_host_only,
    rcfg_sw_host,
    sf_sw_busy,
    sf_sw_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam C = PD_CHANS;
  localparam H = PD_HOSTS;
  localparam ID_W = PD_TRK_ID_W;
  localparam PAIRS = H * PD_TRK_ENTRIES;
  localparam P = PD_SF_XLT_PIPES;
  localparam CHAN_GRAN_W = PD_CHAN_GRAN_W;
  localparam COUNT_W = ID_W + 1;
  localparam KIND_W = PD_SF_WALK_W;

  input wire clk;
  input wire rst_n;

  input wire [C-1:0] haz_nxt_vld;
  input wire [C-1:0] haz_nxt_shared;
  input wire [C*PD_CLINE_W-1:0] haz_nxt_line;
  input wire [C-1:0] haz_iss_vld;
  input wire [C*PD_LD_W-1:0] haz_iss_desc;
  input wire [C*PD_HAZ_W-1:0] haz_iss_hidx;
  output wire [C-1:0] sf_stop;
  output wire [C-1:0] sf_iss_vld;
  output wire [C*PD_LD_W-1:0] sf_iss_desc;
  output wire [C*PD_HAZ_W-1:0] sf_iss_hidx;
  input wire [C-1:0] mem_stop;
  output wire [C-1:0] sf_pass_vld;
  output wire [C*PD_SRC_W-1:0] sf_pass_src;

  output wire [H-1:0] sf_snp_vld;
  output wire [H*ID_W-1:0] sf_snp_id;
  output wire [H*PD_HLINE_W-1:0] sf_snp_line;
  output wire [H-1:0] sf_snp_take;
  input wire [H-1:0] hin_snp_cdt_ok;
  input wire [H-1:0] hin_port_rst;
  input wire [H-1:0] host_ready;
  input wire [H-1:0] hin_srsp_vld;
  input wire [H*ID_W-1:0] hin_srsp_id;
  output wire [H-1:0] sf_srsp_bad;
  output wire [H*ID_W-1:0] sf_srsp_bad_id;

  output wire [P-1:0] sf_rev_req;
  output wire [P*PD_BLK_W-1:0] sf_rev_addr;
  input wire [P-1:0] map_rev_gnt;
  input wire [P*PD_REV_W-1:0] map_rev_rdata;
  output wire [P-1:0] sf_xlt_vld;
  output wire [P*PD_HOST_W-1:0] sf_xlt_host;
  output wire [P*PD_PLINE_W-1:0] sf_xlt_dpa_line;
  input wire [P-1:0] dec_xlt_vld;
  input wire [P-1:0] dec_xlt_hit;
  input wire [P*PD_HLINE_W-1:0] dec_xlt_line;

  input wire [CHAN_GRAN_W-1:0] csr_chan_gran;
  input wire [PD_SF_TICK_W-1:0] csr_sf_tick;
  output wire sf_to_vld;
  output wire [H-1:0] sf_to_hosts;
  output wire [COUNT_W-1:0] sf_trk_count;

  input wire rcfg_sw_vld;
  input wire [PD_BLK_W-1:0] rcfg_sw_block;
  input wire rcfg_sw_host_only;
  input wire [PD_HOST_W-1:0] rcfg_sw_host;
  output wire sf_sw_busy;
  output wire sf_sw_done;

  // lane halves and the tracker
  wire [C-1:0] lane_q_vld;
  wire [C*PD_CLINE_W-1:0] lane_q_line;
  wire [C*PD_SF_SET_W-1:0] lane_q_set;
  wire [C-1:0] trk_hit;
  wire [C*ID_W-1:0] trk_hit_id;
  wire [C*PD_SF_WAYS-1:0] trk_way_pend;
  wire [C-1:0] trk_free_ok;
  wire [C*ID_W-1:0] trk_free_id;
  wire [C-1:0] lane_alloc_vld;
  wire [C*PD_CLINE_W-1:0] lane_alloc_line;
  wire [C*PD_SF_SET_W-1:0] lane_alloc_set;
  wire [C*PD_SF_WAY_W-1:0] lane_alloc_way;
  wire [C-1:0] lane_alloc_wr;
  wire [C*H-1:0] lane_alloc_mask;
  wire [C-1:0] trk_rel_vld;
  wire [C*ID_W-1:0] trk_rel_id;
  wire [C-1:0] lane_rel_vld;
  wire [C*ID_W-1:0] lane_rel_id;
  wire [C-1:0] lane_alloc_sweep;
  wire trk_sweep_live;

  wire trk_to_vld;
  wire [H-1:0] trk_to_hosts;

  // walks
  wire walk_go;
  wire [KIND_W-1:0] walk_kind;
  wire [PD_BLK_W-1:0] walk_block;
  wire [H-1:0] walk_hosts;
  wire [C-1:0] walk_done;
  wire [C-1:0] walk_held;
  wire sweep_hold;
  wire sweep_hold_end;

  // tracker and snoop path
  wire [PAIRS-1:0] trk_need;
  wire [PAIRS-1:0] trk_queued;
  wire [PAIRS-1:0] trk_clear;
  wire [P-1:0] snp_xlt_start;
  wire [P*ID_W-1:0] snp_xlt_start_id;
  wire [P*PD_HOST_W-1:0] snp_xlt_start_host;
  wire [P-1:0] snp_xlt_done;
  wire [P*ID_W-1:0] snp_xlt_done_id;
  wire [P*PD_HOST_W-1:0] snp_xlt_done_host;
  wire [P-1:0] snp_xlt_done_hit;
  wire [H-1:0] snp_send;
  wire [H*ID_W-1:0] snp_send_id;
  wire [P*ID_W-1:0] snp_rd_id;
  wire [P*PD_CLINE_W-1:0] trk_rd_line;
  wire [P-1:0] trk_rd_lane;

  // A lane can wait on a full tracker while the other lane holds every entry,
  // so each lane also takes the other lane's release when it has none of its
  // own, to wake its full-tracker waiters. An entry belongs to one lane at a
  // time, so that ID matches none of the lane's entry waiters.
  assign lane_rel_vld = {C{|trk_rel_vld}};
  assign lane_rel_id[0+:ID_W] = trk_rel_vld[0] ? trk_rel_id[0+:ID_W] : trk_rel_id[ID_W+:ID_W];
  assign lane_rel_id[ID_W+:ID_W] = trk_rel_vld[1] ? trk_rel_id[ID_W+:ID_W] : trk_rel_id[0+:ID_W];

  genvar c;
  generate
    for (c = 0; c < C; c = c + 1) begin : g_lane
      pd_sf_lane u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .haz_nxt_vld     (haz_nxt_vld[c]),
          .haz_nxt_shared  (haz_nxt_shared[c]),
          .haz_nxt_line    (haz_nxt_line[c*PD_CLINE_W+:PD_CLINE_W]),
          .haz_iss_vld     (haz_iss_vld[c]),
          .haz_iss_desc    (haz_iss_desc[c*PD_LD_W+:PD_LD_W]),
          .haz_iss_hidx    (haz_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .sf_stop         (sf_stop[c]),
          .sf_iss_vld      (sf_iss_vld[c]),
          .sf_iss_desc     (sf_iss_desc[c*PD_LD_W+:PD_LD_W]),
          .sf_iss_hidx     (sf_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W]),
          .mem_stop        (mem_stop[c]),
          .sf_pass_vld     (sf_pass_vld[c]),
          .sf_pass_src     (sf_pass_src[c*PD_SRC_W+:PD_SRC_W]),
          .lane_q_vld      (lane_q_vld[c]),
          .lane_q_line     (lane_q_line[c*PD_CLINE_W+:PD_CLINE_W]),
          .lane_q_set      (lane_q_set[c*PD_SF_SET_W+:PD_SF_SET_W]),
          .trk_hit         (trk_hit[c]),
          .trk_hit_id      (trk_hit_id[c*ID_W+:ID_W]),
          .trk_way_pend    (trk_way_pend[c*PD_SF_WAYS+:PD_SF_WAYS]),
          .trk_free_ok     (trk_free_ok[c]),
          .trk_free_id     (trk_free_id[c*ID_W+:ID_W]),
          .lane_alloc_vld  (lane_alloc_vld[c]),
          .lane_alloc_line (lane_alloc_line[c*PD_CLINE_W+:PD_CLINE_W]),
          .lane_alloc_set  (lane_alloc_set[c*PD_SF_SET_W+:PD_SF_SET_W]),
          .lane_alloc_way  (lane_alloc_way[c*PD_SF_WAY_W+:PD_SF_WAY_W]),
          .lane_alloc_wr   (lane_alloc_wr[c]),
          .lane_alloc_mask (lane_alloc_mask[c*H+:H]),
          .trk_rel_vld     (lane_rel_vld[c]),
          .trk_rel_id      (lane_rel_id[c*ID_W+:ID_W]),
          .lane_alloc_sweep(lane_alloc_sweep[c]),
          .hin_port_rst    (hin_port_rst),
          .walk_go         (walk_go),
          .walk_kind       (walk_kind),
          .walk_block      (walk_block),
          .walk_hosts      (walk_hosts),
          .walk_done       (walk_done[c]),
          .walk_held       (walk_held[c]),
          .sweep_hold      (sweep_hold),
          .sweep_hold_end  (sweep_hold_end)
      );
    end
  endgenerate

  pd_sf_trk u_trk (
      .clk               (clk),
      .rst_n             (rst_n),
      .lane_q_vld        (lane_q_vld),
      .lane_q_line       (lane_q_line),
      .lane_q_set        (lane_q_set),
      .trk_hit           (trk_hit),
      .trk_hit_id        (trk_hit_id),
      .trk_way_pend      (trk_way_pend),
      .trk_free_ok       (trk_free_ok),
      .trk_free_id       (trk_free_id),
      .lane_alloc_vld    (lane_alloc_vld),
      .lane_alloc_line   (lane_alloc_line),
      .lane_alloc_set    (lane_alloc_set),
      .lane_alloc_way    (lane_alloc_way),
      .lane_alloc_wr     (lane_alloc_wr),
      .lane_alloc_mask   (lane_alloc_mask),
      .trk_rel_vld       (trk_rel_vld),
      .trk_rel_id        (trk_rel_id),
      .lane_alloc_sweep  (lane_alloc_sweep),
      .trk_sweep_live    (trk_sweep_live),
      .hin_port_rst      (hin_port_rst),
      .hin_srsp_vld      (hin_srsp_vld),
      .hin_srsp_id       (hin_srsp_id),
      .sf_srsp_bad       (sf_srsp_bad),
      .sf_srsp_bad_id    (sf_srsp_bad_id),
      .csr_sf_tick       (csr_sf_tick),
      .sf_to_vld         (trk_to_vld),
      .sf_to_hosts       (trk_to_hosts),
      .sf_trk_count      (sf_trk_count),
      .trk_need          (trk_need),
      .trk_queued        (trk_queued),
      .trk_clear         (trk_clear),
      .snp_xlt_start     (snp_xlt_start),
      .snp_xlt_start_id  (snp_xlt_start_id),
      .snp_xlt_start_host(snp_xlt_start_host),
      .snp_xlt_done      (snp_xlt_done),
      .snp_xlt_done_id   (snp_xlt_done_id),
      .snp_xlt_done_host (snp_xlt_done_host),
      .snp_xlt_done_hit  (snp_xlt_done_hit),
      .snp_send          (snp_send),
      .snp_send_id       (snp_send_id),
      .snp_rd_id         (snp_rd_id),
      .trk_rd_line       (trk_rd_line),
      .trk_rd_lane       (trk_rd_lane)
  );

  pd_sf_walk u_walk (
      .clk              (clk),
      .rst_n            (rst_n),
      .rcfg_sw_vld      (rcfg_sw_vld),
      .rcfg_sw_block    (rcfg_sw_block),
      .rcfg_sw_host_only(rcfg_sw_host_only),
      .rcfg_sw_host     (rcfg_sw_host),
      .hin_port_rst     (hin_port_rst),
      .walk_done        (walk_done),
      .walk_held        (walk_held),
      .trk_sweep_live   (trk_sweep_live),
      .walk_go          (walk_go),
      .walk_kind        (walk_kind),
      .walk_block       (walk_block),
      .walk_hosts       (walk_hosts),
      .sf_sw_busy       (sf_sw_busy),
      .sf_sw_done       (sf_sw_done),
      .sweep_hold       (sweep_hold),
      .sweep_hold_end   (sweep_hold_end)
  );

  pd_sf_snp u_snp (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_need          (trk_need),
      .trk_queued        (trk_queued),
      .trk_clear         (trk_clear),
      .snp_xlt_start     (snp_xlt_start),
      .snp_xlt_start_id  (snp_xlt_start_id),
      .snp_xlt_start_host(snp_xlt_start_host),
      .snp_xlt_done      (snp_xlt_done),
      .snp_xlt_done_id   (snp_xlt_done_id),
      .snp_xlt_done_host (snp_xlt_done_host),
      .snp_xlt_done_hit  (snp_xlt_done_hit),
      .snp_send          (snp_send),
      .snp_send_id       (snp_send_id),
      .snp_rd_id         (snp_rd_id),
      .trk_rd_line       (trk_rd_line),
      .trk_rd_lane       (trk_rd_lane),
      .csr_chan_gran     (csr_chan_gran),
      .sf_rev_req        (sf_rev_req),
      .sf_rev_addr       (sf_rev_addr),
      .map_rev_gnt       (map_rev_gnt),
      .map_rev_rdata     (map_rev_rdata),
      .sf_xlt_vld        (sf_xlt_vld),
      .sf_xlt_host       (sf_xlt_host),
      .sf_xlt_dpa_line   (sf_xlt_dpa_line),
      .dec_xlt_vld       (dec_xlt_vld),
      .dec_xlt_hit       (dec_xlt_hit),
      .dec_xlt_line      (dec_xlt_line),
      .hin_snp_cdt_ok    (hin_snp_cdt_ok),
      .hin_port_rst      (hin_port_rst),
      .host_ready        (host_ready),
      .sf_snp_vld        (sf_snp_vld),
      .sf_snp_id         (sf_snp_id),
      .sf_snp_line       (sf_snp_line),
      .sf_snp_take       (sf_snp_take)
  );

  // time-out report
  // The tracker reports a tick one cycle late, in the cycle the registers count it, and
  // a port reset that starts in that cycle must still take its host out of the report.
  assign sf_to_hosts = trk_to_hosts & host_ready;
  assign sf_to_vld   = trk_to_vld && (|sf_to_hosts);

endmodule
