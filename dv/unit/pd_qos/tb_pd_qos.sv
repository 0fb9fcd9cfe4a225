module tb_pd_qos;

  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int REQS = 5;
  localparam int HOSTS = 4;
  localparam int BG = 4;
  localparam int LDW = PD_LD_W;
  localparam int ONE = 256;
  localparam int WINDOW = 20000;
  localparam longint WATCHDOG = 3_000_000;

  int depth[REQS] = '{PD_QBUF_DEPTH, PD_QBUF_DEPTH, PD_QBUF_DEPTH, PD_QBUF_DEPTH, PD_QBUF_BG_DEPTH};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // dut ports
  logic [HOSTS-1:0] map_req_vld;
  logic [HOSTS-1:0] map_req_chan;
  logic [HOSTS*LDW-1:0] map_req_desc;
  logic bg_req_vld;
  logic bg_req_chan;
  logic [LDW-1:0] bg_req_desc;
  logic qos_bg_pop;
  logic [1:0] qos_gnt_vld;
  logic [2*LDW-1:0] qos_gnt_desc;
  logic [1:0] haz_stop;
  logic [1:0] sf_pass_vld;
  logic [5:0] sf_pass_src;
  logic [1:0] mem_b_vld;
  logic [2*PD_RID_W-1:0] mem_b_rid;
  logic [1:0] rsp_rd_retire_vld;
  logic [5:0] rsp_rd_retire_src;
  logic [HOSTS*2-1:0] qos_buf_pop;
  logic [HOSTS*2-1:0] qos_load;
  logic [HOSTS*2-1:0] qos_reg_held;
  logic [HOSTS-1:0] hin_port_rst;
  logic [REQS*8-1:0] csr_qos_weight;
  logic [REQS*16-1:0] csr_qos_peak_int;
  logic [REQS*24-1:0] csr_qos_peak_tol;
  logic [REQS*16-1:0] csr_qos_sust_int;
  logic [REQS*24-1:0] csr_qos_sust_tol;
  logic [REQS*16-1:0] csr_qos_guar_int;
  logic [REQS*24-1:0] csr_qos_guar_lim;
  logic [REQS*2*9-1:0] csr_qos_cap;
  logic [REQS*2*7-1:0] csr_qos_park;
  logic [HOSTS*3*9-1:0] csr_qos_load_thr;

  pd_qos u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .mem_b_vld        (mem_b_vld),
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

  // settings as the register file holds them
  class qos_config;
    int weight[REQS];
    int peak_int[REQS];
    int peak_tol[REQS];
    int sust_int[REQS];
    int sust_tol[REQS];
    int guar_int[REQS];
    int guar_lim[REQS];
    int cap[REQS][2];
    int park[REQS][2];
    int thr[HOSTS][3];

    function void reset_values();
      for (int r = 0; r < REQS; r++) begin
        weight[r]   = 1;
        peak_int[r] = 0;
        peak_tol[r] = 0;
        sust_int[r] = 0;
        sust_tol[r] = 0;
        guar_int[r] = 0;
        guar_lim[r] = 0;
        for (int c = 0; c < 2; c++) begin
          cap[r][c]  = (r == BG) ? 0 : 64;
          park[r][c] = (r == BG) ? 0 : 16;
        end
      end
      for (int h = 0; h < HOSTS; h++) begin
        thr[h][0] = 64;
        thr[h][1] = 128;
        thr[h][2] = 192;
      end
    endfunction
  endclass

  // generic cell rate algorithm, virtual scheduling form, times in 1/256 cycle
  class cell_rate_model;
    longint tat  [REQS];
    string  name;

    function new(string n);
      name = n;
      foreach (tat[r]) tat[r] = 0;
    endfunction

    function bit conforms(int r, longint now, int interval, int tolerance);
      if (interval == 0) return 1;
      return now >= tat[r] - tolerance;
    endfunction

    function void grant(int r, longint now, int interval);
      if (interval == 0) return;
      tat[r] = (now > tat[r] ? now : tat[r]) + interval;
    endfunction

    function void restart(int r, longint now);
      tat[r] = now;
    endfunction
  endclass

  // memory side returns: park release at issue, then the cap release
  class lane_return;
    longint pass_due[REQS][2][$];
    longint rd_due[REQS][2][$];
    longint wr_due[REQS][2][$];
    int pass_delay;
    int retire_delay;
    int jitter;
    bit hold_retire[REQS];
    bit hold_pass[REQS];
    int next_pass[2];
    int next_rd[2];
    int next_wr[2];

    function new();
      pass_delay = 4;
      retire_delay = 40;
      jitter = 0;
      foreach (hold_retire[r]) begin
        hold_retire[r] = 0;
        hold_pass[r]   = 0;
      end
      next_pass = '{0, 0};
      next_rd   = '{0, 0};
      next_wr   = '{0, 0};
    endfunction

    function void granted(int r, int c, bit is_read, longint now);
      int extra = (jitter > 0) ? $urandom_range(jitter, 0) : 0;
      pass_due[r][c].push_back(now + pass_delay + extra);
      if (is_read) rd_due[r][c].push_back(now + pass_delay + retire_delay + extra);
      else wr_due[r][c].push_back(now + pass_delay + retire_delay + extra);
    endfunction

    function int pick(ref longint due[REQS][2][$], input int c, input longint now,
                      input bit pass_kind, ref int next[2]);
      for (int k = 0; k < REQS; k++) begin
        int r = (next[c] + k) % REQS;
        bit held = pass_kind ? hold_pass[r] : hold_retire[r];
        if (!held && due[r][c].size() > 0 && due[r][c][0] <= now) begin
          void'(due[r][c].pop_front());
          next[c] = (r + 1) % REQS;
          return r;
        end
      end
      return -1;
    endfunction

    function int pending();
      int n = 0;
      for (int r = 0; r < REQS; r++)
        for (int c = 0; c < 2; c++)
          n += pass_due[r][c].size() + rd_due[r][c].size() + wr_due[r][c].size();
      return n;
    endfunction
  endclass

  qos_config cfg = new();
  cell_rate_model peak = new("peak");
  cell_rate_model sust = new("sustained");
  lane_return lanes = new();

  // test bookkeeping
  int cases_passed = 0;
  int cases_failed = 0;
  int errors = 0;
  string case_name = "reset";
  longint cyc = 0;

  function void error(string msg);
    errors++;
    if (errors <= 20) $display("ERROR [%s] cycle %0d: %s", case_name, cyc, msg);
  endfunction

  // sources
  int src_rate[REQS];
  int src_chan_mode[REQS];
  int src_lane0_pm[REQS];
  int src_read_pm[REQS];
  int src_limit[REQS];
  int sent[REQS];
  int popped[REQS];
  int seq[REQS];
  longint arrival_cyc[REQS][2][$];
  int expect_seq[REQS][2][$];

  // model counts
  int outstanding[REQS][2];
  int reserved[REQS][2];
  int max_outstanding[REQS][2];
  int max_reserved[REQS][2];
  int lane_reserved_max[2];
  int pend_rd[2];
  int pend_wr[2];
  int pend_pass[2];
  longint rst_exit[REQS];

  // measurements
  longint grants[REQS];
  longint grants_chan[REQS][2];
  longint double_cycles[REQS];
  longint last_latency;
  longint last_grant_cyc[REQS];
  int stop_grants[2];
  longint cap_held[REQS][2];
  longint park_held[REQS][2];

  // regulator holds, checked against the model before this cycle's grants are applied
  longint held_seen[HOSTS][2];
  longint held_expected[HOSTS][2];

  function void clear_stats();
    foreach (held_seen[h]) begin
      held_seen[h] = '{0, 0};
      held_expected[h] = '{0, 0};
    end
    foreach (grants[r]) begin
      grants[r] = 0;
      double_cycles[r] = 0;
      for (int c = 0; c < 2; c++) begin
        grants_chan[r][c] = 0;
        cap_held[r][c] = 0;
        park_held[r][c] = 0;
        max_outstanding[r][c] = 0;
        max_reserved[r][c] = 0;
      end
    end
    lane_reserved_max = '{0, 0};
  endfunction

  longint config_cyc = 0;

  function void drive_config();
    config_cyc = cyc;
    for (int r = 0; r < REQS; r++) begin
      csr_qos_weight[r*8+:8] = cfg.weight[r][7:0];
      csr_qos_peak_int[r*16+:16] = cfg.peak_int[r][15:0];
      csr_qos_peak_tol[r*24+:24] = cfg.peak_tol[r][23:0];
      csr_qos_sust_int[r*16+:16] = cfg.sust_int[r][15:0];
      csr_qos_sust_tol[r*24+:24] = cfg.sust_tol[r][23:0];
      csr_qos_guar_int[r*16+:16] = cfg.guar_int[r][15:0];
      csr_qos_guar_lim[r*24+:24] = cfg.guar_lim[r][23:0];
      for (int c = 0; c < 2; c++) begin
        csr_qos_cap[(r*2+c)*9+:9]  = cfg.cap[r][c][8:0];
        csr_qos_park[(r*2+c)*7+:7] = cfg.park[r][c][6:0];
      end
    end
    for (int h = 0; h < HOSTS; h++)
    for (int k = 0; k < 3; k++) csr_qos_load_thr[(h*3+k)*9+:9] = cfg.thr[h][k][8:0];
  endfunction

  function automatic logic [LDW-1:0] make_desc(int r, int s, bit is_read);
    logic [LDW-1:0] d = '0;
    d[PD_LD_IDX_LSB+:8] = s[7:0];
    d[PD_LD_SRC_LSB+:3] = r[2:0];
    d[PD_LD_OP_LSB+:3] = is_read ? PD_LOP_RD : PD_LOP_WR;
    d[PD_LD_CLINE_LSB+:31] = s[30:0];
    d[PD_LD_EPOCH] = s[0];
    return d;
  endfunction

  bit greedy[REQS];
  logic [1:0] stop_prev = 2'b00;
  longint greedy_cycles;

  // grants the model allows at this time: none, one, or two when the second still conforms
  function automatic int allowed_grants(int r, longint now);
    longint peak_tat = peak.tat[r];
    longint sust_tat = sust.tat[r];
    int n = 0;
    if (peak.conforms(
            r, now, cfg.peak_int[r], cfg.peak_tol[r]
        ) && sust.conforms(
            r, now, cfg.sust_int[r], cfg.sust_tol[r]
        )) begin
      n = 1;
      peak.grant(r, now, cfg.peak_int[r]);
      sust.grant(r, now, cfg.sust_int[r]);
      if (r != BG && peak.conforms(
              r, now, cfg.peak_int[r], cfg.peak_tol[r]
          ) && sust.conforms(
              r, now, cfg.sust_int[r], cfg.sust_tol[r]
          ))
        n = 2;
    end
    peak.tat[r] = peak_tat;
    sust.tat[r] = sust_tat;
    return n;
  endfunction

  // long-run rate of a requester that always has work on both lanes
  function automatic real greedy_rate(int pint, int ptol, int sint, int stol, int cycles);
    cell_rate_model p = new("p");
    cell_rate_model q = new("q");
    longint n = 0;
    for (longint t = 0; t < 2 * cycles; t++) begin
      for (int k = 0; k < 2; k++) begin
        if (p.conforms(0, t * ONE, pint, ptol) && q.conforms(0, t * ONE, sint, stol)) begin
          p.grant(0, t * ONE, pint);
          q.grant(0, t * ONE, sint);
          if (t >= cycles) n++;
        end
      end
    end
    return real'(n) / cycles;
  endfunction

  function automatic bit head_open(int r, int c);
    return expect_seq[r][c].size() > 0 && arrival_cyc[r][c][0] <= cyc - 2 &&
        outstanding[r][c] < cfg.cap[r][c] && reserved[r][c] < cfg.park[r][c] && !haz_stop[c];
  endfunction

  // deep enough that the prefetch slots hold the head
  function automatic bit head_settled(int r, int c);
    return head_open(r, c) && expect_seq[r][c].size() >= 6 && arrival_cyc[r][c][5] <= cyc - 10;
  endfunction

  function automatic void check_held(longint now);
    if (cyc - config_cyc <= 4) return;
    for (int h = 0; h < HOSTS; h++) begin
      bit stopped[2];
      bit open = head_open(h, 0) || head_open(h, 1);
      bit settled = head_settled(h, 0) || head_settled(h, 1);
      stopped[0] = !peak.conforms(h, now, cfg.peak_int[h], cfg.peak_tol[h]);
      stopped[1] = !sust.conforms(h, now, cfg.sust_int[h], cfg.sust_tol[h]);
      for (int k = 0; k < 2; k++) begin
        string which = (k == 0) ? "peak" : "sustained";
        if (qos_reg_held[h*2+k]) held_seen[h][k]++;
        if (qos_reg_held[h*2+k] && !(open && stopped[k]))
          error($sformatf(
                "host %0d reported held by its %s regulator (model: open %0d, conforms %0d)",
                h,
                which,
                open,
                !stopped[k]
                ));
        if (settled && stopped[k]) begin
          held_expected[h][k]++;
          if (!qos_reg_held[h*2+k])
            error($sformatf("host %0d held by its %s regulator is not reported", h, which));
        end
      end
    end
  endfunction

  // Runs of grants to requesters known to be behind their guarantees, per lane. A
  // run shorter than the limit is judged only after the first grant outside the
  // class, because the run the arbiter carries in is not known to the testbench.
  bit limit_on = 0;
  bit limit_behind[REQS];
  int limit_run[2];
  bit limit_synced[2];
  int limit_forced[2];
  int limit_late[2];
  longint limit_wait_max;

  // a deep list, or a lone head that arrived well after the last pop
  function automatic bit limit_open(int r, int c);
    bit deep = expect_seq[r][c].size() >= 6 && arrival_cyc[r][c][5] <= cyc - 10;
    bit lone = expect_seq[r][c].size() >= 1 && arrival_cyc[r][c][0] <= cyc - 8 &&
        last_grant_cyc[r] <= cyc - 8;
    return (deep || lone) && outstanding[r][c] < cfg.cap[r][c] && reserved[r][c] < cfg.park[r][c];
  endfunction

  function automatic void limit_grant(int r, int c);
    bit open_waiting = 0;
    bit behind_waiting = 0;
    for (int k = 0; k < REQS; k++) begin
      if (!limit_open(k, c)) continue;
      if (limit_behind[k]) behind_waiting = 1;
      else open_waiting = 1;
    end
    if (limit_behind[r]) begin
      limit_run[c]++;
      if (limit_run[c] > 15 && open_waiting)
        error($sformatf(
              "lane %0d: guarantee grant %0d in a row to %0d while a requester not behind waits",
              c,
              limit_run[c],
              r
              ));
    end else begin
      longint since = arrival_cyc[r][c][0];
      if (last_grant_cyc[r] > since) since = last_grant_cyc[r];
      if (cyc - since > limit_wait_max) limit_wait_max = cyc - since;
      if (limit_run[c] > 15) limit_late[c]++;
      if (limit_synced[c] && limit_run[c] < 15 && behind_waiting)
        error($sformatf(
              "lane %0d: requester %0d granted after %0d guarantee grants, a requester behind waits",
              c,
              r,
              limit_run[c]
              ));
      if (limit_synced[c] && behind_waiting) limit_forced[c]++;
      limit_synced[c] = 1;
      limit_run[c] = 0;
    end
  endfunction

  // grant monitor, run at the falling edge of every cycle
  task automatic monitor_grants();
    longint t = cyc - 1;
    longint now = t * ONE;
    int per_req[REQS];

    foreach (per_req[r]) per_req[r] = 0;
    for (int r = 0; r < REQS; r++) begin
      if (rst_exit[r] == t) begin
        peak.restart(r, now);
        sust.restart(r, now);
      end
    end
    check_held(now);

    // a lone requester backlogged on both lanes takes every grant its regulators allow
    for (int r = 0; r < REQS; r++) begin
      if (greedy[r] && stop_prev == 2'b00 && expect_seq[r][0].size() >= 4 &&
          expect_seq[r][1].size() >= 4) begin
        int allowed = allowed_grants(r, now);
        int got = 0;
        for (int c = 0; c < 2; c++)
          if (qos_gnt_vld[c] && qos_gnt_desc[c*LDW+PD_LD_SRC_LSB+:3] == 3'(r)) got++;
        greedy_cycles++;
        if (got != allowed)
          error($sformatf("requester %0d granted %0d, regulators allow %0d", r, got, allowed));
      end
    end
    stop_prev = haz_stop;

    // cycles in which a waiting head is held by its cap or park quota
    for (int r = 0; r < REQS; r++) begin
      for (int c = 0; c < 2; c++) begin
        if (expect_seq[r][c].size() == 0 || arrival_cyc[r][c][0] > cyc - 2) continue;
        if (outstanding[r][c] >= cfg.cap[r][c]) cap_held[r][c]++;
        if (reserved[r][c] >= cfg.park[r][c]) park_held[r][c]++;
      end
    end

    for (int c = 0; c < 2; c++) begin
      if (qos_gnt_vld[c]) begin
        logic [LDW-1:0] d = qos_gnt_desc[c*LDW+:LDW];
        int r = int'(d[PD_LD_SRC_LSB+:3]);
        int s = int'(d[PD_LD_CLINE_LSB+:31]);
        bit is_read = d[PD_LD_OP_LSB+:3] == PD_LOP_RD;
        if (r >= REQS) begin
          error($sformatf("grant on lane %0d with source %0d", c, r));
          continue;
        end
        if (expect_seq[r][c].size() == 0) begin
          error($sformatf("requester %0d lane %0d granted with nothing queued", r, c));
          continue;
        end
        if (limit_on) limit_grant(r, c);
        if (expect_seq[r][c][0] != s)
          error($sformatf(
                "requester %0d lane %0d order: got %0d expected %0d", r, c, s, expect_seq[r][c][0]
                ));
        void'(expect_seq[r][c].pop_front());
        last_latency = cyc - arrival_cyc[r][c].pop_front();
        if (!peak.conforms(r, now, cfg.peak_int[r], cfg.peak_tol[r]))
          error($sformatf(
                "requester %0d peak regulator not conforming (tat %0d now %0d)", r, peak.tat[r], now
                ));
        if (!sust.conforms(r, now, cfg.sust_int[r], cfg.sust_tol[r]))
          error($sformatf(
                "requester %0d sustained regulator not conforming (tat %0d now %0d)",
                r,
                sust.tat[r],
                now
                ));
        peak.grant(r, now, cfg.peak_int[r]);
        sust.grant(r, now, cfg.sust_int[r]);
        if (outstanding[r][c] >= cfg.cap[r][c])
          error($sformatf("requester %0d lane %0d over cap %0d", r, c, cfg.cap[r][c]));
        if (reserved[r][c] >= cfg.park[r][c])
          error($sformatf("requester %0d lane %0d over park quota %0d", r, c, cfg.park[r][c]));
        outstanding[r][c]++;
        reserved[r][c]++;
        if (outstanding[r][c] > max_outstanding[r][c]) max_outstanding[r][c] = outstanding[r][c];
        if (reserved[r][c] > max_reserved[r][c]) max_reserved[r][c] = reserved[r][c];
        lanes.granted(r, c, is_read, cyc);
        grants[r]++;
        grants_chan[r][c]++;
        last_grant_cyc[r] = cyc;
        per_req[r]++;
        if (haz_stop[c]) stop_grants[c]++;
      end
    end
    foreach (per_req[r]) if (per_req[r] == 2) double_cycles[r]++;
    if (per_req[BG] == 2) error("background requester granted twice in one cycle");

    for (int c = 0; c < 2; c++) begin
      int lane_sum = 0;
      for (int r = 0; r < REQS; r++) lane_sum += reserved[r][c];
      if (lane_sum > lane_reserved_max[c]) lane_reserved_max[c] = lane_sum;
      if (lane_sum > PD_PARK_DEPTH)
        error($sformatf("lane %0d holds %0d reservations", c, lane_sum));
      if (stop_grants[c] > PD_STOP_SLACK - 1)
        error($sformatf("lane %0d: %0d grants after stop", c, stop_grants[c]));
    end

    for (int h = 0; h < HOSTS; h++) popped[h] += int'(qos_buf_pop[h*2+:2]);
    popped[BG] += int'(qos_bg_pop);
  endtask

  // memory-side releases: last cycle's inputs take effect now, then new ones are driven
  task automatic drive_returns();
    for (int c = 0; c < 2; c++) begin
      if (pend_pass[c] >= 0) reserved[pend_pass[c]][c]--;
      if (pend_rd[c] >= 0) outstanding[pend_rd[c]][c]--;
      if (pend_wr[c] >= 0) outstanding[pend_wr[c]][c]--;
      pend_pass[c] = lanes.pick(lanes.pass_due, c, cyc, 1, lanes.next_pass);
      pend_rd[c] = lanes.pick(lanes.rd_due, c, cyc, 0, lanes.next_rd);
      pend_wr[c] = lanes.pick(lanes.wr_due, c, cyc, 0, lanes.next_wr);
      sf_pass_vld[c] = pend_pass[c] >= 0;
      sf_pass_src[c*3+:3] = (pend_pass[c] >= 0) ? 3'(pend_pass[c]) : 3'd0;
      rsp_rd_retire_vld[c] = pend_rd[c] >= 0;
      rsp_rd_retire_src[c*3+:3] = (pend_rd[c] >= 0) ? 3'(pend_rd[c]) : 3'd0;
      mem_b_vld[c] = pend_wr[c] >= 0;
      mem_b_rid[c*PD_RID_W+:PD_RID_W] = (pend_wr[c] >= 0) ? {3'(pend_wr[c]), 8'($urandom)} : '0;
    end
  endtask

  // request sources
  task automatic drive_sources();
    map_req_vld = '0;
    bg_req_vld  = 1'b0;
    for (int r = 0; r < REQS; r++) begin
      bit go = src_rate[r] > 0 && sent[r] - popped[r] < depth[r] &&
               (src_limit[r] < 0 || sent[r] < src_limit[r]) &&
               (r == BG || !hin_port_rst[r]) && $urandom_range(
          999, 0
      ) < src_rate[r];
      int c;
      bit is_read;
      logic [LDW-1:0] d;
      if (!go) continue;
      case (src_chan_mode[r])
        1: c = 0;
        2: c = 1;
        3: c = sent[r] % 2;
        4: c = ($urandom_range(999, 0) < src_lane0_pm[r]) ? 0 : 1;
        5: begin
          int fewer = expect_seq[r][0].size() - expect_seq[r][1].size();
          c = fewer < 0 ? 0 : fewer > 0 ? 1 : $urandom_range(1, 0);
        end
        default: c = $urandom_range(1, 0);
      endcase
      is_read = $urandom_range(999, 0) < src_read_pm[r];
      d = make_desc(r, seq[r], is_read);
      expect_seq[r][c].push_back(seq[r]);
      arrival_cyc[r][c].push_back(cyc);
      seq[r]++;
      sent[r]++;
      if (r == BG) begin
        bg_req_vld  = 1'b1;
        bg_req_chan = c[0];
        bg_req_desc = d;
      end else begin
        map_req_vld[r] = 1'b1;
        map_req_chan[r] = c[0];
        map_req_desc[r*LDW+:LDW] = d;
      end
    end
  endtask

  // stop pattern
  int stop_pm;
  bit stop_force[2];

  task automatic drive_stops();
    for (int c = 0; c < 2; c++) begin
      logic nxt = stop_force[c] ? 1'b1 : (stop_pm > 0) ? ($urandom_range(999, 0) < stop_pm) : 1'b0;
      if (nxt && !haz_stop[c]) stop_grants[c] = 0;
      haz_stop[c] = nxt;
    end
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      cyc++;
      monitor_grants();
      drive_returns();
      drive_sources();
      drive_stops();
      if (cyc > WATCHDOG) begin
        $display("ERROR watchdog expired in %s", case_name);
        $fatal(1, "watchdog");
      end
    end
  end

  // test helpers
  task automatic step(int n);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function void sources_off();
    foreach (src_rate[r]) src_rate[r] = 0;
  endfunction

  function void source(int r, int rate_pm, int chan_mode, int read_pm);
    src_rate[r] = rate_pm;
    src_chan_mode[r] = chan_mode;
    src_read_pm[r] = read_pm;
    src_limit[r] = -1;
  endfunction

  function automatic int queued();
    int n = 0;
    for (int r = 0; r < REQS; r++) for (int c = 0; c < 2; c++) n += expect_seq[r][c].size();
    return n;
  endfunction

  // empty every buffer and return, then restore reset settings
  task automatic drain();
    int waited = 0;
    sources_off();
    stop_pm = 0;
    stop_force = '{0, 0};
    foreach (lanes.hold_retire[r]) begin
      lanes.hold_retire[r] = 0;
      lanes.hold_pass[r]   = 0;
    end
    for (int r = 0; r < REQS; r++) begin
      cfg.peak_int[r] = 0;
      cfg.sust_int[r] = 0;
      for (int c = 0; c < 2; c++) begin
        if (cfg.cap[r][c] < 16) cfg.cap[r][c] = 16;
        if (cfg.park[r][c] < 4) cfg.park[r][c] = 4;
      end
    end
    drive_config();
    while ((queued() > 0 || lanes.pending() > 0) && waited < 20000) begin
      step(1);
      waited++;
    end
    step(8);
    if (queued() > 0) begin
      error($sformatf("%0d requests never granted", queued()));
      for (int r = 0; r < REQS; r++)
        for (int c = 0; c < 2; c++)
          if (expect_seq[r][c].size() > 0)
            $display(
                "  requester %0d lane %0d: %0d left, first %0d",
                r,
                c,
                expect_seq[r][c].size(),
                expect_seq[r][c][0]
            );
      $display("  buffer 0: ucnt %0d/%0d occ %0d/%0d fill %b/%b rd %0d/%0d",
               u_dut.g_req[0].u_buf.ucnt_q[0], u_dut.g_req[0].u_buf.ucnt_q[1],
               u_dut.g_req[0].u_buf.occ_q[0], u_dut.g_req[0].u_buf.occ_q[1],
               u_dut.g_req[0].u_buf.fill_q[0], u_dut.g_req[0].u_buf.fill_q[1],
               u_dut.g_req[0].u_buf.rd_q[0], u_dut.g_req[0].u_buf.rd_q[1]);
      $display("  elig %b head %b cap %b park %b", u_dut.u_grant.elig, u_dut.head_rdy,
               u_dut.u_grant.cap_below, u_dut.u_grant.park_below);
    end
    if (lanes.pending() > 0) error("returns still pending after drain");
    for (int r = 0; r < REQS; r++) begin
      if (sent[r] != popped[r])
        error($sformatf("requester %0d: %0d sent, %0d popped", r, sent[r], popped[r]));
      for (int c = 0; c < 2; c++)
      if (outstanding[r][c] != 0 || reserved[r][c] != 0)
        error($sformatf("requester %0d lane %0d counts not back to zero", r, c));
    end
    cfg.reset_values();
    drive_config();
    step(300);
  endtask

  task automatic begin_case(string name);
    case_name = name;
    errors = 0;
    clear_stats();
    lanes.pass_delay = 4;
    lanes.retire_delay = 40;
    lanes.jitter = 0;
  endtask

  task automatic end_case();
    drain();
    if (errors == 0) begin
      cases_passed++;
      $display("PASS %s", case_name);
    end else begin
      cases_failed++;
      $display("FAIL %s (%0d errors)", case_name, errors);
    end
  endtask

  function automatic void expect_range(string what, real value, real low, real high);
    if (value < low || value > high)
      error($sformatf("%s = %f outside [%f, %f]", what, value, low, high));
    else $display("  %s = %f", what, value);
  endfunction

  // Each counted host's share of the grants to the counted hosts against its weight
  // among them, in every window. A rate_low of zero only reports the grants per cycle.
  task automatic share_windows(int w[HOSTS], bit counted[HOSTS], real rate_low);
    int total = 0;
    for (int h = 0; h < HOSTS; h++) if (counted[h]) total += w[h];
    for (int win = 0; win < 2; win++) begin
      longint base[REQS];
      longint sum = 0;
      longint all = 0;
      real rate;
      for (int r = 0; r < REQS; r++) base[r] = grants[r];
      step(WINDOW);
      for (int h = 0; h < HOSTS; h++) if (counted[h]) sum += grants[h] - base[h];
      for (int r = 0; r < REQS; r++) all += grants[r] - base[r];
      for (int h = 0; h < HOSTS; h++) begin
        real want = real'(w[h]) / real'(total);
        real got = real'(grants[h] - base[h]) / real'(sum);
        if (counted[h])
          expect_range($sformatf("window %0d host %0d share/weighted share", win, h), got / want,
                       0.97, 1.03);
        else
          $display("  window %0d host %0d share of all grants = %f, not checked", win, h,
                   real'(grants[h] - base[h]) / real'(all));
      end
      rate = real'(all) / WINDOW;
      if (rate_low > 0.0)
        expect_range($sformatf("window %0d grants per cycle", win), rate, rate_low, 2.0);
      else $display("  window %0d grants per cycle = %f", win, rate);
    end
  endtask

  // Weighted shares over two windows after warmup. Each request goes to the lane
  // on which its host has fewer requests waiting, because random lanes let a full
  // buffer drift to one lane and leave the other lane idle with nothing to grant.
  task automatic share_case(int w0, int w1, int w2, int w3);
    int w[HOSTS] = '{w0, w1, w2, w3};
    begin_case($sformatf("dwrr shares %0d:%0d:%0d:%0d", w0, w1, w2, w3));
    for (int h = 0; h < HOSTS; h++) begin
      cfg.weight[h] = w[h];
      source(h, 1000, 5, 667);
    end
    drive_config();
    step(3000);
    share_windows(w, '{1, 1, 1, 1}, 1.99);
    end_case();
  endtask

  // Weights 1:4:1:2 with caps and park quotas in the same proportion and the
  // background requester at its register reset values, idle. Host 2 follows the
  // heaviest host in requester order.
  task automatic bound_settings();
    int w[HOSTS] = '{1, 4, 1, 2};
    for (int h = 0; h < HOSTS; h++) begin
      cfg.weight[h] = w[h];
      cfg.cap[h] = '{24 * w[h], 24 * w[h]};
      cfg.park[h] = '{7 * w[h], 7 * w[h]};
    end
    cfg.cap[BG] = '{64, 64};
    cfg.park[BG] = '{8, 8};
  endtask

  // A pass delay like that of a request to a shared block and a retire delay near
  // the memory latency, so that caps and park quotas bind now and then.
  task automatic long_lanes();
    lanes.pass_delay = 20;
    lanes.retire_delay = 120;
    lanes.jitter = 20;
  endtask

  function void show_held();
    for (int h = 0; h < HOSTS; h++)
      $display("  host %0d held by cap %0d/%0d, by park quota %0d/%0d lane cycles", h,
               cap_held[h][0], cap_held[h][1], park_held[h][0], park_held[h][1]);
  endfunction

  // weighted shares while caps and park quotas bind at times
  task automatic share_bound_case();
    int w[HOSTS] = '{1, 4, 1, 2};
    longint cap_sum = 0;
    longint park_sum = 0;
    begin_case("dwrr shares 1:4:1:2, caps and park quotas binding");
    bound_settings();
    long_lanes();
    drive_config();
    for (int h = 0; h < HOSTS; h++) source(h, 1000, 0, 667);
    step(3000);
    share_windows(w, '{1, 1, 1, 1}, 0.0);
    show_held();
    for (int h = 0; h < HOSTS; h++) begin
      cap_sum += cap_held[h][0] + cap_held[h][1];
      park_sum += park_held[h][0] + park_held[h][1];
    end
    if (cap_sum < 100 || park_sum < 100) error("caps or park quotas too seldom bound to count");
    end_case();
  endtask

  // Host 1 sends one request in eight to lane 0, where its cap or park quota is
  // tight, so it often holds credit while eligible on lane 1 only and lane 0 has
  // no eligible credit holder. Its share is then set by that limit and is not
  // checked. Hosts 0, 2 and 3 are held only now and then. No round starts while
  // one of them holds credit and is not held, and a grant it takes from the next
  // round is charged to that round, so their shares keep the ratio 1:1:2 among
  // themselves and are held to the tolerance of the share target.
  // The floor may still drop a grant made while no eligible requester on a lane
  // can borrow, which the ports do not show.
  task automatic share_one_lane_case(int cap0, int park0);
    int w[HOSTS] = '{1, 4, 1, 2};
    begin_case($sformatf(
               "dwrr shares 1:4:1:2, host 1 lane 0 cap %0d park quota %0d", cap0, park0));
    bound_settings();
    cfg.cap[1][0] = cap0;
    cfg.park[1][0] = park0;
    long_lanes();
    drive_config();
    for (int h = 0; h < HOSTS; h++) source(h, 1000, 0, 667);
    src_chan_mode[1] = 4;
    src_lane0_pm[1] = 125;
    step(3000);
    share_windows(w, '{1, 0, 1, 1}, 0.0);
    show_held();
    if (cap_held[1][0] + park_held[1][0] < 2000) error("host 1 too seldom held on lane 0");
    end_case();
  endtask

  // a guaranteed host while the other three flood
  task automatic guarantee_case(int interval, real share_low);
    longint base;
    longint sum0;
    longint sum1;
    begin_case($sformatf("guarantee interval %0d/256", interval));
    for (int h = 0; h < HOSTS; h++) begin
      cfg.weight[h] = (h == 3) ? 1 : 8;
      source(h, 1000, 0, 667);
    end
    cfg.guar_int[3] = interval;
    cfg.guar_lim[3] = 16 * ONE;
    drive_config();
    step(3000);
    base = grants[3];
    sum0 = grants[0] + grants[1] + grants[2] + grants[3];
    step(WINDOW);
    sum1 = grants[0] + grants[1] + grants[2] + grants[3];
    expect_range("guaranteed host share", real'(grants[3] - base) / real'(sum1 - sum0), share_low,
                 1.0);
    end_case();
  endtask

  // Guarantees that ask for more than one lane can give, with host 3 and the
  // background requester backlogged on the same lane. An interval of at most one
  // cycle keeps a meter that gains at most one grant a cycle at or below zero, so
  // hosts 0 to 2 stay behind for the whole case.
  task automatic guarantee_limit_case(int c, int w3, int wbg, int stops);
    longint base[REQS];
    longint total = 0;
    longint open_sum;
    longint guar_sum;
    int forced_base;
    begin_case($sformatf(
               "guarantee limit, lane %0d, weights %0d:%0d, stops %0d/1000", c, w3, wbg, stops));
    limit_setup(w3, wbg);
    for (int r = 0; r < REQS; r++) source(r, 1000, c + 1, 667);
    stop_pm = stops;
    step(1000);
    foreach (base[r]) base[r] = grants_chan[r][c];
    forced_base = limit_forced[c];
    step(16000);
    foreach (base[r]) total += grants_chan[r][c] - base[r];
    open_sum = grants_chan[3][c] - base[3] + grants_chan[BG][c] - base[BG];
    guar_sum = total - open_sum;

    // one grant in 16 outside the guarantees, shared by weight
    if (open_sum * 16 < total - 32 || open_sum * 16 > total + 32)
      error($sformatf(
            "%0d of %0d grants outside the guarantees, expected one in 16", open_sum, total));
    else $display("  %0d of %0d grants outside the guarantees", open_sum, total);
    if (open_sum > 0)
      expect_range("host 3 share of those / weighted share",
                   real'(grants_chan[3][c] - base[3]) / real'(open_sum) * real'(w3 + wbg) / w3,
                   0.95, 1.05);
    for (int h = 0; h < 3; h++)
      expect_range($sformatf("host %0d share of guarantee grants", h),
                   real'(grants_chan[h][c] - base[h]) / real'(guar_sum), 0.33, 0.34);
    if (limit_forced[c] - forced_base < open_sum - 1)
      error($sformatf(
            "%0d of %0d grants outside the guarantees made at the limit",
            limit_forced[c] - forced_base,
            open_sum
            ));
    limit_on = 0;
    end_case();
  endtask

  // Host 3 and the background requester now and then, so the run often passes
  // 15 with neither waiting and the count must hold at the limit.
  task automatic guarantee_limit_sparse_case(int c);
    begin_case($sformatf("guarantee limit, lane %0d, sparse", c));
    limit_setup(1, 1);
    for (int r = 0; r < 3; r++) source(r, 1000, c + 1, 667);
    source(3, 25, c + 1, 667);
    source(BG, 25, c + 1, 667);
    step(12000);
    $display("  %0d grants after more than 15 guarantee grants, longest wait %0d cycles",
             limit_late[c], limit_wait_max);
    if (limit_late[c] < 20) error("too few grants made with the count at the limit");
    // two cycles to the head, then at most two turns of 16 with equal weights
    if (limit_wait_max > 34)
      error($sformatf("host 3 or background waited %0d cycles", limit_wait_max));
    limit_on = 0;
    end_case();
  endtask

  // hosts 0 to 2 behind their guarantees on every lane, watch armed
  task automatic limit_setup(int w3, int wbg);
    cfg.guar_int[0] = ONE;
    cfg.guar_int[1] = ONE;
    cfg.guar_int[2] = ONE / 2;
    for (int h = 0; h < 3; h++) cfg.guar_lim[h] = 16 * ONE;
    cfg.weight[3] = w3;
    cfg.weight[BG] = wbg;
    cfg.cap[BG] = '{8, 8};
    cfg.park[BG] = '{4, 4};
    drive_config();
    step(6);
    foreach (limit_behind[r]) limit_behind[r] = r < 3;
    limit_run = '{0, 0};
    limit_synced = '{0, 0};
    limit_forced = '{0, 0};
    limit_late = '{0, 0};
    limit_wait_max = 0;
    limit_on = 1;
  endtask

  // one host alone under its regulators
  task automatic regulator_case(string name, int pint, int ptol, int sint, int stol, int cycles);
    longint base;
    real want = greedy_rate(pint, ptol, sint, stol, cycles);
    if (want > 1.0) want = 1.0;
    begin_case(name);
    cfg.peak_int[0] = pint;
    cfg.peak_tol[0] = ptol;
    cfg.sust_int[0] = sint;
    cfg.sust_tol[0] = stol;
    drive_config();
    step(6);
    source(0, 1000, 3, 500);
    greedy[0] = want < 0.95;
    step(400);
    base = grants[0];
    step(cycles);
    greedy[0] = 0;
    expect_range("grants per cycle / model", real'(grants[0] - base) / cycles / want, 0.99, 1.01);
    end_case();
  endtask

  // prefill both lists behind a stop, then release against the regulators
  task automatic burst_case(string name, int pint, int ptol, int sint, int stol);
    begin_case(name);
    cfg.peak_int[1] = pint;
    cfg.peak_tol[1] = ptol;
    cfg.sust_int[1] = sint;
    cfg.sust_tol[1] = stol;
    drive_config();
    stop_force = '{1, 1};
    step(6);
    source(1, 1000, 0, 500);
    step(200);
    stop_force = '{0, 0};
    greedy[1] = 1;
    greedy_cycles = 0;
    step(600);
    greedy[1] = 0;
    if (greedy_cycles < 20) error("too few backlogged cycles to compare");
    $display("  cycles with two grants: %0d of %0d grants, %0d cycles compared", double_cycles[1],
             grants[1], greedy_cycles);
    end_case();
  endtask

  int seed = 1;

  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    $display("tb_pd_qos seed %0d", seed);

    map_req_vld = '0;
    map_req_chan = '0;
    map_req_desc = '0;
    bg_req_vld = 1'b0;
    bg_req_chan = 1'b0;
    bg_req_desc = '0;
    haz_stop = '0;
    sf_pass_vld = '0;
    sf_pass_src = '0;
    mem_b_vld = '0;
    mem_b_rid = '0;
    rsp_rd_retire_vld = '0;
    rsp_rd_retire_src = '0;
    hin_port_rst = '0;
    stop_pm = 0;
    stop_force = '{0, 0};
    pend_rd = '{-1, -1};
    pend_wr = '{-1, -1};
    pend_pass = '{-1, -1};
    for (int r = 0; r < REQS; r++) begin
      greedy[r] = 0;
      sent[r] = 0;
      popped[r] = 0;
      seq[r] = 0;
      rst_exit[r] = -1;
      src_limit[r] = -1;
      for (int c = 0; c < 2; c++) begin
        outstanding[r][c] = 0;
        reserved[r][c] = 0;
      end
    end
    sources_off();
    cfg.reset_values();
    drive_config();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    step(10);

    // idle arrival to grant
    begin_case("idle latency");
    source(0, 1000, 1, 1000);
    src_limit[0] = sent[0] + 1;
    step(20);
    if (grants[0] != 1) error("single request not granted");
    else if (last_latency != 2) error($sformatf("arrival to grant took %0d cycles", last_latency));
    else $display("  arrival to grant: %0d cycles", last_latency);
    end_case();

    // one host alone at a request a cycle
    begin_case("full rate, both lanes");
    source(0, 1000, 0, 667);
    step(500);
    begin
      longint base;
      base = grants[0];
      step(4000);
      expect_range("grants per cycle", real'(grants[0] - base) / 4000.0, 0.995, 1.0);
    end
    end_case();

    begin_case("full rate, one lane");
    source(2, 1000, 2, 667);
    step(500);
    begin
      longint base;
      base = grants[2];
      step(4000);
      expect_range("grants per cycle", real'(grants[2] - base) / 4000.0, 0.995, 1.0);
    end
    end_case();

    // regulators against the cell rate model
    regulator_case("peak 2.5", 640, 0, 0, 0, 8000);
    regulator_case("peak 2.5 tolerance 1", 640, 256, 0, 0, 8000);
    regulator_case("peak 1.0, sustained 3.0 burst 20", 256, 0, 768, 20 * ONE, 8000);
    regulator_case("peak 1.25 tolerance 0.5", 320, 128, 0, 0, 8000);
    regulator_case("sustained 1.5 burst 4", 0, 0, 384, 4 * ONE, 8000);
    regulator_case("peak 1.1 tolerance 3, sustained 1.7 burst 9", 282, 768, 435, 9 * ONE, 8000);
    burst_case("two lanes, peak 0.5 tolerance 0.5", 128, 128, 0, 0);
    burst_case("two lanes, peak 0.75 tolerance 1", 192, 256, 0, 0);
    burst_case("two lanes, peak 0.6 tolerance 2, sustained 2.0 burst 30", 154, 512, 512, 30 * ONE);
    for (int k = 0; k < 8; k++) begin
      int pi, pt, si, st;
      pi = $urandom_range(640, 32);
      pt = $urandom_range(1024, 0);
      si = $urandom_range(1536, pi);
      st = $urandom_range(16384, 0);
      burst_case($sformatf("two lanes, random %0d/%0d %0d/%0d", pi, pt, si, st), pi, pt, si, st);
    end

    // deficit-weighted shares
    share_case(4, 2, 1, 1);
    share_case(1, 1, 1, 1);
    share_case(3, 2, 2, 1);
    share_case(5, 3, 1, 1);
    share_case(100, 60, 25, 15);
    share_bound_case();
    share_one_lane_case(96, 3);
    share_one_lane_case(16, 28);

    // guarantees
    guarantee_case(512, 0.2425);
    guarantee_case(427, 0.295);
    guarantee_limit_case(0, 1, 1, 0);
    guarantee_limit_case(1, 3, 1, 150);
    guarantee_limit_sparse_case(0);

    // caps with read and write retirement
    begin_case("caps");
    cfg.cap[0][0] = 5;
    cfg.cap[0][1] = 3;
    cfg.cap[1][1] = 0;
    drive_config();
    step(6);
    lanes.retire_delay = 60;
    lanes.jitter = 20;
    for (int h = 0; h < HOSTS; h++) source(h, 1000, 0, 500);
    step(6000);
    if (max_outstanding[0][0] != 5 || max_outstanding[0][1] != 3)
      error(
          $sformatf(
          "host 0 peak outstanding %0d/%0d, caps 5/3", max_outstanding[0][0], max_outstanding[0][1]
          ));
    if (grants_chan[1][1] != 0) error("host 1 granted on a lane with cap 0");
    if (grants_chan[1][0] == 0) error("host 1 starved on its open lane");
    $display("  host 0 peak outstanding %0d/%0d", max_outstanding[0][0], max_outstanding[0][1]);
    end_case();

    // park reservations against quotas
    begin_case("park quotas");
    cfg.park[2][0] = 2;
    cfg.park[3][1] = 1;
    drive_config();
    step(6);
    lanes.pass_delay = 25;
    lanes.jitter = 10;
    for (int h = 0; h < HOSTS; h++) source(h, 1000, 0, 667);
    step(5000);
    if (max_reserved[2][0] != 2 || max_reserved[3][1] != 1)
      error($sformatf("peak reservations %0d and %0d", max_reserved[2][0], max_reserved[3][1]));
    $display("  lane reservations peak %0d/%0d", lane_reserved_max[0], lane_reserved_max[1]);
    end_case();

    // regulator restart when a port leaves reset, counts kept across it
    begin_case("port reset restart");
    cfg.peak_int[1] = 8 * ONE;
    drive_config();
    step(6);
    lanes.retire_delay = 30;
    source(1, 1000, 0, 500);
    step(300);
    for (int k = 0; k < 5; k++) begin
      longint t_exit;
      longint seen;
      while (last_grant_cyc[1] != cyc) step(1);
      hin_port_rst[1] = 1'b1;
      step(2);
      hin_port_rst[1] = 1'b0;
      t_exit = cyc + 1;
      rst_exit[1] = t_exit + 1;
      seen = grants[1];
      step(4);
      if (grants[1] == seen) error("no grant right after the port left reset");
      else if (last_grant_cyc[1] != t_exit + 2)
        error($sformatf(
              "first grant after reset at %0d, expected %0d", last_grant_cyc[1], t_exit + 2));
      step(200);
    end
    sources_off();
    step(300);
    cfg.cap[1] = '{2, 2};
    drive_config();
    step(6);
    clear_stats();
    lanes.retire_delay = 100;
    source(1, 1000, 0, 500);
    for (int k = 0; k < 6; k++) begin
      step($urandom_range(150, 20));
      hin_port_rst[1] = 1'b1;
      step($urandom_range(30, 1));
      hin_port_rst[1] = 1'b0;
      rst_exit[1] = cyc + 2;
    end
    step(300);
    if (max_outstanding[1][0] != 2 || max_outstanding[1][1] != 2)
      error("cap of 2 never reached across port resets");
    end_case();

    // load indicator
    begin_case("load indicator");
    cfg.thr[2] = '{4, 8, 12};
    drive_config();
    step(6);
    lanes.hold_retire[2] = 1;
    for (int n = 0; n <= 14; n++) begin
      int want;
      if (n > 0) begin
        source(2, 1000, 0, 1000);
        src_limit[2] = sent[2] + 1;
      end
      step(8);
      want = (n >= 4) + (n >= 8) + (n >= 12);
      if (int'(qos_load[2*2+:2]) != want)
        error($sformatf("%0d outstanding: load %0d, expected %0d", n, qos_load[2*2+:2], want));
      if (qos_load[0+:2] != 0 || qos_load[2+:2] != 0 || qos_load[6+:2] != 0)
        error("load raised on an idle host");
    end
    lanes.hold_retire[2] = 0;
    step(100);
    if (qos_load[2*2+:2] != 0) error("load not back to zero");
    cfg.peak_int[2] = 16'hffff;
    drive_config();
    step(6);
    source(2, 1000, 0, 1000);
    src_limit[2] = sent[2] + 2;
    step(60);
    if (int'(qos_load[2*2+:2]) != 2) error($sformatf("regulator hold: load %0d", qos_load[2*2+:2]));
    cfg.peak_int[2] = 0;
    drive_config();
    end_case();

    // regulator holds reported per host
    begin_case("regulator holds");
    cfg.peak_int[1] = 8 * ONE;
    cfg.sust_int[2] = 6 * ONE;
    cfg.sust_tol[2] = 12 * ONE;
    cfg.peak_int[3] = 3 * ONE;
    cfg.sust_int[3] = 5 * ONE;
    cfg.sust_tol[3] = 4 * ONE;
    cfg.peak_int[0] = 4 * ONE;
    cfg.cap[0] = '{1, 1};
    drive_config();
    step(6);
    lanes.retire_delay = 60;
    for (int h = 0; h < HOSTS; h++) source(h, 1000, 0, 500);
    step(6000);
    for (int h = 1; h < HOSTS; h++)
      for (int k = 0; k < 2; k++) begin
        bit used;
        used = (k == 0) ? cfg.peak_int[h] != 0 : cfg.sust_int[h] != 0;
        $display("  host %0d %s: reported %0d cycles, model %0d settled cycles", h,
                 (k == 0) ? "peak" : "sustained", held_seen[h][k], held_expected[h][k]);
        if (used && held_expected[h][k] < 1000)
          error($sformatf("host %0d: too few held cycles to compare", h));
        if (!used && held_seen[h][k] != 0)
          error($sformatf("host %0d: hold reported for a regulator that is off", h));
      end
    $display("  host 0 (cap 1): reported %0d cycles, model %0d settled cycles", held_seen[0][0],
             held_expected[0][0]);
    end_case();

    // lane stops
    begin_case("lane stops");
    stop_pm = 300;
    for (int h = 0; h < HOSTS; h++) source(h, 700, 0, 667);
    step(5000);
    end_case();

    // background requester
    begin_case("background requester");
    cfg.cap[BG] = '{8, 8};
    cfg.park[BG] = '{4, 4};
    cfg.weight[BG] = 2;
    drive_config();
    step(6);
    for (int h = 0; h < HOSTS; h++) source(h, 1000, 0, 667);
    source(BG, 500, 0, 500);
    src_limit[BG] = sent[BG] + 400;
    step(4000);
    if (grants[BG] != 400) error($sformatf("background granted %0d of 400", grants[BG]));
    end_case();

    // everything at once
    for (int k = 0; k < 4; k++) begin
      begin_case($sformatf("random mix %0d", k));
      for (int r = 0; r < REQS; r++) begin
        cfg.weight[r]   = $urandom_range(16, 1);
        cfg.peak_int[r] = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(768, 100);
        cfg.peak_tol[r] = $urandom_range(2048, 0);
        cfg.sust_int[r] = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(2048, 256);
        cfg.sust_tol[r] = $urandom_range(8192, 0);
        cfg.guar_int[r] = ($urandom_range(3, 0) == 0) ? $urandom_range(2048, 400) : 0;
        cfg.guar_lim[r] = $urandom_range(4096, 0);
        for (int c = 0; c < 2; c++) begin
          cfg.cap[r][c]  = $urandom_range(50, 1);
          cfg.park[r][c] = $urandom_range(12, 1);
        end
      end
      drive_config();
      step(6);
      for (int r = 0; r < REQS; r++) source(r, $urandom_range(1000, 200), 0, 667);
      stop_pm = $urandom_range(200, 0);
      lanes.retire_delay = $urandom_range(120, 10);
      lanes.jitter = $urandom_range(30, 0);
      lanes.pass_delay = $urandom_range(10, 1);
      step(6000);
      end_case();
    end

    $display("%0d passed, %0d failed", cases_passed, cases_failed);
    if (cases_failed != 0) $fatal(1, "pd_qos unit test failed");
    $finish;
  end

endmodule
