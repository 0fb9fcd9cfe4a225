module pd_sf_coh_fv_sva #(
    parameter int LANE = 0
) (
    clk,
    rst_n,
    hin_port_rst,
    sf_iss_vld,
    sf_iss_desc,
    req_vld_s2,
    pass,
    rd_s2,
    line_s2,
    host_s2,
    set_s2,
    sweep_q,
    filter_we,
    filter_wdata,
    trk_alloc,
    trk_lane,
    trk_wr,
    trk_line,
    trk_st,
    slot_wait,
    slot_full,
    slot_ready,
    slot_fly,
    slot_decided,
    park_mem,
    f1r_vld_q,
    f1r_acked_q,
    f1r_desc_q,
    out_vld_q,
    out_desc_q
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int E = PD_TRK_ENTRIES;
  localparam int SET_W = PD_SF_SET_W;
  localparam int TAG_W = PD_SF_TAG_W;
  localparam int WAY_BITS = PD_SF_WAY_BITS;
  localparam int LOP_W = 3;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] hin_port_rst;
  input logic sf_iss_vld;
  input logic [PD_LD_W-1:0] sf_iss_desc;
  input logic req_vld_s2;
  input logic pass;
  input logic rd_s2;
  input logic [PD_CLINE_W-1:0] line_s2;
  input logic [H-1:0] host_s2;
  input logic [SET_W-1:0] set_s2;
  input logic sweep_q;
  input logic filter_we;
  input logic [PD_SF_ROW_W-1:0] filter_wdata;
  input logic [E-1:0] trk_alloc;
  input logic [E-1:0] trk_lane;
  input logic [E-1:0] trk_wr;
  input logic [PD_CLINE_W-1:0] trk_line[E];
  input logic [1:0] trk_st[H*E];
  input logic [PD_SF_PARK_DEPTH-1:0] slot_wait;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_full;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_ready;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_fly;
  input logic [PD_SF_PARK_DEPTH-1:0] slot_decided;
  input logic [PD_LD_W+PD_HAZ_W:0] park_mem[PD_SF_PARK_DEPTH];
  input logic f1r_vld_q;
  input logic f1r_acked_q;
  input logic [PD_LD_W-1:0] f1r_desc_q;
  input logic out_vld_q;
  input logic [PD_LD_W-1:0] out_desc_q;

  // The checker watches one line of the lane at a time: the line of a shared read that passes
  // the filter while nothing is watched, until no host may keep it and no snoop of it is owed,
  // or until it has been watched for WATCH_MAX cycles with no snoop of it owed, so that lines
  // read and never written do not hold the watch for a whole test.
  localparam int WATCH_MAX = 1024;

  int watch_age;
  logic watch_q;
  logic [PD_CLINE_W-1:0] line_w;
  logic [PD_SF_ROW_W-1:0] row_w;
  logic [H-1:0] keep_q;
  logic [H-1:0] owed_q[E];

  wire rd_pass = req_vld_s2 && pass && rd_s2;
  wire [SET_W-1:0] set_w = line_w[SET_W-1:0] ^ line_w[2*SET_W-1:SET_W] ^
      line_w[3*SET_W-1:2*SET_W] ^ {{(SET_W - 1) {1'b0}}, line_w[PD_CLINE_W-1]};
  wire [TAG_W-1:0] tag_w = line_w[PD_CLINE_W-1:SET_W];

  // snoops of the watched line owed, per entry and host
  logic [E-1:0] inval_w;
  logic [E-1:0] owed_entry;
  logic [H-1:0] owed_host;
  logic [H-1:0] answered;
  logic [H-1:0] owed[E];

  always_comb begin
    owed_host = '0;
    answered  = '0;
    for (int e = 0; e < E; e++) begin
      inval_w[e] = watch_q && trk_alloc[e] && (trk_lane[e] == LANE[0]) && (trk_line[e] == line_w);
      for (int h = 0; h < H; h++) owed[e][h] = inval_w[e] && (trk_st[h*E+e] != 2'd0);
      owed_entry[e] = (owed[e] != '0);
      owed_host     = owed_host | owed[e];
      answered      = answered | (owed_q[e] & ~owed[e]);
    end
  end

  // presence of the watched line, from the row writes of its set
  logic [H-1:0] pres_w;

  always_comb begin
    pres_w = '0;
    for (int w = 0; w < PD_SF_WAYS; w++) begin
      if (row_w[w*WAY_BITS+:TAG_W] == tag_w) pres_w = pres_w | row_w[w*WAY_BITS+TAG_W+:H];
    end
  end

  wire in_filter_w = (pres_w != '0);

  // hosts that may keep the watched line
  wire [H-1:0] keep = keep_q & ~answered & ~hin_port_rst;
  wire watch_end = watch_q && (owed_entry == '0) && (inval_w == '0) &&
      ((keep == '0) || (watch_age >= WATCH_MAX));
  wire watch_start = (!watch_q || watch_end) && rd_pass && !sweep_q;
  wire rd_pass_w = watch_q && rd_pass && (line_s2 == line_w);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q   <= 1'b0;
      watch_age <= 0;
      keep_q    <= '0;
      for (int e = 0; e < E; e++) owed_q[e] <= '0;
    end else begin
      for (int e = 0; e < E; e++) owed_q[e] <= watch_start ? '0 : owed[e];
      watch_age <= watch_start ? 0 : watch_age + 1;
      if (watch_start) begin
        watch_q <= 1'b1;
        keep_q  <= host_s2 & ~hin_port_rst;
      end else begin
        watch_q <= watch_q && !watch_end;
        keep_q  <= (keep | (rd_pass_w ? host_s2 : '0)) & ~hin_port_rst;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (watch_start) begin
      line_w <= line_s2;
      row_w  <= filter_wdata;
    end else if (filter_we && !sweep_q && (set_s2 == set_w)) begin
      row_w <= filter_wdata;
    end
  end

  // the shared write of the watched line
  wire [PD_SRC_W-1:0] out_src = sf_iss_desc[PD_LD_SRC_LSB+:PD_SRC_W];
  wire [LOP_W-1:0] out_op = sf_iss_desc[PD_LD_OP_LSB+:LOP_W];
  wire wr_out_w = watch_q && sf_iss_vld && sf_iss_desc[PD_LD_SHARED] &&
      (sf_iss_desc[PD_LD_CLINE_LSB+:PD_CLINE_W] == line_w) && (out_src < PD_SRC_BG) &&
      ((out_op == PD_LOP_WR) || (out_op == PD_LOP_PWR));
  wire [H-1:0] writer = {{(H - 1) {1'b0}}, 1'b1} << out_src[PD_HOST_W-1:0];

  // a write reaches memory only when no other host may keep the line
  a_fv_write_waits :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out_w |-> (keep & ~writer) == '0)
  else
    $error(
        "pd_sf lane %0d: write of line %h issued while hosts %b may keep it",
        LANE,
        line_w,
        keep & ~writer
    );

  // a host that may keep the line is recorded, or a snoop of the line to it is owed
  a_fv_keep_recorded :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_q |-> (keep & ~pres_w & ~owed_host) == '0)
  else
    $error(
        "pd_sf lane %0d: hosts %b may keep line %h but are neither recorded nor snooped",
        LANE,
        keep & ~pres_w & ~owed_host,
        line_w
    );

  // no request passes while a snoop of the line is owed
  a_fv_pass_not_owed :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_q && req_vld_s2 && pass && (line_s2 == line_w) |-> owed_host == '0)
  else
    $error(
        "pd_sf lane %0d: request to line %h passed with snoops owed by %b", LANE, line_w, owed_host
    );

  // an evicted or swept line stays out of the filter until its snoops are answered
  a_fv_evicted_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      (owed_entry & ~trk_wr) != '0 |-> !in_filter_w)
  else $error("pd_sf lane %0d: line %h back in the filter with eviction snoops owed", LANE, line_w);

  // writes of the watched line in the lane that took their own entry, and that passed f2
  function automatic logic write_w(input logic [PD_LD_W-1:0] desc);
    logic [LOP_W-1:0] op;
    op = desc[PD_LD_OP_LSB+:LOP_W];
    return desc[PD_LD_SHARED] && (desc[PD_LD_CLINE_LSB+:PD_CLINE_W] == line_w) &&
        (desc[PD_LD_SRC_LSB+:PD_SRC_W] < PD_SRC_BG) && ((op == PD_LOP_WR) || (op == PD_LOP_PWR));
  endfunction

  logic [H-1:0] wr_acked;
  logic [H-1:0] wr_passed;

  always_comb begin
    wr_acked  = '0;
    wr_passed = '0;
    for (int i = 0; i < PD_SF_PARK_DEPTH; i++) begin
      logic [PD_LD_W-1:0] desc;
      desc = park_mem[i][PD_LD_W-1:0];
      if ((slot_wait[i] || slot_full[i] || slot_ready[i] || slot_fly[i]) && write_w(desc)) begin
        if (park_mem[i][PD_LD_W+PD_HAZ_W]) wr_acked[desc[PD_LD_SRC_LSB+:PD_HOST_W]] = 1'b1;
        if (slot_decided[i]) wr_passed[desc[PD_LD_SRC_LSB+:PD_HOST_W]] = 1'b1;
      end
    end
    if (f1r_vld_q && f1r_acked_q && write_w(f1r_desc_q)) begin
      wr_acked[f1r_desc_q[PD_LD_SRC_LSB+:PD_HOST_W]] = 1'b1;
    end
    if (out_vld_q && write_w(out_desc_q)) wr_passed[out_desc_q[PD_LD_SRC_LSB+:PD_HOST_W]] = 1'b1;
  end

  logic [H-1:0] others_acked;
  logic [H-1:0] others_passed;

  always_comb begin
    others_acked  = '0;
    others_passed = '0;
    for (int w = 0; w < H; w++) begin
      if (wr_acked[w]) others_acked = others_acked | ~(H'(1) << w);
      if (wr_passed[w]) others_passed = others_passed | ~(H'(1) << w);
    end
  end

  // after a write of the line took its own entry, every other host that may keep it is owed
  a_fv_write_owes :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_q |-> (keep & others_acked & ~owed_host) == '0)
  else $error("pd_sf lane %0d: write of line %h took its entry, hosts %b kept and not owed",
              LANE, line_w, keep & others_acked & ~owed_host);

  // after a write of the line passed f2, no other host may keep it
  a_fv_write_passed :
  assert property (@(posedge clk) disable iff (!rst_n)
      watch_q |-> (keep & others_passed) == '0)
  else $error("pd_sf lane %0d: write of line %h passed while hosts %b may keep it", LANE,
              line_w, keep & others_passed);

  // the antecedents are reached, and +fv_counts prints how often
  logic snooped_q;
  logic owed_seen_q;
  int hits[5] = '{default: 0};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snooped_q   <= 1'b0;
      owed_seen_q <= 1'b0;
    end else begin
      snooped_q   <= !watch_start && (snooped_q || (keep_q & answered) != '0);
      owed_seen_q <= !watch_start && (owed_seen_q || owed_host != '0);
    end
  end

  wire [4:0] seen = {
    (owed_entry & ~trk_wr) != '0,
    watch_q && req_vld_s2 && pass && (line_s2 == line_w) && owed_seen_q,
    watch_q && (keep & ~pres_w & owed_host) != '0,
    wr_out_w && snooped_q,
    wr_out_w
  };

  c_fv_write :
  cover property (@(posedge clk) disable iff (!rst_n) seen[0]);

  c_fv_write_after_snoop :
  cover property (@(posedge clk) disable iff (!rst_n) seen[1]);

  c_fv_keep_owed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[2]);

  c_fv_pass_after_owed :
  cover property (@(posedge clk) disable iff (!rst_n) seen[3]);

  c_fv_evicted :
  cover property (@(posedge clk) disable iff (!rst_n) seen[4]);

  // counts over the whole run, resets included
  always_ff @(posedge clk) begin
    for (int i = 0; i < 5; i++) if (rst_n) hits[i] <= hits[i] + int'(seen[i]);
  end

  final begin
    if ($test$plusargs("fv_counts")) begin
      $display("pd_sf_coh_fv_sva lane %0d: write %0d, write after snoop %0d, ", LANE, hits[0],
               hits[1], "kept and owed %0d, pass after owed %0d, evicted %0d", hits[2], hits[3],
               hits[4]);
    end
  end

endmodule

// what the coherence proof assumes of the parts of pd_sf it leaves out
module pd_sf_coh_env_fv_sva (
    clk,
    rst_n,
    haz_iss_vld,
    haz_iss_desc,
    sf_iss_vld,
    sf_iss_desc,
    hin_port_rst,
    trk_need,
    trk_queued,
    trk_clear,
    trk_xlt,
    snp_xlt_start,
    snp_xlt_start_id,
    snp_xlt_start_host,
    snp_xlt_done,
    snp_xlt_done_id,
    snp_xlt_done_host,
    snp_send,
    snp_send_id
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int C = PD_CHANS;
  localparam int E = PD_TRK_ENTRIES;
  localparam int ID_W = PD_TRK_ID_W;
  localparam int P = PD_SF_XLT_PIPES;

  input logic clk;
  input logic rst_n;
  input logic [C-1:0] haz_iss_vld;
  input logic [C*PD_LD_W-1:0] haz_iss_desc;
  input logic [C-1:0] sf_iss_vld;
  input logic [C*PD_LD_W-1:0] sf_iss_desc;
  input logic [H-1:0] hin_port_rst;
  input logic [H*E-1:0] trk_need;
  input logic [H*E-1:0] trk_queued;
  input logic [H*E-1:0] trk_clear;
  input logic [H*E-1:0] trk_xlt;
  input logic [P-1:0] snp_xlt_start;
  input logic [P*ID_W-1:0] snp_xlt_start_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_start_host;
  input logic [P-1:0] snp_xlt_done;
  input logic [P*ID_W-1:0] snp_xlt_done_id;
  input logic [P*PD_HOST_W-1:0] snp_xlt_done_host;
  input logic [H-1:0] snp_send;
  input logic [H*ID_W-1:0] snp_send_id;

  // requests of each host between pd_haz and pd_mem
  int lane_reqs[H];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < H; h++) lane_reqs[h] <= 0;
    end else begin
      for (int h = 0; h < H; h++) begin
        int delta;
        delta = 0;
        for (int c = 0; c < C; c++) begin
          if (haz_iss_vld[c] && haz_iss_desc[c*PD_LD_W+PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_W'(h))
            delta++;
          if (sf_iss_vld[c] && sf_iss_desc[c*PD_LD_W+PD_LD_SRC_LSB+:PD_SRC_W] == PD_SRC_W'(h))
            delta--;
        end
        lane_reqs[h] <= lane_reqs[h] + delta;
      end
    end
  end

  for (genvar h = 0; h < H; h++) begin : g_host
    wire [ID_W-1:0] send_id = snp_send_id[h*ID_W+:ID_W];
    wire [31:0] pair = h * E + 32'(send_id);

    a_fv_port_rst_empty :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        hin_port_rst[h]
    ) |-> lane_reqs[h] == 0)
    else $error("pd_sf: port %0d left reset with %0d requests in the lanes", h, lane_reqs[h]);

    a_fv_send_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_send[h] |-> trk_queued[pair] && !trk_clear[pair] && !hin_port_rst[h])
    else $error("pd_sf: snoop %0d to host %0d sent while not queued", send_id, h);
  end

  // each pipe starts a pair that needs it and answers a pair in translation, and two pipes never
  // take one pair in a cycle
  int start_pair[P];
  int done_pair[P];
  logic starts_apart;
  logic dones_apart;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      start_pair[p] = int'(snp_xlt_start_host[p*PD_HOST_W+:PD_HOST_W]) * E +
          int'(snp_xlt_start_id[p*ID_W+:ID_W]);
      done_pair[p] = int'(snp_xlt_done_host[p*PD_HOST_W+:PD_HOST_W]) * E +
          int'(snp_xlt_done_id[p*ID_W+:ID_W]);
    end
    starts_apart = 1'b1;
    dones_apart  = 1'b1;
    for (int p = 0; p < P; p++) begin
      for (int q = p + 1; q < P; q++) begin
        if (snp_xlt_start[p] && snp_xlt_start[q] && start_pair[p] == start_pair[q])
          starts_apart = 1'b0;
        if (snp_xlt_done[p] && snp_xlt_done[q] && done_pair[p] == done_pair[q]) dones_apart = 1'b0;
      end
    end
  end

  for (genvar p = 0; p < P; p++) begin : g_pipe
    a_fv_xlt_start :
    assert property (@(posedge clk) disable iff (!rst_n)
        snp_xlt_start[p] |-> trk_need[start_pair[p]])
    else $error("pd_sf: pipe %0d translates an entry that needs none", p);

    a_fv_xlt_done :
    assert property (@(posedge clk) disable iff (!rst_n) snp_xlt_done[p] |-> trk_xlt[done_pair[p]])
    else $error("pd_sf: pipe %0d answered an entry not in translation", p);
  end

  a_fv_xlt_start_apart :
  assert property (@(posedge clk) disable iff (!rst_n) starts_apart)
  else $error("pd_sf: two pipes translate one entry and host");

  a_fv_xlt_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n) dones_apart)
  else $error("pd_sf: two pipes answered one entry and host");

endmodule

bind pd_sf pd_sf_coh_fv_sva #(
    .LANE(0)
) u_pd_sf_coh_fv_sva_0 (
    .clk         (clk),
    .rst_n       (rst_n),
    .hin_port_rst(hin_port_rst),
    .sf_iss_vld  (sf_iss_vld[0]),
    .sf_iss_desc (sf_iss_desc[0+:PD_LD_W]),
    .req_vld_s2  (g_lane[0].u_lane.req_vld_s2),
    .pass        (g_lane[0].u_lane.pass),
    .rd_s2       (g_lane[0].u_lane.rd_s2),
    .line_s2     (g_lane[0].u_lane.line_s2),
    .host_s2     (g_lane[0].u_lane.host_s2),
    .set_s2      (g_lane[0].u_lane.set_s2),
    .sweep_q     (g_lane[0].u_lane.sweep_q),
    .filter_we   (g_lane[0].u_lane.filter_we),
    .filter_wdata(g_lane[0].u_lane.filter_wdata),
    .trk_alloc   (u_trk.alloc_q),
    .trk_lane    (u_trk.lane_q),
    .trk_wr      (u_trk.wr_q),
    .trk_line    (u_trk.line_q),
    .trk_st      (u_trk.st_q),
    .slot_wait   (g_lane[0].u_lane.u_park.slot_wait_q),
    .slot_full   (g_lane[0].u_lane.u_park.slot_full_q),
    .slot_ready  (g_lane[0].u_lane.u_park.slot_ready_q),
    .slot_fly    (g_lane[0].u_lane.u_park.slot_fly_q),
    .slot_decided(g_lane[0].u_lane.u_park.slot_decided_q),
    .park_mem    (g_lane[0].u_lane.u_park.u_entry.g_flop.mem_q),
    .f1r_vld_q   (g_lane[0].u_lane.f1r_vld_q),
    .f1r_acked_q (g_lane[0].u_lane.f1r_acked_q),
    .f1r_desc_q  (g_lane[0].u_lane.f1r_desc_q),
    .out_vld_q   (g_lane[0].u_lane.out_vld_q),
    .out_desc_q  (g_lane[0].u_lane.out_desc_q)
);

bind pd_sf pd_sf_coh_fv_sva #(
    .LANE(1)
) u_pd_sf_coh_fv_sva_1 (
    .clk         (clk),
    .rst_n       (rst_n),
    .hin_port_rst(hin_port_rst),
    .sf_iss_vld  (sf_iss_vld[1]),
    .sf_iss_desc (sf_iss_desc[PD_LD_W+:PD_LD_W]),
    .req_vld_s2  (g_lane[1].u_lane.req_vld_s2),
    .pass        (g_lane[1].u_lane.pass),
    .rd_s2       (g_lane[1].u_lane.rd_s2),
    .line_s2     (g_lane[1].u_lane.line_s2),
    .host_s2     (g_lane[1].u_lane.host_s2),
    .set_s2      (g_lane[1].u_lane.set_s2),
    .sweep_q     (g_lane[1].u_lane.sweep_q),
    .filter_we   (g_lane[1].u_lane.filter_we),
    .filter_wdata(g_lane[1].u_lane.filter_wdata),
    .trk_alloc   (u_trk.alloc_q),
    .trk_lane    (u_trk.lane_q),
    .trk_wr      (u_trk.wr_q),
    .trk_line    (u_trk.line_q),
    .trk_st      (u_trk.st_q),
    .slot_wait   (g_lane[1].u_lane.u_park.slot_wait_q),
    .slot_full   (g_lane[1].u_lane.u_park.slot_full_q),
    .slot_ready  (g_lane[1].u_lane.u_park.slot_ready_q),
    .slot_fly    (g_lane[1].u_lane.u_park.slot_fly_q),
    .slot_decided(g_lane[1].u_lane.u_park.slot_decided_q),
    .park_mem    (g_lane[1].u_lane.u_park.u_entry.g_flop.mem_q),
    .f1r_vld_q   (g_lane[1].u_lane.f1r_vld_q),
    .f1r_acked_q (g_lane[1].u_lane.f1r_acked_q),
    .f1r_desc_q  (g_lane[1].u_lane.f1r_desc_q),
    .out_vld_q   (g_lane[1].u_lane.out_vld_q),
    .out_desc_q  (g_lane[1].u_lane.out_desc_q)
);

bind pd_sf pd_sf_coh_env_fv_sva u_pd_sf_coh_env_fv_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .haz_iss_vld       (haz_iss_vld),
    .haz_iss_desc      (haz_iss_desc),
    .sf_iss_vld        (sf_iss_vld),
    .sf_iss_desc       (sf_iss_desc),
    .hin_port_rst      (hin_port_rst),
    .trk_need          (trk_need),
    .trk_queued        (trk_queued),
    .trk_clear         (trk_clear),
    .trk_xlt           (u_trk.xlt_q),
    .snp_xlt_start     (snp_xlt_start),
    .snp_xlt_start_id  (snp_xlt_start_id),
    .snp_xlt_start_host(snp_xlt_start_host),
    .snp_xlt_done      (snp_xlt_done),
    .snp_xlt_done_id   (snp_xlt_done_id),
    .snp_xlt_done_host (snp_xlt_done_host),
    .snp_send          (snp_send),
    .snp_send_id       (snp_send_id)
);
