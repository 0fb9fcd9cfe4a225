`include "pd_tel_model.svh"
class pd_tests;
  virtual pd_top_if vif;
  pd_env env;
  pd_rand rng;
  string name;
  int seed;
  bit pool_used[2048];
  bit [31:0] layout[$];
  int perf_fail;
  bit keep_clean = 1;

  // completion bounds checked, and commands without a bound in the specification
  int rb_checked;
  int rb_no_figure;

  // first cycle of irq_fm high in irq_watch, or -1
  longint irq_rise;

  function new(virtual pd_top_if top_if);
    vif = top_if;
  endfunction

  task run();
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    env = new(vif, seed);
    rng = new(64'(seed) * 31337 + 5);
    if ($test$plusargs("no_zero_mask")) for (int h = 0; h < HOSTS; h++) env.gen[h].no_zero_mask = 1;
    $display("test %s seed %0d", name, seed);
    pd_log::check(env.ref_model.selftest() == 0, "reference model fails the 3-way decode example");
    // a real falling edge so every asynchronous reset fires before the first clock
    #1 vif.rst_n = 0;
    fork
      env.run();
    join_none
    case (name)
      "smoke": t_smoke();
      "all_hosts": t_all_hosts();
      "random_bp": t_random_bp();
      "decode": t_decode();
      "access_err": t_access_err();
      "proto_err": t_proto_err();
      "csr": t_csr();
      "rst_global": t_rst_global();
      "port_reset": t_port_reset();
      "port_reset_inflight": t_port_reset_inflight();
      "port_reset_cpl_offset": t_port_reset_cpl_offset();
      "port_reset_snp_offset": t_port_reset_snp_offset();
      "write_flood": t_write_flood();
      "init_busy": t_init_busy();
      "perf_throughput": t_perf_throughput();
      "perf_share": t_perf_share();
      "perf_guarantee": t_perf_guarantee();
      "perf_latency": t_perf_latency();
      "perf_p99": t_perf_p99();
      "withhold_dc": t_withhold_dc();
      "hammer": t_hammer();
      "dirty_reuse": t_dirty_reuse();
      "same_line": t_same_line();
      "qos_reg": t_qos_reg();
      "sb_selfcheck": t_sb_selfcheck();
      "write_err": t_write_err();
      "load_thr": t_load_thr();
      "load_late": t_load_late();
      "port_reset_commit": t_port_reset_commit();
      "rst_commit": t_rst_commit();
      "sf_same_set_reads": t_sf_same_set_reads();
      "sf_same_line_grants": t_sf_same_line_grants();
      "sf_evict_parked_write": t_sf_evict_parked_write();
      "sf_port_reset_write": t_sf_port_reset_write();
      "sf_crossing_writes": t_sf_crossing_writes();
      "sf_evict_own_write": t_sf_evict_own_write();
      "sf_write_no_copy": t_sf_write_no_copy();
      "sf_park_quota": t_sf_park_quota();
      "sf_poison": t_sf_poison();
      "sf_timeout": t_sf_timeout();
      "sf_withhold_snp": t_sf_withhold_snp();
      "sf_omh": t_sf_omh();
      "sf_omh_owned_lines": t_sf_omh_owned_lines();
      "sf_bad_srsp": t_sf_bad_srsp();
      "sf_selfcheck": t_sf_selfcheck();
      "sf_random": t_sf_random();
      "perf_shared_mix": t_perf_shared_mix();
      "sf_shared_flood": t_sf_shared_flood();
      "share_shared": t_share_shared();
      "san_rst": t_san_rst();
      "release_inflight": t_release_inflight();
      "release_snoop": t_release_snoop();
      "release_port_reset": t_release_port_reset();
      "unshare_regulated": t_unshare_regulated();
      "unshare_last": t_unshare_last();
      "rcfg_random": t_rcfg_random();
      "rcfg_random_err": t_rcfg_random_err();
      "err_release": t_err_release();
      "err_unshare": t_err_unshare();
      "err_share": t_err_share();
      "err_route_selfcheck": t_err_route_selfcheck();
      "bg_reset_release": t_bg_reset_release();
      "bg_reset_dirty_add": t_bg_reset_dirty_add();
      "rcfg_selfcheck": t_rcfg_selfcheck();
      "dec_move": t_dec_move();
      "san_share": t_san_share();
      "stride": t_stride();
      "tel_regs": t_tel_regs();
      "tel_random": t_tel_random();
      "tel_snapshot": t_tel_snapshot();
      "tel_hammer": t_tel_hammer();
      "tel_saturate": t_tel_saturate();
      "tel_full_rate": t_tel_full_rate();
      "tel_decay_clear": t_tel_decay_clear();
      "tel_hot": t_tel_hot();
      "tel_port_reset": t_tel_port_reset();
      "tel_selfcheck": t_tel_selfcheck();
      "scrub_basic": t_scrub_basic();
      "scrub_pwr_first": t_scrub_pwr_first();
      "scrub_pwr_second": t_scrub_pwr_second();
      "scrub_hammer": t_scrub_hammer();
      "err_route": t_err_route();
      "err_write": t_err_write();
      "err_overflow": t_err_overflow();
      "err_timeout": t_err_timeout();
      "scrub_share": t_scrub_share();
      "throughput_scrub": t_throughput_scrub();
      "share_scrub": t_share_scrub();
      "latency_scrub": t_latency_scrub();
      "p99_scrub": t_p99_scrub();
      "bg_selfcheck": t_bg_selfcheck();
      "apb_rst": t_apb_rst();
      "load_reset": t_load_reset();
      "perr_pop_full": t_perr_pop_full();
      "sf_timeout_port_reset": t_sf_timeout_port_reset();
      "perr_full": t_perr_full();
      "w1c_event": t_w1c_event();
      "san_err_clear": t_san_err_clear();
      "port_rst_status": t_port_rst_status();
      "perr_pop": t_perr_pop();
      "perr_pass": t_perr_pass();
      "write_event": t_write_event();
      "mem_proto": t_mem_proto();
      "cdt_same_cycle": t_cdt_same_cycle();
      "port_ready_edge": t_port_ready_edge();
      "apb_err_zero": t_apb_err_zero();
      "perr_drop_status": t_perr_drop_status();
      "qos_oversub": t_qos_oversub();
      "qos_oversub_san": t_qos_oversub_san();
      "qos_guar_below": t_qos_guar_below();
      default: pd_log::err($sformatf("unknown test %s", name));
    endcase
    finish_test();
  endtask

  // time
  task cycles(int n);
    repeat (n) @(negedge vif.clk);
    #1;
    if (env.hung) finish_test();
  endtask

  // registers
  task wr(bit [15:0] a, bit [31:0] d, int exp_code = 0, bit [3:0] strb = 4'hF);
    bit e;
    env.apb.write(a, d, e, strb);
    if (e != (exp_code != 0)) begin
      pd_log::err($sformatf("apb write %h = %h: pslverr %0d, expected %0d", a, d, e, exp_code != 0));
      return;
    end
    pd_log::ok();
    if (exp_code == 0 && strb == 4'hF) env.note_reg_write(a, d);
    if (exp_code > 0) check_last_err(exp_code);
  endtask

  task rd(bit [15:0] a, output bit [31:0] d, input bit exp_err = 0);
    bit e;
    env.apb.read(a, d, e);
    pd_log::check(e == exp_err, $sformatf("apb read %h: pslverr %0d, expected %0d", a, e, exp_err));
  endtask

  task rd_check(bit [15:0] a, bit [31:0] exp, bit [31:0] mask = '1);
    bit [31:0] d;
    rd(a, d);
    pd_log::check((d & mask) == (exp & mask), $sformatf("register %h reads %h, expected %h (mask %h)", a, d, exp, mask));
  endtask

  task check_last_err(int code);
    bit [31:0] d;
    rd(R_RCFG_STATUS, d);
    pd_log::check(int'(d[11:8]) == code, $sformatf("RCFG_STATUS.LAST_ERR %0d, expected %0d", d[11:8], code));
  endtask

  function bit [15:0] hreg(int h, bit [15:0] off);
    return R_HOST_BASE + 16'(h) * 16'h100 + off;
  endfunction

  task set_dec(int h, int d, pd_dec_t c);
    bit [15:0] b = hreg(h, 16'(d) * 16'h10);
    wr(b + O_DEC_BASE, {8'h0, c.base});
    wr(b + O_DEC_SIZE, {21'h0, c.size});
    wr(b + O_DEC_CTRL, {12'h0, c.pos, 5'h0, c.gran, 1'b0, c.ways, 3'h0, c.en});
    wr(b + O_DEC_DPA, {22'h0, c.dbase});
    env.ref_model.shadow[h][d] = c;
  endtask

  function bit [31:0] map_word(int h, bit [10:0] hb, bit [10:0] pb, bit [2:0] op = 3'd1);
    return {1'b0, op, 2'b0, 2'(h), 1'b0, hb, 1'b0, pb};
  endfunction

  task map_cmd(bit [31:0] v);
    int code = env.ref_model.map_cmd_refusal(v);
    if (int'(v[10:0]) >= POOL_BLOCKS || int'(v[22:12]) >= POOL_BLOCKS)
      pd_log::err($sformatf("map command %h names a block past the %0d the tables hold", v, POOL_BLOCKS));
    wr(R_MAP_CMD, v, code);
    if (code == 0) env.ref_model.cmd_q.push_back(v);
  endtask

  task wait_commit_done();
    bit [31:0] d;
    int n = 0;
    do begin
      rd(R_STATUS, d);
      n++;
    end while (d[1] && n < 2000);
    pd_log::check(!d[1], "commit never finished");
  endtask

  task commit(bit wait_share = 1);
    int codes[$];
    int idx;
    bit e;
    bit [31:0] d;
    bit [10:0] san[$];
    bit [3:0] touched[bit [10:0]];
    env.ref_model.commit_check(codes, idx);

    // zero writes and refusals may start before the commit is seen to end
    if (codes.size() == 0) begin
      env.ref_model.pending_effects(san, touched);
      foreach (san[i]) env.ref_model.san_begin(san[i]);
      env.cut_off(touched);
    end
    env.apb.write(R_COMMIT, 32'h1, e);
    if (codes.size() == 0) begin
      if (e) begin
        rd(R_RCFG_STATUS, d);
        pd_log::err($sformatf("commit refused with code %0d index %0d, expected acceptance", d[11:8], d[15:12]));
        return;
      end

      // PREADY was high in the cycle before the write returned
      rb_commit(env.now - 1);
      wait_commit_done();
      env.ref_model.commit_apply();
      env.touched.delete();
      pd_log::ok();
      if (env.ref_model.busy() && wait_share) wait_rcfg_done();
    end else begin
      if (!e) begin
        pd_log::err($sformatf("commit accepted, expected refusal code %0d", codes[0]));
        return;
      end
      rd(R_RCFG_STATUS, d);
      if (!(int'(d[11:8]) inside {codes}))
        pd_log::err($sformatf("commit refused with code %0d, expected one of %p", d[11:8], codes));
      else if (idx >= 0 && int'(d[15:12]) != idx)
        pd_log::err($sformatf("commit refused at index %0d, expected %0d", d[15:12], idx));
      else pd_log::ok();
    end
  endtask

  task discard();
    wr(R_COMMIT, 32'h2);
    env.ref_model.cmd_q.delete();
  endtask

  // every dirty block named becomes free at once, through the testbench backdoor
  function void backdoor_free(bit [2047:0] blocks);
    for (int b = 0; b < 2048; b++) begin
      if (b >= POOL_BLOCKS || env.ref_model.rev_state[b] != BLK_DIRTY) blocks[b] = 0;
      if (blocks[b]) env.ref_model.rev_state[b] = BLK_FREE;
    end
    vif.backdoor_free = blocks;
    vif.backdoor_go = !vif.backdoor_go;
  endfunction

  function void clean_pool();
    backdoor_free('1);
  endfunction

  // resets, after which tests start from a clean pool unless they clear keep_clean or pass clean = 0
  task wait_init(bit clean = 1);
    bit [31:0] d;
    int n = 0;
    do begin
      rd(R_STATUS, d);
      n++;
    end while (!d[0] && n < 3000);
    pd_log::check(d[0], "STATUS.INIT_DONE never set");
    env.ref_model.init_done = 1;
    if (clean && keep_clean) clean_pool();
    n = 0;
    while (n < 200) begin
      bit all_up = 1;
      for (int h = 0; h < HOSTS; h++) if (!env.host[h].up && !env.host[h].in_reset) all_up = 0;
      if (all_up) break;
      cycles(1);
      n++;
    end
    pd_log::check(n < 200, "host ports not ready after the initialization sweep");
  endtask

  task global_reset(int hold = 10);
    env.rst_assert_req = 1;
    cycles(hold);
    env.rst_release_req = 1;
    cycles(2);
    for (int b = 0; b < 2048; b++) pool_used[b] = 0;
  endtask

  // standard layout: host h decodes 4 GB at 16 GB * h, one 1-way decoder
  function bit [10:0] alloc_pool();
    int b;
    do b = int'(rng.below(POOL_BLOCKS)); while (pool_used[b]);
    pool_used[b] = 1;
    return 11'(b);
  endfunction

  function pd_dec_t std_dec(int h);
    pd_dec_t c = '0;
    c.en = 1;
    c.base = 24'(h * 64);
    c.size = 16;
    c.dbase = 10'(h * 16);
    return c;
  endfunction

  function bit [10:0] std_hblk(int h, int i);
    return 11'(h * 32 + i * 3);
  endfunction

  task std_setup(int nblk = 4, bit [2:0] chan_gran = 0, bit replay = 0);
    for (int h = 0; h < HOSTS; h++) set_dec(h, 0, std_dec(h));
    if (chan_gran != 0) begin
      wr(R_CTRL, {29'h0, chan_gran});
      env.ref_model.chan_gran = chan_gran;
    end
    if (!replay) begin
      layout.delete();
      for (int h = 0; h < HOSTS; h++)
      for (int i = 0; i < nblk; i++) layout.push_back(map_word(h, std_hblk(h, i), alloc_pool()));
    end
    foreach (layout[i]) begin
      map_cmd(layout[i]);
      pool_used[layout[i][10:0]] = 1;
      if (env.ref_model.cmd_q.size() == 8) commit();
    end
    commit();
    for (int h = 0; h < HOSTS; h++) std_traffic(h);
  endtask

  // generator targets: every mapped block of the host, a small line set and some errors
  function void std_traffic(int h, int line_count = 64);
    pd_gen g = env.gen[h];
    g.clear();
    for (int hb = 0; hb < 2048; hb++)
      if (env.ref_model.fwd_valid[h][hb]) begin
        for (int d = 0; d < 4; d++) begin
          pd_dec_t c = env.ref_model.active[h][d];
          longint unsigned lo = 64'(hb) << 27;
          if (c.en && lo >= pd_ref::dpa_lo(c) && lo < pd_ref::dpa_hi(c)) begin
            g.add_region(d, 38'(lo), 64'h1 << 21, env.ref_model.fwd_shared[h][hb]);
            break;
          end
        end
      end
    for (int i = 0; i < line_count && g.region_dec.size() != 0; i++) g.lines.push_back(g.pick_addr());
    g.err_lines.push_back(52'(longint'(h) << 34) + 52'(64'd31 << 27) + 52'h1C0);
    g.err_lines.push_back(52'(longint'(h) << 34) + 52'h1_2000_0000);
    g.err_lines.push_back(52'h8_0000_0000_0000 + 52'(h) * 52'h4000);
    g.set_pm = 500;
  endfunction

  function void traffic(int h, int rd_pm, int pwr_pm = 250, int err_pm = 0, int set_pm = 500, int rate_pm = 1000);
    env.gen[h].rd_pm = rd_pm;
    env.gen[h].pwr_pm = pwr_pm;
    env.gen[h].err_pm = err_pm;
    env.gen[h].set_pm = set_pm;
    env.gen[h].rate_pm = rate_pm;
    env.gen[h].period = 0;
    env.gen[h].remaining = -1;
    env.gen[h].enable = 1;
  endfunction

  function void stop_traffic();
    for (int h = 0; h < HOSTS; h++) env.gen[h].enable = 0;
  endfunction

  function void backpressure(int pm, int jitter);
    for (int c = 0; c < CHANS; c++) begin
      env.mem[c].ar_stall_pm = pm;
      env.mem[c].aw_stall_pm = pm;
      env.mem[c].w_stall_pm = pm;
      env.mem[c].r_gap_pm = pm / 2;
      env.mem[c].b_gap_pm = pm / 2;
      env.mem[c].jitter = jitter;
    end
  endfunction

  function pd_txn req(int h, bit [1:0] op, bit [51:0] addr, bit [511:0] data = '0, bit [63:0] mask = '1);
    pd_txn t = new();
    t.host = h;
    t.op = op;
    t.addr = addr;
    t.data = data;
    t.mask = mask;
    env.host[h].q.push_back(t);
    return t;
  endfunction

  task drain(int timeout = 60000);
    int n = 0;
    stop_traffic();
    while (n < timeout) begin
      bit idle = !env.busy();
      for (int h = 0; h < HOSTS; h++)
        if (env.host[h].up && (env.host[h].q.size() != 0 || env.host[h].pending != null)) idle = 0;
      if (idle) break;
      cycles(10);
      n += 10;
    end
    if (n >= timeout) begin
      for (int h = 0; h < HOSTS; h++)
        if (env.host[h].outst.num() != 0)
          pd_log::err($sformatf("host%0d: %0d requests never completed", h, env.host[h].outst.num()));
      for (int c = 0; c < CHANS; c++)
        if (!env.mem[c].idle()) pd_log::err($sformatf("axi%0d: transactions still open", c));
    end
  endtask

  bit finishing;

  task finish_test();
    bit [34:0] k;
    int left = 0;
    if (finishing) return;
    finishing = 1;
    if (!env.hung) begin
      drain();
      cycles(50);
      for (int h = 0; h < HOSTS; h++)
        if (env.host[h].up) begin
          pd_host hp = env.host[h];
          pd_log::check(hp.req_cdt == REQ_CDT_TOTAL && hp.wd_cdt == WD_CDT_TOTAL && hp.srsp_cdt == SRSP_CDT_TOTAL,
                        $sformatf("host%0d: credits after drain %0d %0d %0d, expected %0d %0d %0d", h, hp.req_cdt,
                                  hp.wd_cdt, hp.srsp_cdt, REQ_CDT_TOTAL, WD_CDT_TOTAL, SRSP_CDT_TOTAL));
        end
      if (env.exp_ax.first(k))
        do
          foreach (env.exp_ax[k][i])
            // a request cut off by a commit and dropped by a port reset may have been refused unseen
            if (!env.exp_ax[k][i].axi_optional && !env.exp_ax[k][i].either) begin
              left++;
              if (left < 5)
                pd_log::err($sformatf("host%0d: tag %h op %0d never reached AXI", env.exp_ax[k][i].host,
                                      env.exp_ax[k][i].tag, env.exp_ax[k][i].op));
            end
        while (env.exp_ax.next(k));
      if (env.sh_rd.first(k))
        do
          if (env.sh_rd[k].size() != 0 && !env.sh_rd[k][0].either) begin
            left++;
            if (left < 5) pd_log::err($sformatf("%0d reads of shared line %h never reached AXI", env.sh_rd[k].size(), k));
          end
        while (env.sh_rd.next(k));
    end
    for (int h = 0; h < HOSTS; h++)
      $display("host%0d sent %0d completed %0d dropped %0d", h, env.host[h].n_sent, env.host[h].n_done,
               env.host[h].n_dropped);
    for (int c = 0; c < CHANS; c++)
      $display("axi%0d reads %0d writes %0d poisoned %0d corrected %0d", c, env.mem[c].n_ar, env.mem[c].n_w,
               env.mem[c].n_poison, env.mem[c].n_corr);
    $display("%0d cycles", env.now);
    $display("%0d passed, %0d failed", pd_log::passed, pd_log::failed);
    if (pd_log::failed != 0) $fatal(1, "test %s seed %0d failed", name, seed);
    $finish;
  endtask

  // measurement
  task count_lines(int n, output longint d[5], output longint tot);
    longint s[5];
    s = env.lines_by_host;
    cycles(n);
    tot = 0;
    for (int i = 0; i < 5; i++) begin
      d[i] = env.lines_by_host[i] - s[i];
      tot += d[i];
    end
  endtask

  function void perf(string what, real value, real target, bit pass);
    $display("PERF %s %0.4f %0.4f %s", what, value, target, pass ? "PASS" : "FAIL");
    pd_log::check(pass, $sformatf("%s %0.4f misses its target %0.4f", what, value, target));
  endfunction

  function int percentile(int v[$], int pct);
    int s[$] = v;
    int i;
    if (s.size() == 0) return 0;
    s.sort();
    i = (s.size() * pct + 99) / 100 - 1;
    if (i < 0) i = 0;
    return s[i];
  endfunction

  function real mean(int v[$]);
    longint s = 0;
    if (v.size() == 0) return 0.0;
    foreach (v[i]) s += v[i];
    return real'(s) / real'(v.size());
  endfunction

  function bit [51:0] line_on_chan(int h, int chan);
    int c;
    bit [39:0] a;
    bit [10:0] pb;
    bit [51:0] x;
    repeat (200) begin
      x = env.gen[h].pick_addr();
      if (env.ref_model.route(h, x, c, a, pb) == ST_OK && c == chan) return x;
    end
    pd_log::err("no line found on the requested channel");
    return 0;
  endfunction

  task start();
    cycles(10);
    env.rst_release_req = 1;
    cycles(2);
    wait_init();
  endtask

  task wr_fm_irq_enable();
    wr(R_FM_IRQ_ENABLE, 32'hF);
  endtask

  task set_caps(int c0, int c1, int c2, int c3);
    int caps[4] = '{c0, c1, c2, c3};
    // the background cap goes to zero and the hosts are lowered first, so the per-channel sum stays
    // legal throughout; a test that wants background traffic gives it a cap afterwards
    wr(R_BG_BASE + O_QOS_CAP, 0);
    for (int h = 0; h < HOSTS; h++) if (caps[h] < QOS_CAP_RESET) wr(hreg(h, O_QOS_CAP), {7'h0, 9'(caps[h]), 7'h0, 9'(caps[h])});
    for (int h = 0; h < HOSTS; h++) if (caps[h] >= QOS_CAP_RESET) wr(hreg(h, O_QOS_CAP), {7'h0, 9'(caps[h]), 7'h0, 9'(caps[h])});
  endtask

  // sharing, release, remove sharer and the sanitize of a dirty block end when RCFG_BUSY falls,
  // and polls slow down once a sanitize is known to run
  task wait_rcfg_done(longint limit = 6_000_000);
    bit [31:0] d;
    longint t0 = env.now;
    bit [10:0] released[$];
    bit [10:0] unshared[$];
    int unshared_host[$];
    string errs[$];
    int n = 0;
    longint last_san_w = -1;
    longint last_san_cycle = env.now;
    foreach (env.ref_model.rcfg_wait[i]) begin
      bit [31:0] v = env.ref_model.rcfg_wait[i];
      if (v[30:28] == MAP_RELEASE) released.push_back(v[10:0]);
      if (v[30:28] == MAP_REMOVE_SHARER) begin
        unshared.push_back(v[10:0]);
        unshared_host.push_back(int'(v[25:24]));
      end
    end
    forever begin
      rd(R_STATUS, d);
      n++;
      if (!d[ST_RCFG_BUSY] || env.hung) break;
      if (env.now - t0 > (env.ref_model.pass_bits.num() != 0 ? limit : 200000)) break;
      if (n > 200) begin
        if (env.ref_model.pass_bits.num() != 0) begin
          san_progress();

          // a sanitize with no zero write for 100,000 cycles has stalled
          if (env.n_san_w != last_san_w) begin
            last_san_w = env.n_san_w;
            last_san_cycle = env.now;
          end else if (env.now - last_san_cycle > 100000) begin
            pd_log::err($sformatf("no zero write for 100,000 cycles, %0d written", env.n_san_w));
            break;
          end
        end
        cycles(2000);
      end
    end
    pd_log::check(!d[ST_RCFG_BUSY], $sformatf("STATUS.RCFG_BUSY still set %0d cycles after the commit", env.now - t0));
    if (d[ST_RCFG_BUSY]) return;
    if (env.ref_model.pass_bits.num() != 0) san_final();
    $display("[%0d] reconfiguration done after %0d cycles", env.now, env.now - t0);
    env.ref_model.share_done();
    env.ref_model.rcfg_finish(errs);
    foreach (errs[i]) pd_log::err(errs[i]);

    // no host keeps a copy of a line of a block it was cut off
    foreach (released[i]) for (int h = 0; h < HOSTS; h++) check_no_lines(h, released[i], "release");
    foreach (unshared[i]) check_no_lines(unshared_host[i], unshared[i], "remove sharer");
  endtask

  function void check_no_lines(int h, bit [10:0] pb, string what);
    bit [34:0] k;
    int n = 0;
    if (!env.host[h].up || env.host[h].failed) return;
    if (env.host[h].cache.first(k))
      do if (env.ref_model.block_of_key(k) == pb) n++; while (env.host[h].cache.next(k));
    pd_log::check(n == 0, $sformatf("host%0d still holds %0d lines of pool block %0d after its %s", h, n, pb, what));
  endfunction

  // sanitize registers against the zero writes seen at AXI
  task san_progress();
    bit [31:0] st, sent, acked;
    int model_sent;
    bit [10:0] pb;
    void'(env.ref_model.pass_bits.first(pb));
    model_sent = env.ref_model.pass_sent[pb];
    rd(R_SAN_STATUS, st);
    rd(R_SAN_SENT, sent);
    rd(R_SAN_ACKED, acked);
    if (!st[0]) return;
    pd_log::check(st[26:16] == pb, $sformatf("SAN_STATUS.BLOCK %0d, expected %0d", st[26:16], pb));
    pd_log::check(int'(acked) <= int'(sent) && int'(sent) <= BLOCK_LINES,
                  $sformatf("SAN_ACKED %0d, SAN_SENT %0d out of order", acked, sent));
    pd_log::check(int'(sent) >= model_sent, $sformatf("SAN_SENT %0d below the %0d zero writes seen at AXI", sent, model_sent));
    pd_log::check(env.ref_model.pass_acked.exists(pb) && int'(acked) <= env.ref_model.pass_acked[pb],
                  $sformatf("SAN_ACKED %0d above the write responses seen", acked));
  endtask

  task san_final();
    bit [10:0] pb;
    void'(env.ref_model.pass_bits.first(pb));
    rd_check(R_SAN_STATUS, {5'h0, pb, 16'h0}, 32'h07FF_0001);
    rd_check(R_SAN_SENT, BLOCK_LINES, 32'h3F_FFFF);
    rd_check(R_SAN_ACKED, BLOCK_LINES, 32'h3F_FFFF);
  endtask

  // the background requester gets a cap and park quota taken from the hosts
  task bg_enable(int cap = 96, int park = 16);
    int host_cap = (256 - cap) / HOSTS;
    int host_park = (64 - park) / HOSTS;
    for (int h = 0; h < HOSTS; h++) begin
      wr(hreg(h, O_QOS_CAP), {7'h0, 9'(host_cap), 7'h0, 9'(host_cap)});
      wr(hreg(h, O_QOS_PARK), {9'h0, 7'(host_park), 9'h0, 7'(host_park)});
    end
    wr(R_BG_BASE + O_QOS_CAP, {7'h0, 9'(cap), 7'h0, 9'(cap)});
    wr(R_BG_BASE + O_QOS_PARK, {9'h0, 7'(park), 9'h0, 7'(park)});
  endtask

  task add_sharer(int h, bit [10:0] hb, bit [10:0] pb, bit wait_share = 1);
    map_cmd(map_word(h, hb, pb, MAP_ADD_SHARER));
    commit(wait_share);
  endtask

  // the owner has dropped every copy it took while the block was private
  task clear_omh(bit [10:0] pb);
    pd_host o = env.host[env.ref_model.rev_owner[pb]];
    bit [34:0] k;
    bit [34:0] gone[$];
    if (o.cache.first(k))
      do if (env.ref_model.block_of_key(k) == pb) gone.push_back(k); while (o.cache.next(k));
    foreach (gone[i]) o.cache.delete(gone[i]);
    o.cache_blocks.delete(pb);
    map_cmd(map_word(0, 11'd0, pb, MAP_CLEAR_OMH));
    commit();
  endtask

  task sf_tick(int ticks);
    wr(R_SF_CTRL, ticks);
  endtask

  task sf_to_cnt(int h, output int n);
    bit [31:0] d;
    rd(R_SF_TO_CNT + 16'(4 * h), d);
    n = int'(d[15:0]);
  endtask

  // host block indices for shared blocks sit above the ones std_setup uses
  function bit [10:0] sh_hblk(int h, int j);
    return 11'(h * 32 + 22 + j);
  endfunction

  // a block owned by one host and shared with others; owner-may-hold is cleared unless kept
  task share_block(int owner, int j, bit [3:0] sharers, bit keep_omh, output bit [10:0] pb);
    pb = alloc_pool();
    map_cmd(map_word(owner, sh_hblk(owner, j), pb));
    commit();
    for (int h = 0; h < HOSTS; h++) if (sharers[h] && h != owner) map_cmd(map_word(h, sh_hblk(h, j), pb, MAP_ADD_SHARER));
    commit();
    if (!keep_omh) clear_omh(pb);
  endtask

  // channel line L of a pool block: set L[9:0]^L[19:10]^L[29:20]^{9'b0,L[30]}, folded in fields
  // of PD_SF_SET_W bits (8 in a reduced build)
  static function bit [9:0] sf_set(bit [30:0] l);
    return l[0+:SF_SET_W] ^ l[SF_SET_W+:SF_SET_W] ^ l[2*SF_SET_W+:SF_SET_W] ^ SF_SET_W'(l[30]);
  endfunction

  function bit [34:0] key_of_pool_line(bit [31:0] pline);
    int c;
    bit [39:0] axi;
    env.ref_model.chan_split({pline, 6'h0}, c, axi);
    return pd_ref::key_of(c, axi);
  endfunction

  // n distinct lines of pool block pb on channel c that fall in filter set s
  function void set_lines(bit [10:0] pb, int c, bit [9:0] s, int n, ref bit [34:0] keys[$]);
    int first = int'(rng.below(SF_SETS));
    keys.delete();
    for (int i = 0; i < SF_SETS && keys.size() < n; i++) begin
      bit [34:0] k0 = key_of_pool_line({pb, 21'h0});
      bit [30:0] l;
      bit [34:0] k;
      bit [37:0] pool;
      l = k0[30:0];
      l[SF_SET_W+:SF_SET_W] = SF_SET_W'((first + i) % SF_SETS);
      l[0+:SF_SET_W] = s[0+:SF_SET_W] ^ l[SF_SET_W+:SF_SET_W] ^ l[2*SF_SET_W+:SF_SET_W] ^ SF_SET_W'(l[30]);
      k = {1'(c), 3'b0, l};
      pool = env.ref_model.chan_join(c, {k[33:0], 6'h0});
      if (pool[37:27] != pb) continue;
      keys.push_back(k);
    end
    if (keys.size() < n) pd_log::err($sformatf("only %0d lines of block %0d fall in filter set %0d", keys.size(), pb, s));
  endfunction

  function bit [51:0] haddr(int h, bit [34:0] key);
    bit ok;
    bit [51:0] a = env.ref_model.hpa_of_key(h, key, ok);
    if (!ok) pd_log::err($sformatf("host%0d does not map line %h", h, key));
    return a;
  endfunction

  // snoops host h received for a line since entry n of its log
  function int snoops_of(int h, bit [34:0] key, int from = 0);
    int n = 0;
    for (int i = from; i < env.host[h].snp_key_log.size(); i++) if (env.host[h].snp_key_log[i] == key) n++;
    return n;
  endfunction

  function longint last_ack(int h, bit [34:0] key);
    longint c = -1;
    foreach (env.host[h].ack_key_log[i]) if (env.host[h].ack_key_log[i] == key) c = env.host[h].ack_cycle_log[i];
    return c;
  endfunction

  task wait_done(pd_txn t, int limit = 20000);
    int n = 0;
    while (t.done_cycle < 0 && n < limit) begin
      cycles(1);
      n++;
    end
    pd_log::check(t.done_cycle >= 0, $sformatf("host%0d tag %h op %0d never completed", t.host, t.tag, t.op));
  endtask

  // idle tracker and no time-out at the end of a snoop-filter test
  task sf_quiet_check(bit [3:0] timed_out = 0);
    bit [31:0] d;
    int n;

    // eviction snoops may still wait for their answers after the last completion
    n = 0;
    do begin
      rd(R_SF_STATUS, d);
      n++;
    end while (d[6:0] != 0 && n < 3000);
    pd_log::check(d[6:0] == 0, $sformatf("SF_STATUS reads %0d invalidations with the block idle", d[6:0]));
    for (int h = 0; h < HOSTS; h++) begin
      sf_to_cnt(h, n);
      if (!timed_out[h]) pd_log::check(n == 0, $sformatf("SF_TO_CNT[%0d] is %0d with no time-out expected", h, n));
    end
    $display("shared writes checked %0d, shared reads checked %0d, copies installed %0d", env.n_sh_wr_checked,
             env.n_sh_rd_checked, env.n_installs);
  endtask

  `include "pd_tests_func.svh"
  `include "pd_tests_perf.svh"
  `include "pd_tests_corner.svh"
  `include "pd_tests_sf.svh"
  `include "pd_tests_rcfg.svh"
  `include "pd_tests_stride.svh"
  `include "pd_tests_tel.svh"
  `include "pd_tests_bg.svh"
  `include "pd_tests_reset.svh"
  `include "pd_tests_spec.svh"
  `include "pd_tests_mem.svh"
  `include "pd_tests_spec2.svh"
  `include "pd_tests_qos2.svh"
  `include "pd_tests_share.svh"
  `include "pd_tests_omh.svh"
endclass
