// every host backlogged on random lines of its blocks
function void flood(int h, int rd_pm = 667);
  traffic(h, rd_pm, 0, 0, 0, 1000);
endfunction

task t_perf_throughput();
  longint d[5];
  longint tot;
  real tput;
  start();
  std_setup(8);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(3000);
  count_lines(10000, d, tot);
  tput = real'(tot) / (2.0 * 10000.0);
  perf("throughput_2to1", tput, 0.92, tput >= 0.92);
endtask

task t_perf_share();
  int weight[4] = '{4, 2, 1, 1};
  int windows = 4;
  longint long_cycles = 0;
  void'($value$plusargs("windows=%d", windows));
  void'($value$plusargs("long_cycles=%d", long_cycles));
  start();
  std_setup(8);

  // the hosts' caps take the whole channel, so the background requester gives up its reset cap
  wr(R_BG_BASE + O_QOS_CAP, 0);
  set_caps(128, 64, 32, 32);
  for (int h = 0; h < HOSTS; h++) wr(hreg(h, O_QOS_WEIGHT), weight[h]);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(5000);
  if (long_cycles > 0) begin
    share_long(long_cycles, weight, 0);
    return;
  end
  for (int w = 0; w < windows; w++) begin
    longint d[5];
    longint tot;
    real worst;
    string shares;
    count_lines(20000, d, tot);
    worst = share_dev(d, tot, weight, shares);
    $display("window %0d shares%s, %0.4f lines a cycle", w, shares, real'(tot) / 20000.0);
    perf($sformatf("share_window%0d_max_rel_dev", w), worst, 0.03, worst <= 0.03);
  end
endtask

// worst relative deviation of a host's share from its weighted share
function real share_dev(longint d[5], longint tot, int weight[4], output string shares);
  real worst = 0.0;
  shares = "";
  for (int h = 0; h < HOSTS; h++) begin
    real share = tot == 0 ? 0.0 : real'(d[h]) / real'(tot);
    real target = real'(weight[h]) / 8.0;
    real dev = share / target - 1.0;
    if (dev < 0) dev = -dev;
    if (dev > worst) worst = dev;
    shares = {shares, $sformatf(" %0.4f", share)};
  end
  return worst;
endfunction

// lines counted in 10,000-cycle steps, then every 20,000-cycle window that starts on a step: the
// even steps give the consecutive windows and the odd ones the windows offset by 10,000 cycles
task share_long(longint n, int weight[4], bit guarantee);
  longint step[$];
  longint prev[5];
  int steps = int'(n / 10000);
  real worst[2] = '{guarantee ? 1.0 : 0.0, guarantee ? 1.0 : 0.0};
  int at[2] = '{-1, -1};
  int missed[2] = '{0, 0};
  int count[2] = '{0, 0};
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
    real fig;
    bit pass;
    int kind = k % 2;
    for (int r = 0; r < 5; r++) begin
      d[r] = step[5*k+r] + step[5*(k+1)+r];
      tot += d[r];
    end
    if (guarantee) begin
      fig = tot == 0 ? 0.0 : real'(d[0]) / real'(tot);
      pass = fig >= 0.25;
      shares = $sformatf(" %0.4f", fig);
      if (fig < worst[kind]) begin
        worst[kind] = fig;
        at[kind] = k;
      end
    end else begin
      fig = share_dev(d, tot, weight, shares);
      pass = fig <= 0.03;
      if (fig > worst[kind]) begin
        worst[kind] = fig;
        at[kind] = k;
      end
    end
    count[kind]++;
    if (!pass) begin
      missed[kind]++;
      $display("window from cycle %0d after warmup misses, shares%s", 10000 * k, shares);
    end
    pd_log::check(pass, $sformatf("20,000-cycle window from cycle %0d after warmup: %0.4f", 10000 * k, fig));
  end
  for (int kind = 0; kind < 2; kind++) begin
    string what = kind == 0 ? "consecutive" : "offset";
    $display("%0d %s windows over %0d cycles, %0d missed, worst %0.4f from cycle %0d after warmup", count[kind], what,
             10000 * steps, missed[kind], worst[kind], 10000 * at[kind]);
    if (guarantee) perf($sformatf("guarantee_share_host0_worst_%s", what), worst[kind], 0.25, worst[kind] >= 0.25);
    else perf($sformatf("share_max_rel_dev_worst_%s", what), worst[kind], 0.03, worst[kind] <= 0.03);
  end
  pd_log::check(steps >= 3, "a long run needs at least 30,000 cycles");
endtask

task t_perf_guarantee();
  longint d[5];
  longint tot;
  longint long_cycles = 0;
  real share;
  start();
  std_setup(8);
  wr(hreg(1, O_QOS_WEIGHT), 4);
  wr(hreg(2, O_QOS_WEIGHT), 4);
  wr(hreg(3, O_QOS_WEIGHT), 4);

  // 25% of two lines a cycle is one grant every 2.0 cycles
  wr(hreg(0, O_QOS_GUAR_INT), 32'h200);
  wr(hreg(0, O_QOS_GUAR_LIM), 32'h4000);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(5000);
  if ($value$plusargs("long_cycles=%d", long_cycles) && long_cycles > 0) begin
    share_long(long_cycles, '{1, 4, 4, 4}, 1);
    return;
  end
  count_lines(20000, d, tot);
  share = real'(d[0]) / real'(tot);
  $display("guaranteed host share %0.4f, %0.4f lines a cycle in total", share, real'(tot) / 20000.0);
  perf("guarantee_share_host0", share, 0.25, share >= 0.25);
endtask

// one read at a time, each sent on an idle device
task idle_reads(int h, bit [51:0] addrs[$]);
  foreach (addrs[i]) begin
    int n = 0;
    void'(req(h, OP_RD, addrs[i]));
    while ((env.host[h].outst.num() != 0 || env.host[h].q.size() != 0 || env.host[h].pending != null) && n < 2000) begin
      cycles(1);
      n++;
    end
    cycles(int'(rng.below(8)));
  end
  drain();
endtask

task t_perf_latency();
  int worst;
  bit [51:0] addrs[$];
  bit [10:0] pb;
  start();
  std_setup(4);
  env.check_load_idle = 1;
  for (int i = 0; i < 200; i++) addrs.push_back(env.gen[0].pick_addr());
  env.rec_dev_lat = 1;
  idle_reads(0, addrs);
  env.rec_dev_lat = 0;
  worst = percentile(env.dev_lat, 100);
  $display("device-added idle read latency: min %0d mean %0.2f max %0d over %0d reads", percentile(env.dev_lat, 1),
           mean(env.dev_lat), worst, env.dev_lat.size());
  pd_log::check(env.dev_lat.size() == 200, "idle latency samples missing");
  perf("idle_read_latency_max", real'(worst), 24.0, worst <= 24);

  // a shared block: the first read of each line allocates a filter way, the second hits
  share_block(1, 0, 4'h3, 0, pb);
  addrs.delete();
  for (int i = 0; i < 100; i++) addrs.push_back(haddr(0, key_of_pool_line({pb, 21'(rng.below(1 << 21))})));
  for (int i = 0; i < 100; i++) addrs.push_back(addrs[i]);
  env.dev_lat.delete();
  env.rec_dev_lat = 1;
  idle_reads(0, addrs);
  env.rec_dev_lat = 0;
  worst = percentile(env.dev_lat, 100);
  $display("device-added idle read latency of a shared block: min %0d mean %0.2f max %0d over %0d reads",
           percentile(env.dev_lat, 1), mean(env.dev_lat), worst, env.dev_lat.size());
  pd_log::check(env.dev_lat.size() == 200 && env.n_sh_rd_checked == 200, "idle shared latency samples missing");
  perf("idle_shared_read_latency_max", real'(worst), 24.0, worst <= 24);
endtask

// host 0 reads at 5% of its quarter share, one read every 40 cycles
task light_reads(int n, output int p99);
  env.host[0].lat.delete();
  env.host[0].keep_lat = 1;
  env.gen[0].rd_pm = 1000;
  env.gen[0].set_pm = 0;
  env.gen[0].err_pm = 0;
  env.gen[0].period = 40;
  env.gen[0].next_time = env.now;
  env.gen[0].remaining = n;
  env.gen[0].enable = 1;
  while (env.host[0].lat.size() < n) cycles(100);
  env.host[0].keep_lat = 0;
  p99 = percentile(env.host[0].lat, 99);
endtask

task t_perf_p99();
  int alone, loaded;
  real ratio;
  start();
  std_setup(8);
  light_reads(500, alone);
  for (int h = 1; h < HOSTS; h++) flood(h);
  cycles(3000);
  light_reads(500, loaded);
  ratio = real'(loaded) / real'(alone);
  $display("light host p99 read latency alone %0d, with three hosts flooding %0d", alone, loaded);
  perf("p99_latency_ratio", ratio, 1.5, ratio <= 1.5);
endtask

// lines and mean read latency of hosts 0 to 2
task others(int n, output real tput, output real lat);
  longint d[5];
  longint tot;
  int all[$];
  for (int h = 0; h < 3; h++) begin
    env.host[h].lat.delete();
    env.host[h].keep_lat = 1;
  end
  count_lines(n, d, tot);
  tput = real'(d[0] + d[1] + d[2]) / real'(n);
  for (int h = 0; h < 3; h++) begin
    env.host[h].keep_lat = 0;
    foreach (env.host[h].lat[i]) all.push_back(env.host[h].lat[i]);
  end
  lat = mean(all);
endtask

task t_withhold_dc();
  real t0, l0, t1, l1;
  start();
  std_setup(8);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(3000);
  others(10000, t0, l0);
  env.host[3].hold_dc = 1;
  cycles(3000);
  others(10000, t1, l1);
  env.host[3].hold_dc = 0;
  $display("hosts 0-2: %0.4f lines a cycle, mean read latency %0.1f; with host 3 withholding: %0.4f, %0.1f", t0, l0,
           t1, l1);
  perf("withhold_others_throughput_ratio", t1 / t0, 0.97, t1 / t0 >= 0.97);
  perf("withhold_others_latency_ratio", l1 / l0, 1.10, l1 / l0 <= 1.10);
endtask

task t_hammer();
  longint d[5];
  longint tot;
  real base, hot;
  longint done0, done1;
  start();
  std_setup(8);

  // hosts 2 and 3 alone
  flood(2);
  flood(3);
  cycles(3000);
  count_lines(10000, d, tot);
  base = real'(d[2] + d[3]) / 10000.0;

  // hosts 0 and 1 each hammer one line, one per channel
  begin
    bit [51:0] hot0 = line_on_chan(0, 0);
    bit [51:0] hot1 = line_on_chan(1, 1);
    env.gen[0].clear();
    env.gen[0].lines.push_back(hot0);
    env.gen[1].clear();
    env.gen[1].lines.push_back(hot1);
  end
  traffic(0, 500, 300, 0, 1000);
  traffic(1, 500, 300, 0, 1000);
  cycles(2000);
  done0 = env.host[0].n_done;
  done1 = env.host[1].n_done;
  count_lines(10000, d, tot);
  hot = real'(d[2] + d[3]) / 10000.0;
  $display("hosts 2-3: %0.4f lines a cycle alone, %0.4f with two hot lines; hot hosts completed %0d and %0d", base, hot,
           env.host[0].n_done - done0, env.host[1].n_done - done1);
  pd_log::check(env.host[0].n_done > done0 && env.host[1].n_done > done1, "hot-line hosts made no progress");
  perf("hammer_others_throughput_ratio", hot / base, 0.97, hot / base >= 0.97);

  // every host on its own hot line
  for (int h = 2; h < HOSTS; h++) begin
    bit [51:0] a = env.gen[h].lines[0];
    env.gen[h].clear();
    env.gen[h].lines.push_back(a);
    traffic(h, 500, 300, 0, 1000);
  end
  cycles(5000);
endtask

function int loads(int h, int v);
  return env.load_seen[h][v];
endfunction

task clear_loads();
  for (int h = 0; h < HOSTS; h++) for (int v = 0; v < 4; v++) env.load_seen[h][v] = 0;
endtask

// regulators and load indicator of host 0 while every host floods
task t_qos_reg();
  longint d[5];
  longint tot;
  int n;
  real rate;
  start();
  std_setup(8);
  for (int h = 0; h < HOSTS; h++) flood(h);

  // thresholds 1, 2, 3: a host with many reads out reports 3
  wr(hreg(0, O_QOS_LOAD_THR), 32'd1 | (32'd2 << 10) | (32'd3 << 20));
  cycles(2000);
  clear_loads();
  cycles(5000);
  n = loads(0, 0) + loads(0, 1) + loads(0, 2) + loads(0, 3);
  $display("load 3 on %0d of %0d data completions with thresholds 1, 2, 3", loads(0, 3), n);
  pd_log::check(n > 1000 && loads(0, 3) * 100 >= n * 95, "load indicator below 3 with thresholds 1, 2, 3");

  // sustained regulator at one line every 4 cycles, thresholds out of reach
  wr(hreg(0, O_QOS_LOAD_THR), 32'd511 | (32'd511 << 10) | (32'd511 << 20));
  wr(hreg(0, O_QOS_SUST_INT), 32'h400);
  cycles(2000);
  clear_loads();
  count_lines(10000, d, tot);
  rate = real'(d[0]) / 10000.0;
  n = loads(0, 0) + loads(0, 1) + loads(0, 2) + loads(0, 3);
  $display("sustained 4.0: host 0 at %0.4f lines a cycle, loads %0d %0d %0d %0d", rate, loads(0, 0), loads(0, 1),
           loads(0, 2), loads(0, 3));
  // the limit is exact, and the floor only shows that the host still makes progress
  pd_log::check(d[0] <= 10000 / 4 + 2, "sustained regulator lets more than one line every 4 cycles through");
  pd_log::check(rate >= 0.5 * 0.25, "host 0 starved under its sustained regulator");
  pd_log::check(loads(0, 1) == 0 && loads(0, 3) == 0 && loads(0, 2) * 2 >= n,
                "load indicator not 2 while the regulator holds requests back");

  // peak regulator at one line every 3 cycles
  wr(hreg(0, O_QOS_SUST_INT), 0);
  wr(hreg(0, O_QOS_PEAK_INT), 32'h300);
  cycles(2000);
  count_lines(9000, d, tot);
  rate = real'(d[0]) / 9000.0;
  $display("peak 3.0: host 0 at %0.4f lines a cycle", rate);
  pd_log::check(d[0] <= 9000 / 3 + 2, "peak regulator lets more than one line every 3 cycles through");
  pd_log::check(rate >= 0.5 / 3.0, "host 0 starved under its peak regulator");
  wr(hreg(0, O_QOS_PEAK_INT), 0);
endtask
