// weights, caps and park quotas by host index for the shared-block share test
localparam int SHARE_WEIGHT[4] = '{1, 4, 1, 2};
localparam int SHARE_CAP[4] = '{24, 96, 24, 48};
localparam int SHARE_PARK[4] = '{7, 28, 7, 14};
localparam int SHARE_LINES = 1024;

// the settings are written in rising order, so the caps and quotas of the hosts lowered first leave
// room under the sum checks for those raised after; the background requester keeps its reset values
task share_qos();
  int order[4] = '{0, 2, 3, 1};
  for (int h = 0; h < HOSTS; h++) wr(hreg(h, O_QOS_WEIGHT), SHARE_WEIGHT[h]);
  foreach (order[i]) wr(hreg(order[i], O_QOS_CAP), {7'h0, 9'(SHARE_CAP[order[i]]), 7'h0, 9'(SHARE_CAP[order[i]])});
  foreach (order[i]) wr(hreg(order[i], O_QOS_PARK), {9'h0, 7'(SHARE_PARK[order[i]]), 9'h0, 7'(SHARE_PARK[order[i]])});
  for (int h = 0; h < HOSTS; h++) begin
    rd_check(hreg(h, O_QOS_WEIGHT), SHARE_WEIGHT[h]);
    rd_check(hreg(h, O_QOS_CAP), {7'h0, 9'(SHARE_CAP[h]), 7'h0, 9'(SHARE_CAP[h])});
    rd_check(hreg(h, O_QOS_PARK), {9'h0, 7'(SHARE_PARK[h]), 9'h0, 7'(SHARE_PARK[h])});
  end
  rd_check(R_BG_BASE + O_QOS_CAP, QOS_RESET_BG[7]);
  rd_check(R_BG_BASE + O_QOS_PARK, QOS_RESET_BG[8]);
endtask

// Lines of the hosts counted in 10,000-cycle steps. Every 20,000-cycle window that starts on a step
// is checked, the even steps giving the consecutive windows and the odd ones those offset by 10,000
// cycles. The shares are of the host lines alone.
task share_windows(string what, longint n, int weight[4]);
  longint step[$];
  longint prev[5];
  int steps = int'(n / 10000);
  real worst[2] = '{0.0, 0.0};
  int at[2] = '{-1, -1};
  int count[2] = '{0, 0};
  pd_log::check(steps >= 8, $sformatf("%0d cycles give fewer than four consecutive windows", n));
  prev = env.lines_by_host;
  for (int i = 0; i < steps; i++) begin
    cycles(10000);
    for (int r = 0; r < 5; r++) begin
      step.push_back(env.lines_by_host[r] - prev[r]);
      prev[r] = env.lines_by_host[r];
    end
  end
  for (int k = 0; k + 1 < steps; k++) begin
    longint d[5];
    longint tot = 0;
    string shares;
    real dev;
    int kind = k % 2;
    string order = kind == 0 ? "consecutive" : "offset";
    for (int r = 0; r < 5; r++) d[r] = step[5*k+r] + step[5*(k+1)+r];
    for (int h = 0; h < HOSTS; h++) tot += d[h];
    dev = share_dev(d, tot, weight, shares);
    $display("window from cycle %0d after warmup, %s: shares%s, %0.4f lines a cycle, %0d background lines, deviation %0.4f",
             10000 * k, order, shares, real'(tot) / 20000.0, d[4], dev);
    if (dev > worst[kind]) begin
      worst[kind] = dev;
      at[kind] = k;
    end
    count[kind]++;
    pd_log::check(dev <= 0.03, $sformatf("20,000-cycle window from cycle %0d after warmup: shares%s, deviation %0.4f",
                                         10000 * k, shares, dev));
  end
  for (int kind = 0; kind < 2; kind++) begin
    string order = kind == 0 ? "consecutive" : "offset";
    $display("%0d %s windows, worst %0.4f from cycle %0d after warmup", count[kind], order, worst[kind], 10000 * at[kind]);
    perf($sformatf("%s_max_rel_dev_worst_%s", what, order), worst[kind], 0.03, worst[kind] <= 0.03);
  end
endtask

// One block is added dirty to host 0 and shared with hosts 1 to 3, and owner-may-hold is cleared.
// Each host floods random lines of its own quarter of the block until the filter is full, then
// 1,024 lines of it, at weights 1:4:1:2 with caps and park quotas to match. The weight-1 host 2
// follows the weight-4 host 1 in requester order.
task t_share_shared();
  int quarter = BLOCK_LINES / HOSTS;
  longint long_cycles = 80000;
  bit [10:0] pb;
  void'($value$plusargs("long_cycles=%d", long_cycles));
  keep_clean = 0;
  start();
  for (int h = 0; h < HOSTS; h++) set_dec(h, 0, std_dec(h));
  wr(R_CTRL, 32'd4);
  env.ref_model.chan_gran = 4;
  qos_reset_check();

  // dirty add for host 0
  pb = alloc_pool();
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_DIRTY_ADD_DONE);
  map_cmd(map_word(0, sh_hblk(0, 0), pb));
  commit(0);
  check_rev_state(pb, BLK_SANITIZING);
  wait_rcfg_done();
  rb_done(FM_DIRTY_ADD_DONE, "dirty add");
  check_irq(FM_DIRTY_ADD_DONE);

  // hosts 1 to 3 as sharers in one commit
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SHARE_DONE);
  for (int h = 1; h < HOSTS; h++) map_cmd(map_word(h, sh_hblk(h, 0), pb, MAP_ADD_SHARER));
  commit();
  rb_done(FM_SHARE_DONE, "add sharer");
  check_irq(FM_SHARE_DONE);
  clear_omh(pb);
  check_tables(pb);

  // filter fill from the whole quarter
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].clear();
    env.gen[h].add_region(0, {sh_hblk(h, 0), 27'(h * quarter) << 6}, longint'(quarter), 1);
    snoop_delay(h, 0, 0);
    flood(h);
  end
  begin
    longint reads = env.n_sh_rd_checked;
    int n = 0;
    while (env.n_sh_rd_checked - reads < 2 * FILTER_LINES && n < 200000) begin
      cycles(100);
      n += 100;
    end
    pd_log::check(n < 200000, $sformatf("%0d shared reads in 200,000 cycles of flood", env.n_sh_rd_checked - reads));
    $display("[%0d] filter filled after %0d cycles of flood", env.now, n);
  end

  // 1,024 distinct lines of the quarter for each host
  for (int h = 0; h < HOSTS; h++) begin
    bit taken[int];
    env.gen[h].clear();
    while (taken.num() < SHARE_LINES) begin
      int l = int'(rng.below(quarter));
      if (taken.exists(l)) continue;
      taken[l] = 1;
      env.gen[h].lines.push_back(env.ref_model.hpa_of(h, 0, {sh_hblk(h, 0), 27'(h * quarter + l) << 6}));
    end
  end
  share_qos();
  cycles(3000);
  $display("[%0d] warmup over", env.now);

  share_windows("shared_share", long_cycles, SHARE_WEIGHT);
  drain();
  sf_quiet_check();
endtask
