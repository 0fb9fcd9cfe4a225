module tb_pd_hin;

  localparam int P = 4;
  localparam int C = 2;
  localparam int HDR_TOTAL = 32;
  localparam int WD_TOTAL = 128;
  localparam int SNP_TOTAL = 64;
  localparam int TRK_TOTAL = 256;
  localparam int RESV_TOTAL = 128;
  localparam int OUT_MAX = 255;
  localparam int PERR_LATENCY = 8;
  localparam int WATCHDOG = 60000;

  localparam bit [1:0] OP_RD = 2'd0;
  localparam bit [1:0] OP_WR = 2'd1;
  localparam bit [1:0] OP_PWR = 2'd2;
  localparam bit [1:0] OP_RSVD = 2'd3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic init_done = 1'b0;
  always #5 clk = ~clk;

  // port stimulus
  logic             port_rst_n[P];
  logic             req_vld   [P];
  logic [      1:0] req_op    [P];
  logic [     15:0] req_tag   [P];
  logic [     51:0] req_addr  [P];
  logic [    511:0] req_data  [P];
  logic [     63:0] req_mask  [P];
  logic             srsp_vld  [P];
  logic [      5:0] srsp_id   [P];
  logic [      1:0] add_ndc   [P];
  logic [      1:0] add_dc    [P];
  logic [      1:0] add_snp   [P];
  logic             hold      [P];
  logic [      1:0] buf_pop   [P];
  logic             drop      [P];
  logic [      2:0] sfree_vld [P];
  logic [     20:0] sfree     [P];
  logic [      7:0] dc_idx    [P];
  logic [      7:0] ndc_idx   [P];
  logic             dc_free   [P];
  logic             ndc_free  [P];
  logic             dc_take   [P];
  logic             ndc_take  [P];
  logic             snp_take  [P];
  logic             sfbad     [P];
  logic [      5:0] sfbad_id  [P];

  // port results
  wire              ready     [P];
  wire  [      1:0] cdt_req   [P];
  wire  [      1:0] cdt_wd    [P];
  wire  [      1:0] cdt_srsp  [P];
  wire              out_vld   [P];
  wire  [      7:0] out_idx   [P];
  wire  [      1:0] out_op    [P];
  wire  [     45:0] out_line  [P];
  wire  [      6:0] out_slot  [P];
  wire              out_perr  [P];
  wire              dc_ok     [P];
  wire              ndc_ok    [P];
  wire              snp_ok    [P];
  wire  [     15:0] dc_tag    [P];
  wire  [     15:0] ndc_tag   [P];
  wire              in_reset  [P];
  wire              fwd_vld   [P];
  wire  [      5:0] fwd_id    [P];
  wire              perr_vld  [P];
  wire  [      2:0] perr_kind [P];
  wire  [     15:0] perr_tag  [P];
  wire              perr_lost [P];

  // store
  wire  [    P-1:0] wd_vld;
  wire  [  P*7-1:0] wd_slot;
  wire  [P*512-1:0] wd_data;
  wire  [ P*64-1:0] wd_mask;
  logic [    C-1:0] rd_vld;
  logic [  C*9-1:0] rd_slot;
  wire  [    C-1:0] rd_gnt;
  wire  [    C-1:0] rd_dvld;
  wire  [C*512-1:0] rd_data;
  wire  [ C*64-1:0] rd_mask;

  for (genvar p = 0; p < P; p++) begin : g_port
    pd_hin #(
        .HOST(p)
    ) u_hin (
        .clk             (clk),
        .rst_n           (rst_n),
        .port_rst_n      (port_rst_n[p]),
        .rcfg_init_done  (init_done),
        .host_req_vld    (req_vld[p]),
        .host_req_op     (req_op[p]),
        .host_req_tag    (req_tag[p]),
        .host_req_addr   (req_addr[p]),
        .host_req_data   (req_data[p]),
        .host_req_mask   (req_mask[p]),
        .host_snp_rsp_vld(srsp_vld[p]),
        .host_snp_rsp_id (srsp_id[p]),
        .host_cdt_ndc    (add_ndc[p]),
        .host_cdt_dc     (add_dc[p]),
        .host_cdt_snp    (add_snp[p]),
        .host_ready      (ready[p]),
        .pd_cdt_req      (cdt_req[p]),
        .pd_cdt_wd       (cdt_wd[p]),
        .pd_cdt_snp_rsp  (cdt_srsp[p]),
        .hin_req_vld     (out_vld[p]),
        .hin_req_idx     (out_idx[p]),
        .hin_req_op      (out_op[p]),
        .hin_req_line    (out_line[p]),
        .hin_req_slot    (out_slot[p]),
        .hin_req_perr    (out_perr[p]),
        .rcfg_hold       (hold[p]),
        .qos_buf_pop     (buf_pop[p]),
        .map_drop        (drop[p]),
        .hin_wd_vld      (wd_vld[p]),
        .hin_wd_slot     (wd_slot[p*7+:7]),
        .hin_wd_data     (wd_data[p*512+:512]),
        .hin_wd_mask     (wd_mask[p*64+:64]),
        .slot_free_vld   (sfree_vld[p]),
        .slot_free       (sfree[p]),
        .rsp_dc_idx      (dc_idx[p]),
        .rsp_ndc_idx     (ndc_idx[p]),
        .hin_dc_tag      (dc_tag[p]),
        .hin_ndc_tag     (ndc_tag[p]),
        .rsp_dc_free     (dc_free[p]),
        .rsp_ndc_free    (ndc_free[p]),
        .hin_dc_cdt_ok   (dc_ok[p]),
        .hin_ndc_cdt_ok  (ndc_ok[p]),
        .hin_snp_cdt_ok  (snp_ok[p]),
        .rsp_dc_take     (dc_take[p]),
        .rsp_ndc_take    (ndc_take[p]),
        .snp_take        (snp_take[p]),
        .hin_port_rst    (in_reset[p]),
        .hin_srsp_vld    (fwd_vld[p]),
        .hin_srsp_id     (fwd_id[p]),
        .sf_srsp_bad     (sfbad[p]),
        .sf_srsp_bad_id  (sfbad_id[p]),
        .hin_perr_vld    (perr_vld[p]),
        .hin_perr_kind   (perr_kind[p]),
        .hin_perr_tag    (perr_tag[p]),
        .hin_perr_lost   (perr_lost[p])
    );
  end

  pd_wds u_wds (
      .clk           (clk),
      .rst_n         (rst_n),
      .hin_wd_vld    (wd_vld),
      .hin_wd_slot   (wd_slot),
      .hin_wd_data   (wd_data),
      .hin_wd_mask   (wd_mask),
      .mem_wd_rd_vld (rd_vld),
      .mem_wd_rd_slot(rd_slot),
      .wds_wd_rd_gnt (rd_gnt),
      .wds_wd_rd_dvld(rd_dvld),
      .wds_wd_rd_data(rd_data),
      .wds_wd_rd_mask(rd_mask)
  );

  // one accepted request as the host sent it
  class req_c;
    int         port;
    bit [  1:0] op;
    bit [ 15:0] tag;
    bit [ 45:0] line;
    bit [511:0] data;
    bit [ 63:0] mask;
    bit         perr;
    bit         has_slot;
    int         slot;
    int         idx;
    int         sent;
    bit         early_done;

    function bit [63:0] stored_mask();
      return (op == OP_WR) ? '1 : mask;
    endfunction
  endclass

  // checks
  int n_pass = 0;
  int n_fail = 0;
  int cyc = 0;

  // the message is formatted only on a failure, and a call takes no semicolon because the
  // macro is a whole block
  `define CHK(ok, what) begin if (ok) n_pass++; else fail(what); end

  function automatic void fail(string what);
    n_fail++;
    if (n_fail <= 20) $display("ERROR cycle %0d: %s", cyc, what);
  endfunction

  // host and block model, per port
  int hdr_held[P];
  int wd_held[P];
  int snp_held[P];
  int unlaunched[P];
  int live_trk[P];
  int live_slot[P];
  int resv[P];
  int resv_start[P];
  int dc_cnt[P];
  int ndc_cnt[P];
  int snp_cnt[P];
  int snp_pend[P];
  bit ready_pred[P];
  bit ready_pred_vld[P];
  req_c exp_launch[P][$];
  req_c trk_owner[P][TRK_TOTAL];
  req_c slot_owner[P][WD_TOTAL];
  req_c wd_prev[P];
  req_c wd_cur[P];
  req_c comp_dc[P][$];
  req_c comp_ndc[P][$];
  req_c done_dc[P];
  req_c done_ndc[P];
  req_c free_q[P*3][$];
  bit exp_fwd[P];
  bit [5:0] exp_fwd_id[P];
  bit next_fwd[P];
  bit [5:0] next_fwd_id[P];
  bit exp_srsp_ret[P];
  bit next_srsp_ret[P];

  // expected protocol error events
  int exp_req_kind[P][$];
  int exp_req_tag[P][$];
  int exp_req_cyc[P][$];
  int exp_srsp_cyc[P][$];
  int exp_srsp_id[P][$];
  int exp_cdt_cyc[P][$];
  int seen_kind[P][8];
  int made_kind[P][8];
  int lost_seen[P];

  // store readers, one per channel
  req_c rd_pending[$];
  req_c ch_cur[C];
  int ch_wait[C];
  req_c ch_ret[C][$];
  int ch_ret_cyc[C][$];

  // test knobs
  int p_req[P];
  int p_write[P];
  int p_bad_op[P];
  int p_comp[P];
  int p_early[P];
  bit allow_no_hdr[P];
  bit allow_no_wd[P];
  bit hold_mode[P];
  bit resv_stall[P];
  bit pop_all[P];
  bit comp_stall[P];
  bit free_stall[P];
  bit [2:0] cdt_flood[P];
  bit snoops_on[P];
  int p_srsp_bad[P];
  int p_srsp_any[P];
  bit junk_sends[P];
  bit relaxed_perr[P];
  bit loose_srsp[P];
  bit loose_cdt[P];
  bit [2:0] shot[P];
  bit rst_drive[P];
  bit mem_stall;
  bit init_drive;

  // measurements
  int launches[P];
  int sends[P];
  int accepted_first_ready[P];
  int first_ready_cycle[P];
  int double_tag_cycles;
  int conflict_cycles;
  int four_write_cycles;
  int reads_checked;
  int fwd_unsolicited;
  int min_latency = 1000;

  function automatic bit [511:0] rand_data();
    bit [511:0] d;
    for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic bit pct(int p);
    return $urandom_range(99, 0) < p;
  endfunction

  function automatic int clip(int v, int hi);
    return (v > hi) ? hi : v;
  endfunction

  // registered outputs of the cycle, before inputs change
  task automatic sample_regs(int p);
    bit rdy = ready[p];
    if (ready_pred_vld[p]) `CHK(rdy == ready_pred[p], $sformatf("port %0d host_ready %0b", p, rdy))
    `CHK(in_reset[p] == !rdy, "hin_port_rst is the inverse of host_ready")
    if (!rdy) begin
      `CHK(cdt_req[p] == 0 && cdt_wd[p] == 0 && cdt_srsp[p] == 0, $sformatf(
           "port %0d returned credit while not ready", p))
    end
    if (exp_srsp_ret[p] && rdy) begin
      `CHK(cdt_srsp[p] >= 1, $sformatf("port %0d snoop-response credit not returned", p))
    end
    if (rdy) begin
      hdr_held[p] += cdt_req[p];
      wd_held[p] += cdt_wd[p];
      snp_held[p] += cdt_srsp[p];
    end else begin
      hdr_held[p] = 0;
      wd_held[p]  = 0;
      snp_held[p] = 0;
    end
    `CHK(hdr_held[p] + unlaunched[p] <= HDR_TOTAL, $sformatf(
         "port %0d header credits %0d beyond queue room (%0d queued)",
         p,
         hdr_held[p],
         unlaunched[p]))
    `CHK(hdr_held[p] + live_trk[p] <= TRK_TOTAL, $sformatf(
         "port %0d header credits beyond tracker room", p))
    `CHK(wd_held[p] + live_slot[p] <= WD_TOTAL, $sformatf(
         "port %0d write-data credits %0d beyond free slots (%0d held)",
         p,
         wd_held[p],
         live_slot[p]))
    `CHK(snp_held[p] <= SNP_TOTAL, $sformatf("port %0d snoop-response credits above 64", p))
    `CHK(dc_ok[p] == (dc_cnt[p] != 0), $sformatf("port %0d dc credit flag", p))
    `CHK(ndc_ok[p] == (ndc_cnt[p] != 0), $sformatf("port %0d ndc credit flag", p))
    `CHK(snp_ok[p] == (snp_cnt[p] != 0), $sformatf("port %0d snoop credit flag", p))
    if (exp_fwd[p]) begin
      `CHK(fwd_vld[p] && fwd_id[p] == exp_fwd_id[p], $sformatf("port %0d snoop response lost", p))
    end else begin
      `CHK(!fwd_vld[p], $sformatf("port %0d unexpected snoop response", p))
    end
    if (perr_vld[p]) match_perr(p);
    if (perr_lost[p]) lost_seen[p]++;
    if (!relaxed_perr[p]) begin
      if (!loose_srsp[p] && !loose_cdt[p])
        `CHK(!perr_lost[p], $sformatf("port %0d protocol error lost", p))
      if (exp_req_cyc[p].size() != 0)
        `CHK(cyc - exp_req_cyc[p][0] <= PERR_LATENCY, $sformatf("port %0d request error late", p))
      if (exp_srsp_cyc[p].size() != 0)
        `CHK(cyc - exp_srsp_cyc[p][0] <= PERR_LATENCY, $sformatf("port %0d snoop error late", p))
      if (exp_cdt_cyc[p].size() != 0)
        `CHK(cyc - exp_cdt_cyc[p][0] <= PERR_LATENCY, $sformatf("port %0d credit error late", p))
    end
  endtask

  task automatic match_perr(int p);
    int k = perr_kind[p];
    seen_kind[p][k]++;
    if (relaxed_perr[p]) return;
    if (k >= 1 && k <= 3) begin
      if (exp_req_kind[p].size() == 0) begin
        `CHK(0, $sformatf("port %0d unexpected protocol error kind %0d", p, k))
        return;
      end
      `CHK(exp_req_kind[p][0] == k && exp_req_tag[p][0] == perr_tag[p], $sformatf(
           "port %0d error kind %0d tag %h, expected kind %0d tag %h",
           p,
           k,
           perr_tag[p],
           exp_req_kind[p][0],
           exp_req_tag[p][0]
           ))
      void'(exp_req_kind[p].pop_front());
      void'(exp_req_tag[p].pop_front());
      void'(exp_req_cyc[p].pop_front());
    end else if (k == 4) begin
      if (loose_srsp[p]) return;
      `CHK(exp_srsp_cyc[p].size() != 0, $sformatf("port %0d unexpected snoop error", p))
      if (exp_srsp_cyc[p].size() != 0) begin
        `CHK(perr_tag[p] == 16'(exp_srsp_id[p][0]), $sformatf(
             "port %0d snoop error tag %h, expected %h", p, perr_tag[p], exp_srsp_id[p][0]))
        void'(exp_srsp_cyc[p].pop_front());
        void'(exp_srsp_id[p].pop_front());
      end
    end else if (k == 5) begin
      if (loose_cdt[p]) return;
      `CHK(exp_cdt_cyc[p].size() != 0, $sformatf("port %0d unexpected credit error", p))
      if (exp_cdt_cyc[p].size() != 0) void'(exp_cdt_cyc[p].pop_front());
    end else begin
      `CHK(0, $sformatf("port %0d bad error kind %0d", p, k))
    end
  endtask

  task automatic expect_req_err(int p, int kind, bit [15:0] tag);
    made_kind[p][kind]++;
    if (relaxed_perr[p]) return;
    exp_req_kind[p].push_back(kind);
    exp_req_tag[p].push_back(tag);
    exp_req_cyc[p].push_back(cyc);
  endtask

  // store read returns
  task automatic sample_store();
    for (int c = 0; c < C; c++) begin
      if (rd_dvld[c]) begin
        if (ch_ret[c].size() == 0) begin
          `CHK(0, $sformatf("channel %0d data with no read", c))
        end else begin
          req_c r = ch_ret[c].pop_front();
          int   g = ch_ret_cyc[c].pop_front();
          `CHK(cyc - g == 2, $sformatf("channel %0d data %0d cycles after grant", c, cyc - g))
          `CHK(rd_data[c*512+:512] == r.data && rd_mask[c*64+:64] == r.stored_mask(), $sformatf(
               "channel %0d port %0d slot %0d data mismatch", c, r.port, r.slot))
          reads_checked++;
          free_q[r.port*3+c].push_back(r);
        end
      end else if (ch_ret[c].size() != 0) begin
        `CHK(cyc - ch_ret_cyc[c][0] < 2, $sformatf("channel %0d data missing", c))
      end
    end
  endtask

  // inputs of the cycle
  task automatic drive_port(int p);
    // the synchronized reset closes the port in the cycle it falls
    bit   rdy = ready[p] && rst_drive[p];
    bit   idle = (live_trk[p] == 0) && (live_slot[p] == 0);
    bit   ready_next = rst_drive[p] && (rdy || (init_done && idle));
    bit   send;
    bit   is_write;
    int   adc;
    int   andc;
    int   asnp;
    int   take_dc;
    int   take_ndc;
    int   take_snp;
    int   pops;
    bit   srsp_pass;
    bit   ovf;
    req_c r;

    port_rst_n[p] = rst_drive[p];
    ready_pred[p] = ready_next;
    ready_pred_vld[p] = 1'b1;
    if (rdy && first_ready_cycle[p] < 0) first_ready_cycle[p] = cyc;

    // request
    req_vld[p]  = 1'b0;
    req_op[p]   = 2'($urandom);
    req_tag[p]  = 16'($urandom);
    req_addr[p] = 52'({$urandom, $urandom});
    req_data[p] = rand_data();
    req_mask[p] = {$urandom, $urandom};
    if (pct(p_bad_op[p])) req_op[p] = OP_RSVD;
    else if (pct(p_write[p])) req_op[p] = pct(50) ? OP_WR : OP_PWR;
    else req_op[p] = OP_RD;
    is_write = (req_op[p] == OP_WR) || (req_op[p] == OP_PWR);
    send = pct(p_req[p]);
    if (rdy) begin
      if (hdr_held[p] == 0 && !allow_no_hdr[p]) send = 0;
      if (is_write && wd_held[p] == 0 && !allow_no_wd[p]) send = 0;
    end else if (!junk_sends[p]) begin
      send = 0;
    end
    if (shot[p][0]) begin
      send = 1;
      req_op[p] = OP_RD;
      is_write = 0;
    end
    if (send) begin
      req_vld[p] = 1'b1;
      if (rdy) begin
        sends[p]++;
        if (first_ready_cycle[p] == cyc && hdr_held[p] != 0) accepted_first_ready[p]++;
        if (hdr_held[p] == 0) begin
          expect_req_err(p, 1, req_tag[p]);
        end else begin
          hdr_held[p]--;
          r = new();
          r.port = p;
          r.op = req_op[p];
          r.tag = req_tag[p];
          r.line = req_addr[p][51:6];
          r.data = req_data[p];
          r.mask = req_mask[p];
          r.slot = -1;
          r.idx = -1;
          r.sent = cyc;
          if (is_write) begin
            if (wd_held[p] > 0) begin
              wd_held[p]--;
              r.has_slot = 1;
              live_slot[p]++;
              wd_cur[p] = r;
            end else begin
              r.perr = 1;
              expect_req_err(p, 2, req_tag[p]);
            end
          end
          if (req_op[p] == OP_RSVD) begin
            r.perr = 1;
            expect_req_err(p, 3, req_tag[p]);
          end
          exp_launch[p].push_back(r);
          unlaunched[p]++;
          live_trk[p]++;
        end
      end
    end

    // snoops to the host and its responses
    // every credited response is forwarded; a bad-ID report of the snoop
    // filter is a kind-4 error with the ID as its tag
    snp_take[p] = snoops_on[p] && snp_ok[p] && snp_pend[p] < 60 && pct(20);
    take_snp = snp_take[p];
    srsp_vld[p] = 1'b0;
    srsp_id[p] = 6'($urandom);
    srsp_pass = 0;
    next_fwd[p] = 0;
    next_srsp_ret[p] = 0;
    sfbad[p] = pct(p_srsp_bad[p]) || shot[p][1];
    sfbad_id[p] = 6'($urandom);
    if (rdy || junk_sends[p]) begin
      if ((snp_pend[p] > 0 && pct(40)) || pct(p_srsp_any[p])) srsp_vld[p] = 1'b1;
    end
    if (srsp_vld[p] && rdy) begin
      // credits return every cycle, so a host never runs out of them
      `CHK(snp_held[p] > 0, $sformatf("port %0d holds no snoop-response credit", p))
      if (snp_held[p] > 0) begin
        snp_held[p]--;
        next_srsp_ret[p] = 1;
        next_fwd[p] = 1;
        next_fwd_id[p] = srsp_id[p];
        if (snp_pend[p] > 0) srsp_pass = 1;
        else fwd_unsolicited++;
      end
    end
    if (sfbad[p]) begin
      made_kind[p][4]++;
      if (!relaxed_perr[p] && !loose_srsp[p]) begin
        exp_srsp_cyc[p].push_back(cyc);
        exp_srsp_id[p].push_back(sfbad_id[p]);
      end
    end

    // outbound credits from the host
    adc  = 0;
    andc = 0;
    asnp = 0;
    if (rdy || junk_sends[p]) begin
      if (dc_cnt[p] < 120) adc = $urandom_range(3, 0);
      if (ndc_cnt[p] < 120) andc = $urandom_range(3, 0);
      if (snp_cnt[p] < 120) asnp = $urandom_range(1, 0);
      if (cdt_flood[p][0] || shot[p][2]) adc = 3;
      if (cdt_flood[p][1]) andc = 3;
      if (cdt_flood[p][2]) asnp = 3;
    end
    add_dc[p]  = 2'(adc);
    add_ndc[p] = 2'(andc);
    add_snp[p] = 2'(asnp);
    if (!rdy) begin
      adc  = 0;
      andc = 0;
      asnp = 0;
    end

    // reservation in the pd_qos buffer
    hold[p] = hold_mode[p];
    resv_start[p] = resv[p];
    pops = 0;
    if (!resv_stall[p]) pops = pop_all[p] ? clip(resv[p], 2) : clip($urandom_range(2, 0), resv[p]);
    buf_pop[p] = 2'(pops);
    drop[p] = !resv_stall[p] && !pop_all[p] && (resv[p] > pops) && pct(10);
    resv[p] -= pops + int'(drop[p]);

    // completions, sent with a credit or dropped while the port is in reset
    done_dc[p] = null;
    done_ndc[p] = null;
    dc_free[p] = 1'b0;
    ndc_free[p] = 1'b0;
    dc_take[p] = 1'b0;
    ndc_take[p] = 1'b0;
    dc_idx[p] = 8'($urandom);
    ndc_idx[p] = 8'($urandom);
    take_dc = 0;
    take_ndc = 0;
    if (!comp_stall[p] && comp_dc[p].size() != 0 && (!rdy || dc_cnt[p] > 0) && pct(p_comp[p])) begin
      int i = $urandom_range(comp_dc[p].size() - 1, 0);
      r = comp_dc[p][i];
      comp_dc[p].delete(i);
      dc_idx[p] = 8'(r.idx);
      dc_free[p] = 1'b1;
      dc_take[p] = rdy;
      take_dc = rdy;
      done_dc[p] = r;
      trk_owner[p][r.idx] = null;
      live_trk[p]--;
    end
    if (!comp_stall[p] && comp_ndc[p].size() != 0 && (!rdy || ndc_cnt[p] > 0) && pct(
            p_comp[p]
        )) begin
      int i = $urandom_range(comp_ndc[p].size() - 1, 0);
      r = comp_ndc[p][i];
      comp_ndc[p].delete(i);
      ndc_idx[p] = 8'(r.idx);
      ndc_free[p] = 1'b1;
      ndc_take[p] = rdy;
      take_ndc = rdy;
      done_ndc[p] = r;
      trk_owner[p][r.idx] = null;
      live_trk[p]--;
    end

    // slot releases: two channels and the map error path
    sfree_vld[p] = '0;
    sfree[p] = 21'($urandom);
    for (int s = 0; s < 3; s++) begin
      if (!free_stall[p] && free_q[p*3+s].size() != 0 && pct(70)) begin
        r = free_q[p*3+s].pop_front();
        sfree_vld[p][s] = 1'b1;
        sfree[p][s*7+:7] = 7'(r.slot);
        slot_owner[p][r.slot] = null;
        live_slot[p]--;
        if (!r.early_done) comp_ndc[p].push_back(r);
      end
    end

    // block-side credit counts for the next cycle
    ovf = 0;
    if (ready_next) begin
      ovf = (dc_cnt[p] + adc - take_dc > OUT_MAX) || (ndc_cnt[p] + andc - take_ndc > OUT_MAX) ||
          (snp_cnt[p] + asnp - take_snp > OUT_MAX);
      dc_cnt[p] = clip(dc_cnt[p] + adc - take_dc, OUT_MAX);
      ndc_cnt[p] = clip(ndc_cnt[p] + andc - take_ndc, OUT_MAX);
      snp_cnt[p] = clip(snp_cnt[p] + asnp - take_snp, OUT_MAX);
      snp_pend[p] = snp_pend[p] + take_snp - int'(srsp_pass);
    end else begin
      dc_cnt[p]   = 0;
      ndc_cnt[p]  = 0;
      snp_cnt[p]  = 0;
      snp_pend[p] = 0;
    end
    if (ovf) begin
      made_kind[p][5]++;
      if (!relaxed_perr[p] && !loose_cdt[p]) exp_cdt_cyc[p].push_back(cyc);
    end
    shot[p] = 0;
  endtask

  task automatic drive_store();
    for (int c = 0; c < C; c++) begin
      if (ch_cur[c] == null && !mem_stall && rd_pending.size() != 0 && pct(80)) begin
        int i = $urandom_range(rd_pending.size() - 1, 0);
        ch_cur[c] = rd_pending[i];
        rd_pending.delete(i);
        ch_wait[c] = 0;
      end
      rd_vld[c] = (ch_cur[c] != null);
      rd_slot[c*9+:9] = (ch_cur[c] != null) ? 9'(ch_cur[c].port * 128 + ch_cur[c].slot) : 9'($urandom);
    end
  endtask

  // outputs that depend on this cycle's inputs
  task automatic sample_port(int p);
    req_c r;
    if (out_vld[p]) begin
      launches[p]++;
      `CHK(!hold[p] && resv_start[p] < RESV_TOTAL, $sformatf(
           "port %0d launched past hold or reservation", p))
      if (exp_launch[p].size() == 0) begin
        `CHK(0, $sformatf("port %0d launched with nothing accepted", p))
      end else begin
        r = exp_launch[p].pop_front();
        unlaunched[p]--;
        if (cyc - r.sent < min_latency) min_latency = cyc - r.sent;
        resv[p]++;
        `CHK(out_op[p] == r.op && out_line[p] == r.line && out_perr[p] == r.perr, $sformatf(
             "port %0d launch op %0d line %h perr %0b, expected %0d %h %0b",
             p,
             out_op[p],
             out_line[p],
             out_perr[p],
             r.op,
             r.line,
             r.perr
             ))
        `CHK(trk_owner[p][out_idx[p]] == null, $sformatf(
             "port %0d tracker index %0d in use", p, out_idx[p]))
        r.idx = out_idx[p];
        trk_owner[p][r.idx] = r;
        if (r.has_slot) begin
          `CHK(out_slot[p] == r.slot, $sformatf(
               "port %0d launch slot %0d, written to %0d", p, out_slot[p], r.slot))
          if (pct(15)) free_q[p*3+2].push_back(r);
          else rd_pending.push_back(r);
          // the order of a slot release and the completion is free here
          if (pct(p_early[p])) begin
            r.early_done = 1;
            comp_ndc[p].push_back(r);
          end
        end else if (r.perr || r.op != OP_RD || pct(10)) begin
          comp_ndc[p].push_back(r);
        end else begin
          comp_dc[p].push_back(r);
        end
      end
    end

    // store write from the port register
    if (wd_prev[p] != null) begin
      r = wd_prev[p];
      `CHK(wd_vld[p], $sformatf("port %0d write data not stored", p))
      `CHK(wd_data[p*512+:512] == r.data && wd_mask[p*64+:64] == r.stored_mask(), $sformatf(
           "port %0d write data or mask wrong", p))
      `CHK(slot_owner[p][wd_slot[p*7+:7]] == null, $sformatf(
           "port %0d slot %0d written while held", p, wd_slot[p*7+:7]))
      r.slot = wd_slot[p*7+:7];
      slot_owner[p][r.slot] = r;
    end else begin
      `CHK(!wd_vld[p], $sformatf("port %0d unexpected store write", p))
    end
    wd_prev[p] = wd_cur[p];
    wd_cur[p]  = null;

    // tag lookups
    if (done_dc[p] != null) `CHK(dc_tag[p] == done_dc[p].tag, $sformatf("port %0d dc tag", p))
    if (done_ndc[p] != null) `CHK(ndc_tag[p] == done_ndc[p].tag, $sformatf("port %0d ndc tag", p))
    if (done_dc[p] != null && done_ndc[p] != null) double_tag_cycles++;

    exp_fwd[p] = next_fwd[p];
    exp_fwd_id[p] = next_fwd_id[p];
    exp_srsp_ret[p] = next_srsp_ret[p];
  endtask

  task automatic sample_grants();
    if (rd_vld == 2'b11 && rd_slot[8:7] == rd_slot[17:16]) conflict_cycles++;
    for (int c = 0; c < C; c++) begin
      if (rd_gnt[c]) begin
        `CHK(ch_cur[c] != null, $sformatf("channel %0d granted with no read", c))
        ch_ret[c].push_back(ch_cur[c]);
        ch_ret_cyc[c].push_back(cyc);
        ch_cur[c] = null;
      end else if (ch_cur[c] != null) begin
        ch_wait[c]++;
        `CHK(ch_wait[c] <= 1, $sformatf("channel %0d waited %0d cycles", c, ch_wait[c]))
      end
    end
    if (wd_vld == 4'hf) four_write_cycles++;
  endtask

  // cycle engine
  bit running = 0;

  initial begin
    forever begin
      @(negedge clk);
      cyc++;
      if (cyc > WATCHDOG) begin
        `CHK(0, "watchdog expired")
        finish_test();
      end
      if (running) begin
        for (int p = 0; p < P; p++) sample_regs(p);
        sample_store();
        init_done = init_drive;
        for (int p = 0; p < P; p++) drive_port(p);
        drive_store();
        #1;
        for (int p = 0; p < P; p++) sample_port(p);
        sample_grants();
      end
    end
  end

  task automatic finish_test();
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "pd_hin unit test failed");
    $finish;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic set_traffic(int p, int req, int write);
    p_req[p]   = req;
    p_write[p] = write;
  endtask

  task automatic quiesce(int cycles);
    for (int p = 0; p < P; p++) begin
      p_req[p] = 0;
      p_bad_op[p] = 0;
      p_srsp_bad[p] = 0;
      snoops_on[p] = 0;
      cdt_flood[p] = 0;
    end
    wait_cycles(cycles);
  endtask

  function automatic bit all_drained(int p);
    return exp_launch[p].size() == 0 && live_trk[p] == 0 && live_slot[p] == 0 &&
        exp_req_kind[p].size() == 0 && exp_srsp_cyc[p].size() == 0 && exp_cdt_cyc[p].size() == 0;
  endfunction

  task automatic check_full_credits(string where);
    for (int p = 0; p < P; p++) begin
      `CHK(all_drained(p), $sformatf("%s: port %0d not drained", where, p))
      `CHK(hdr_held[p] == HDR_TOTAL && wd_held[p] == WD_TOTAL && snp_held[p] == SNP_TOTAL,
           $sformatf(
           "%s: port %0d holds %0d/%0d/%0d credits", where, p, hdr_held[p], wd_held[p], snp_held[p]
           ))
    end
  endtask

  // errors from several sources in one cycle, each reported once
  task automatic error_shot(int p, bit [2:0] sources, int events);
    int seen = seen_kind[p][1] + seen_kind[p][4] + seen_kind[p][5];
    shot[p] = sources;
    wait_cycles(10);
    `CHK(seen_kind[p][1] + seen_kind[p][4] + seen_kind[p][5] == seen + events, $sformatf(
         "errors from sources %b not all reported", sources))
  endtask

  int seed;
  int mark[P];
  int t0;
  int mark_kind[8];
  int made_shots[8];

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_pd_hin seed %0d", seed);
    for (int p = 0; p < P; p++) begin
      rst_drive[p] = 1;
      port_rst_n[p] = 1;
      req_vld[p] = 0;
      srsp_vld[p] = 0;
      add_dc[p] = 0;
      add_ndc[p] = 0;
      add_snp[p] = 0;
      hold[p] = 0;
      buf_pop[p] = 0;
      drop[p] = 0;
      sfree_vld[p] = 0;
      dc_free[p] = 0;
      ndc_free[p] = 0;
      dc_take[p] = 0;
      ndc_take[p] = 0;
      snp_take[p] = 0;
      sfbad[p] = 0;
      first_ready_cycle[p] = 0;
      p_comp[p] = 70;
      p_early[p] = 20;
    end
    rd_vld = 0;

    // global reset, then the port stays down until initialization ends
    repeat (4) @(posedge clk);
    rst_n   = 1;
    running = 1;
    wait_cycles(40);
    for (int p = 0; p < P; p++) `CHK(!ready[p], "port ready before initialization finished")
    init_drive = 1;
    wait_cycles(60);
    check_full_credits("after initialization");

    // random traffic on all ports, reserved opcodes and snoops included
    for (int p = 0; p < P; p++) begin
      set_traffic(p, 60, 40);
      p_bad_op[p]  = 3;
      snoops_on[p] = 1;
    end
    wait_cycles(3000);

    // requests without a header credit while the launch is held
    hold_mode[2] = 1;
    allow_no_hdr[2] = 1;
    set_traffic(2, 100, 0);
    p_bad_op[2] = 0;
    wait_cycles(60);
    `CHK(made_kind[2][1] > 0, "no request without a header credit was sent")
    allow_no_hdr[2] = 0;
    hold_mode[2] = 0;
    set_traffic(2, 60, 40);
    wait_cycles(200);

    // writes without a write-data credit while slots stay held
    free_stall[3]  = 1;
    allow_no_wd[3] = 1;
    set_traffic(3, 100, 100);
    p_bad_op[3] = 0;
    wait_cycles(400);
    `CHK(made_kind[3][2] > 0, "no write without a write-data credit was sent")
    free_stall[3]  = 0;
    allow_no_wd[3] = 0;
    set_traffic(3, 60, 40);
    wait_cycles(300);

    // bad-ID reports of the snoop filter, and responses with no snoop sent,
    // which pd_hin forwards
    p_bad_op[1]   = 0;
    p_srsp_bad[1] = 5;
    p_srsp_any[1] = 5;
    wait_cycles(400);
    p_srsp_bad[1] = 0;
    p_srsp_any[1] = 0;
    `CHK(made_kind[1][4] > 0, "no bad-ID report was sent")
    `CHK(fwd_unsolicited > 0, "no response without a snoop was sent")

    // outbound credit overflow
    p_bad_op[0]   = 0;
    comp_stall[0] = 1;
    snoops_on[0]  = 0;
    for (int k = 0; k < 3; k++) begin
      mark[0] = made_kind[0][5];
      cdt_flood[0] = 3'(1 << k);
      wait_cycles(120);
      `CHK(made_kind[0][5] - mark[0] > 10, $sformatf("credit count %0d did not overflow", k))
    end
    `CHK(dc_cnt[0] == OUT_MAX && ndc_cnt[0] == OUT_MAX && snp_cnt[0] == OUT_MAX,
         "credit counts did not saturate")
    cdt_flood[0]  = 0;
    comp_stall[0] = 0;
    snoops_on[0]  = 1;
    wait_cycles(300);

    // three error sources in one cycle
    quiesce(400);
    hold_mode[1]  = 1;
    comp_stall[1] = 1;
    set_traffic(1, 100, 0);
    wait_cycles(80);
    set_traffic(1, 0, 0);
    cdt_flood[1] = 1;
    wait_cycles(90);
    cdt_flood[1] = 0;
    wait_cycles(20);
    `CHK(hdr_held[1] == 0 && dc_cnt[1] == OUT_MAX, "triple error setup failed")
    error_shot(1, 3'b111, 3);
    error_shot(1, 3'b010, 1);
    error_shot(1, 3'b111, 3);
    error_shot(1, 3'b001, 1);
    error_shot(1, 3'b111, 3);
    error_shot(1, 3'b100, 1);
    error_shot(1, 3'b011, 2);

    // error flood: reported at one a cycle, the rest flagged as lost
    relaxed_perr[1] = 1;
    allow_no_hdr[1] = 1;
    set_traffic(1, 100, 0);
    p_srsp_bad[1] = 100;
    cdt_flood[1] = 1;
    mark[1] = seen_kind[1][1] + seen_kind[1][4] + seen_kind[1][5];
    t0 = cyc;
    wait_cycles(40);
    set_traffic(1, 0, 0);
    p_srsp_bad[1] = 0;
    cdt_flood[1]  = 0;
    wait_cycles(10);
    `CHK(seen_kind[1][1] + seen_kind[1][4] + seen_kind[1][5] - mark[1] >= 38,
         "error flood not reported at one a cycle")
    `CHK(lost_seen[1] > 0, "error flood lost nothing")
    for (int k = 1; k <= 5; k++) `CHK(seen_kind[1][k] <= made_kind[1][k], "more errors than made")
    wait_cycles(20);

    // overflows and requests among snoop-response errors sent every cycle
    `CHK(hdr_held[1] == 0 && dc_cnt[1] == OUT_MAX, "overflow turn setup failed")
    relaxed_perr[1] = 0;
    loose_srsp[1]   = 1;
    p_srsp_bad[1]   = 100;
    for (int k = 0; k < 8; k++) begin
      mark_kind[k]  = seen_kind[1][k];
      made_shots[k] = made_kind[1][k];
    end
    wait_cycles(6);
    for (int i = 0; i < 24; i++) begin
      shot[1] = (i % 3 == 0) ? 3'b101 : 3'b100;
      wait_cycles($urandom_range(16, 10));
    end
    p_srsp_bad[1] = 0;
    wait_cycles(PERR_LATENCY + 4);
    `CHK(made_kind[1][5] - made_shots[5] == 24 && made_kind[1][1] - made_shots[1] == 8,
         "overflow turn stimulus wrong")
    `CHK(seen_kind[1][5] - mark_kind[5] == 24, $sformatf(
         "%0d of 24 overflows reported among snoop errors", seen_kind[1][5] - mark_kind[5]))
    `CHK(seen_kind[1][1] - mark_kind[1] == 8, $sformatf(
         "%0d of 8 request errors reported among snoop errors", seen_kind[1][1] - mark_kind[1]))
    `CHK(seen_kind[1][4] - mark_kind[4] > 100 && seen_kind[1][4] <= made_kind[1][4],
         "snoop errors not reported during the overflow case")
    loose_srsp[1] = 0;

    // requests among credit overflows sent every cycle
    loose_cdt[1]  = 1;
    cdt_flood[1]  = 1;
    for (int k = 0; k < 8; k++) begin
      mark_kind[k]  = seen_kind[1][k];
      made_shots[k] = made_kind[1][k];
    end
    wait_cycles(6);
    for (int i = 0; i < 8; i++) begin
      shot[1] = 3'b001;
      wait_cycles($urandom_range(16, 10));
    end
    cdt_flood[1] = 0;
    wait_cycles(PERR_LATENCY + 4);
    `CHK(made_kind[1][1] - made_shots[1] == 8 && made_kind[1][5] - made_shots[5] > 80,
         "request turn stimulus wrong")
    `CHK(seen_kind[1][1] - mark_kind[1] == 8, $sformatf(
         "%0d of 8 request errors reported among overflows", seen_kind[1][1] - mark_kind[1]))
    `CHK(seen_kind[1][5] - mark_kind[5] >= made_kind[1][5] - made_shots[5] - 8, $sformatf(
         "%0d of %0d overflows reported among request errors",
         seen_kind[1][5] - mark_kind[5],
         made_kind[1][5] - made_shots[5]
         ))
    loose_cdt[1] = 0;
    allow_no_hdr[1] = 0;
    hold_mode[1] = 0;
    comp_stall[1] = 0;
    quiesce(600);
    check_full_credits("after error cases");

    // write flood from all four ports into the store
    for (int p = 0; p < P; p++) set_traffic(p, 100, 100);
    wait_cycles(2000);
    `CHK(four_write_cycles > 100, "store never took four writes in one cycle")
    quiesce(600);
    check_full_credits("after write flood");

    // one read a cycle on one port
    set_traffic(0, 100, 0);
    pop_all[0] = 1;
    p_comp[0]  = 100;
    wait_cycles(100);
    mark[0] = launches[0];
    t0 = sends[0];
    wait_cycles(1000);
    `CHK(launches[0] - mark[0] >= 995, $sformatf(
         "port 0 launched %0d in 1000 cycles", launches[0] - mark[0]))
    `CHK(sends[0] - t0 >= 995, $sformatf("port 0 sent %0d in 1000 cycles", sends[0] - t0))
    pop_all[0] = 0;
    p_comp[0]  = 70;
    quiesce(400);

    // reservation limit of the pd_qos buffer
    resv_stall[2] = 1;
    comp_stall[2] = 1;
    set_traffic(2, 100, 0);
    wait_cycles(300);
    `CHK(resv[2] == RESV_TOTAL, $sformatf("reservation reached %0d", resv[2]))
    resv_stall[2] = 0;
    comp_stall[2] = 0;
    quiesce(500);
    check_full_credits("after reservation limit");

    // tag tracker full
    comp_stall[2] = 1;
    set_traffic(2, 100, 0);
    wait_cycles(500);
    `CHK(live_trk[2] == TRK_TOTAL, $sformatf("tracker reached %0d entries", live_trk[2]))
    comp_stall[2] = 0;
    quiesce(500);
    check_full_credits("after tracker full");

    // port reset with requests in flight while the others run
    p_early[1] = 100;
    for (int p = 0; p < P; p++) begin
      set_traffic(p, 60, 40);
      snoops_on[p] = 1;
    end
    wait_cycles(300);
    hold_mode[1] = 1;
    wait_cycles(20);
    comp_stall[1] = 1;
    free_stall[1] = 1;
    junk_sends[1] = 1;
    rst_drive[1]  = 0;
    for (int p = 0; p < P; p++) mark[p] = launches[p];
    wait_cycles(5);
    `CHK(!ready[1], "port 1 still ready in reset")
    `CHK(live_trk[1] > 0 && live_slot[1] > 0 && exp_launch[1].size() > 0,
         "port 1 reset without requests in flight")
    hold_mode[1] = 0;
    wait_cycles(20);
    rst_drive[1] = 1;
    wait_cycles(150);
    `CHK(!ready[1], "port 1 left reset with requests in flight")
    `CHK(live_trk[1] > 0, "port 1 drained before its completions were released")
    for (int p = 0; p < P; p++) begin
      if (p != 1)
        `CHK(launches[p] - mark[p] > 50, $sformatf("port %0d stalled by port 1 reset", p))
    end
    first_ready_cycle[1] = -1;
    accepted_first_ready[1] = 0;
    junk_sends[1] = 0;
    set_traffic(1, 100, 40);
    comp_stall[1] = 0;
    wait_cycles(60);
    `CHK(live_trk[1] == 0 && live_slot[1] > 0, "port 1 reset drain without slots held last")
    `CHK(!ready[1], "port 1 left reset with write slots held")
    free_stall[1] = 0;
    p_early[1] = 20;
    wait_cycles(300);
    `CHK(ready[1], "port 1 did not leave reset after draining")
    `CHK(first_ready_cycle[1] > 0 && accepted_first_ready[1] == 1,
         "no request in the first cycle after port reset")

    // an idle port reset leaves at once
    set_traffic(3, 0, 0);
    snoops_on[3] = 0;
    wait_cycles(300);
    rst_drive[3] = 0;
    wait_cycles(3);
    rst_drive[3] = 1;
    wait_cycles(3);
    `CHK(ready[3], "idle port 3 did not leave reset")
    set_traffic(3, 60, 40);
    wait_cycles(500);

    // drain
    quiesce(800);
    check_full_credits("at end");
    `CHK(double_tag_cycles > 0, "no cycle with two tag lookups")
    `CHK(conflict_cycles > 0, "no store bank conflict")
    `CHK(reads_checked > 1000, "too few store reads")
    `CHK(min_latency == 2, $sformatf("shortest launch %0d cycles after the request", min_latency))
    for (int p = 0; p < P; p++) begin
      for (int k = 1; k <= 3; k++)
      `CHK(seen_kind[p][k] == made_kind[p][k] || p == 1, $sformatf(
           "port %0d kind %0d count", p, k))
    end
    $display("launches %0d %0d %0d %0d, store reads %0d, double lookups %0d, conflicts %0d",
             launches[0], launches[1], launches[2], launches[3], reads_checked, double_tag_cycles,
             conflict_cycles);
    finish_test();
  end

endmodule
