// the background requester gets a cap and park quota of its own and host h the rest of what it is
// given, on each channel
task bg_room(int h = 3, int host_cap = 64, int host_park = 16, int cap = 16, int park = 8);
  wr(hreg(h, O_QOS_CAP), {7'h0, 9'(host_cap - cap), 7'h0, 9'(host_cap - cap)});
  wr(hreg(h, O_QOS_PARK), {9'h0, 7'(host_park - park), 9'h0, 7'(host_park - park)});
  wr(R_BG_BASE + O_QOS_CAP, {7'h0, 9'(cap), 7'h0, 9'(cap)});
  wr(R_BG_BASE + O_QOS_PARK, {9'h0, 7'(park), 9'h0, 7'(park)});
endtask

// lines by pool line number
function void pool_split(bit [31:0] pl, output int c, output bit [39:0] axi);
  env.ref_model.chan_split({pl, 6'h0}, c, axi);
endfunction

function void mark_corr(bit [31:0] pl);
  int c;
  bit [39:0] axi;
  pool_split(pl, c, axi);
  env.mem[c].corr_line[axi[39:6]] = 1;
endfunction

function void mark_poison(bit [31:0] pl);
  int c;
  bit [39:0] axi;
  pool_split(pl, c, axi);
  env.mem[c].poison_line[axi[39:6]] = 1;
endfunction

function void mark_fail(bit [31:0] pl);
  int c;
  bit [39:0] axi;
  pool_split(pl, c, axi);
  env.mem[c].fail_write[axi[39:6]] = 1;
endfunction

function bit is_corr(bit [31:0] pl);
  int c;
  bit [39:0] axi;
  pool_split(pl, c, axi);
  return env.mem[c].corr_line.exists(axi[39:6]) && !env.mem[c].bad_line(axi);
endfunction

function bit [511:0] mem_line(bit [31:0] pl);
  int c;
  bit [39:0] axi;
  pool_split(pl, c, axi);
  return env.mem[c].peek(axi);
endfunction

function int chan_of(bit [31:0] pl);
  int c;
  bit [39:0] axi;
  pool_split(pl, c, axi);
  return c;
endfunction

function bit [10:0] pool_of(int h, int i);
  return env.ref_model.fwd_blk[h][std_hblk(h, i)];
endfunction

// scrub control
task scrub_start(bit [31:0] pos, int interval);
  wr(R_SCRUB_POS, pos);
  rd_check(R_SCRUB_POS, pos);
  env.scrub_ref.run_start(pos, interval);
  wr(R_SCRUB_CTRL, {16'(interval), 15'h0, 1'b1});
endtask

task scrub_stop(int limit = 40000);
  bit [31:0] d;
  string e;
  int n = 0;
  wr(R_SCRUB_CTRL, {16'(env.scrub_ref.interval), 16'h0});
  do begin
    rd(R_SCRUB_STATUS, d);
    if (d[0]) cycles(20);
    n += 20;
  end while (d[0] && n < limit);
  pd_log::check(!d[0], $sformatf("SCRUB_STATUS.ACTIVE still set %0d cycles after EN was cleared", n));
  pd_log::check(d[12:8] == 0, $sformatf("SCRUB_STATUS.IN_FLIGHT %0d with scrub inactive", d[12:8]));
  rd(R_SCRUB_POS, d);
  e = env.scrub_ref.run_end(d);
  if (e != "") pd_log::err(e);
endtask

task wait_scrub_reads(longint n, int limit);
  int k = 0;
  while (env.scrub_ref.n_ar < n && k < limit) begin
    cycles(10);
    k += 10;
  end
  pd_log::check(env.scrub_ref.n_ar >= n, $sformatf("%0d scrub reads after %0d cycles, expected %0d", env.scrub_ref.n_ar,
                                                    k, n));
endtask

task wait_line_read(bit [31:0] pl, int limit);
  int k = 0;
  while (!env.scrub_ref.obs_rd.exists(pl) && k < limit) begin
    cycles(1);
    k++;
  end
  pd_log::check(env.scrub_ref.obs_rd.exists(pl), $sformatf("pool line %h never scrubbed", pl));
endtask

task wait_line_wb(bit [31:0] pl, int count, int limit);
  int k = 0;
  while (!(env.scrub_ref.wb_b_cycle.exists(pl) && env.scrub_ref.obs_wb[pl] >= count) && k < limit) begin
    cycles(5);
    k += 5;
  end
  pd_log::check(env.scrub_ref.obs_wb.exists(pl) && env.scrub_ref.obs_wb[pl] >= count,
                $sformatf("pool line %h has no write-back number %0d after %0d cycles", pl, count, k));
endtask

// every scrub read and write-back seen at AXI against the finished runs; returns the faults found
function int scrub_compare(string what, ref longint reads, ref longint wbs);
  bit [31:0] k;
  int bad = 0;
  pd_scrub_ref s = env.scrub_ref;
  reads = 0;
  wbs = 0;
  if (s.exp_rd.first(k))
    do begin
      int o = s.obs_rd.exists(k) ? s.obs_rd[k] : 0;
      if (o != s.exp_rd[k] && bad++ < 5)
        pd_log::err($sformatf("%s: pool line %h scrubbed %0d times, expected %0d", what, k, o, s.exp_rd[k]));
      reads += s.exp_rd[k];
    end while (s.exp_rd.next(k));
  if (s.obs_rd.first(k))
    do
      if (!s.exp_rd.exists(k) && bad++ < 5)
        pd_log::err($sformatf("%s: pool line %h scrubbed outside every run", what, k));
    while (s.obs_rd.next(k));
  if (s.obs_rd.first(k))
    do begin
      int e = is_corr(k) ? s.obs_rd[k] : 0;
      int o = s.obs_wb.exists(k) ? s.obs_wb[k] : 0;
      if (o != e && bad++ < 5)
        pd_log::err($sformatf("%s: pool line %h written back %0d times, expected %0d", what, k, o, e));
      wbs += e;
    end while (s.obs_rd.next(k));
  if (s.obs_wb.first(k))
    do
      if (!s.obs_rd.exists(k) && bad++ < 5) pd_log::err($sformatf("%s: write-back of pool line %h never read", what, k));
    while (s.obs_wb.next(k));
  return bad;
endfunction

// the same, then the counters and status registers
task scrub_check(string what, longint min_reads = 1);
  bit [31:0] d;
  longint reads, wbs;
  pd_scrub_ref s = env.scrub_ref;
  int bad = scrub_compare(what, reads, wbs);
  pd_log::check(bad == 0 && reads >= min_reads,
                $sformatf("%s: %0d scrub reads checked, at least %0d expected", what, reads, min_reads));
  rd_check(R_SCRUB_READS, 32'(s.n_ret));
  rd_check(R_SCRUB_CORR, 32'(s.n_corr));
  rd_check(R_SCRUB_UNCORR, 32'(s.n_uncorr));
  rd(R_SCRUB_STATUS, d);
  pd_log::check(d[12:0] == 0 && int'(d[31:16]) == s.passes,
                $sformatf("%s: SCRUB_STATUS %h, expected idle with %0d passes", what, d, s.passes));
  $display("%s: %0d scrub reads and %0d write-backs checked, %0d write-back data checks, %0d passes", what, reads, wbs,
           env.n_wb_checked, s.passes);
endtask

// error logs
function bit [15:0] log_base(int g);
  return g == LOG_FM ? R_ERRLOG_FM : R_ERRLOG_HOST + 16'(g) * 16'h10;
endfunction

// under traffic a report may land between the head read and the address reads, so a live read of an
// empty head skips the address registers
task log_head(int g, output pd_err_rec r, output bit [31:0] head, input bit live = 0);
  bit [31:0] lo, hi;
  bit [15:0] b = log_base(g);
  rd(b, head);
  r = new();
  if (live && !head[0]) return;
  rd(b + 16'h4, lo);
  rd(b + 16'h8, hi);
  r.kind = int'(head[3:1]);
  r.info = int'(head[7:4]);
  r.avalid = head[8];
  r.addr = g == LOG_FM ? {14'h0, hi[5:0], lo} : {hi[19:0], lo};
  if (!head[0]) pd_log::check(head[11:0] == 0 && lo == 0 && hi == 0,
                              $sformatf("log %0d: empty head reads %h %h %h", g, head, lo, hi));
endtask

// every entry of log g read and popped against the model. In exact mode COUNT and OVERFLOW must be the
// model's; otherwise events may have been lost at capture, so the fabric manager's COUNT and OVERFLOW
// add up to its reports and a host's stay within them, and the overflow count is cleared at the end.
task log_drain(int g, bit exact, output int n);
  pd_err_rec r;
  bit [31:0] head;
  int count, ovf;
  n = 0;
  log_head(g, r, head);
  count = int'(head[15:12]);
  ovf = int'(head[31:16]);
  if (exact)
    pd_log::check(count == env.err_ref.held[g].size() && ovf == env.err_ref.overflow[g],
                  $sformatf("log %0d: COUNT %0d OVERFLOW %0d, expected %0d and %0d", g, count, ovf,
                            env.err_ref.held[g].size(), env.err_ref.overflow[g]));
  else if (g == LOG_FM)
    pd_log::check(count + ovf == env.err_ref.sent[g].size(),
                  $sformatf("fabric manager log: COUNT %0d and OVERFLOW %0d for %0d events", count, ovf,
                            env.err_ref.sent[g].size()));
  else
    pd_log::check(count + ovf <= env.err_ref.sent[g].size(),
                  $sformatf("log %0d: COUNT %0d and OVERFLOW %0d for %0d reports", g, count, ovf,
                            env.err_ref.sent[g].size()));
  for (int i = 0; i < count; i++) begin
    string e;
    if (i != 0) log_head(g, r, head);
    if (!head[0] || int'(head[15:12]) != count - i) begin
      pd_log::err($sformatf("log %0d: head %h after %0d pops of %0d entries", g, head, i, count));
      break;
    end
    e = exact ? env.err_ref.take(g, r) : env.err_ref.take_any(g, r);
    if (e != "") pd_log::err(e);
    else pd_log::ok();
    n++;
    wr(log_base(g) + 16'hC, 32'h1);
  end
  log_head(g, r, head);
  pd_log::check(!head[0] && head[15:12] == 0, $sformatf("log %0d: head %h after every entry was popped", g, head));
  if (!exact) begin
    wr(log_base(g) + 16'hC, 32'h2);
    env.err_ref.sync(g);
  end
endtask

// every log emptied; returns the entries checked
task logs_check(bit exact, output int n);
  n = 0;
  for (int g = 0; g <= LOG_FM; g++) begin
    int k;
    log_drain(g, exact, k);
    n += k;
  end
endtask

task logs_expect(int want, string what, bit exact = 1);
  int n;
  cycles(200);
  logs_check(exact, n);
  pd_log::check(n == want && want > 0, $sformatf("%s: %0d log entries read, expected %0d", what, n, want));
endtask

task irq_setup(bit [31:0] fm_enable = 32'h1 << FM_ERRLOG);
  for (int h = 0; h < HOSTS; h++) begin
    wr(hreg(h, O_HOST_IRQ_ENABLE), 32'h1);
    wr(hreg(h, O_HOST_IRQ_STATUS), 32'h1);
  end
  wr(R_FM_IRQ_ENABLE, fm_enable);
  wr(R_FM_IRQ_STATUS, 32'hFFFF);
  cycles(4);
  for (int g = 0; g <= LOG_FM; g++) env.err_ref.irq_reports[g] = 0;
  for (int h = 0; h < HOSTS; h++) env.irq_host_seen[h] = 0;
  env.irq_fm_seen = 0;
endtask

// an interrupt exactly where a log got a report since the last check, then cleared
task irq_check(string what);
  bit [31:0] d;
  for (int h = 0; h < HOSTS; h++) begin
    bit want = env.err_ref.irq_reports[h] != 0;
    rd(hreg(h, O_HOST_IRQ_STATUS), d);
    pd_log::check(d[0] == want && env.irq_host_seen[h] == want && vif.irq_host[h] == want,
                  $sformatf("%s: host%0d ERRLOG status %0d, irq_host seen %0d now %0d, expected %0d", what, h, d[0],
                            env.irq_host_seen[h], vif.irq_host[h], want));
    wr(hreg(h, O_HOST_IRQ_STATUS), 32'h1);
  end
  begin
    bit want = env.err_ref.irq_reports[LOG_FM] != 0;
    rd(R_FM_IRQ_STATUS, d);
    pd_log::check(d[FM_ERRLOG] == want && env.irq_fm_seen == want,
                  $sformatf("%s: FM ERRLOG status %0d, irq_fm seen %0d, expected %0d", what, d[FM_ERRLOG],
                            env.irq_fm_seen, want));
    wr(R_FM_IRQ_STATUS, 32'hFFFF);
  end
  cycles(4);
  pd_log::check(vif.irq_host == 0 && vif.irq_fm == 0, $sformatf("%s: interrupts still high after the clear", what));
  for (int g = 0; g <= LOG_FM; g++) env.err_ref.irq_reports[g] = 0;
  for (int h = 0; h < HOSTS; h++) env.irq_host_seen[h] = 0;
  env.irq_fm_seen = 0;
endtask

// a read of one line, waited for
task read_line_of(int h, bit [31:0] pl);
  wait_done(req(h, OP_RD, haddr(h, key_of_pool_line(pl))));
endtask

task t_scrub_basic();
  bit [10:0] pb, last;
  bit [31:0] p, d;
  int n;
  start();
  std_setup(4);
  bg_room(3);
  irq_setup();

  // reset values and refusals
  rd_check(R_SCRUB_CTRL, 32'h0040_0000);
  rd_check(R_SCRUB_POS, 0);
  rd_check(R_SCRUB_STATUS, 0);
  rd_check(R_SCRUB_READS, 0);
  rd_check(R_SCRUB_CORR, 0);
  rd_check(R_SCRUB_UNCORR, 0);
  wr(R_SCRUB_STATUS, 32'h1, -1);
  wr(R_SCRUB_READS, 32'h1, -1);
  rd(16'h0338, d, 1);
  rd(16'h033C, d, 1);

  // 48 lines of a block of host 2 from an unaligned start, three corrected and two poisoned
  pb = pool_of(2, 1);
  p = {pb, 21'(rng.range(1, 1 << 20))};
  mark_corr(p + 3);
  mark_corr(p + 10);
  mark_corr(p + 17);
  mark_poison(p + 6);
  mark_poison(p + 21);
  scrub_start(p, 64);
  wait_scrub_reads(48, 48 * 64 + 3000);

  // POS is refused while EN is set
  wr(R_SCRUB_POS, p + 1000, -1);
  rd(R_SCRUB_POS, d);
  pd_log::check(d != p + 1000 && d - p >= 48 && d - p < 80, $sformatf("SCRUB_POS %h while running from %h", d, p));
  scrub_stop();
  for (int i = 1; i < env.scrub_ref.ar_at.size(); i++)
    if (env.scrub_ref.ar_at[i] - env.scrub_ref.ar_at[0] < 64 * i - 40) begin
      pd_log::err($sformatf("scrub read %0d at AXI %0d cycles after the first, faster than one every 64", i,
                            env.scrub_ref.ar_at[i] - env.scrub_ref.ar_at[0]));
      break;
    end
  scrub_check("unaligned start", 48);
  // five reports each for host 2 and the fabric manager, as far as a log holds them
  logs_expect(2 * (ERRLOG_DEPTH < 5 ? ERRLOG_DEPTH : 5), "corrected and poisoned lines of host 2's block");
  irq_check("scrub of a private block");

  // the walk leaves the last block of the pool, wraps, skips free blocks and counts a pass
  if (!pool_used[POOL_BLOCKS-1]) begin
    pool_used[POOL_BLOCKS-1] = 1;
    map_cmd(map_word(2, next_hblk(2), 11'(POOL_BLOCKS - 1)));
    commit();
  end
  last = 11'(POOL_BLOCKS - 1);
  scrub_start({last, 21'h1F_FFFF - 21'd19}, 0);
  wait_scrub_reads(env.scrub_ref.n_ar + 40, 60000);
  scrub_stop();
  scrub_check("wrap past the last block", 40);

  // every scrub slot of a channel in use, with a slow memory and no pacing
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].latency = 400;
    env.scrub_ref.max_in_flight[c] = 0;
  end
  scrub_start({pool_of(1, 2), 21'h100}, 0);
  cycles(600);
  rd(R_SCRUB_STATUS, d);
  pd_log::check(d[0] && d[12:8] > 0 && d[12:8] <= 2 * SCRUB_SLOTS, $sformatf("SCRUB_STATUS %h with slow reads in flight", d));
  wait_scrub_reads(env.scrub_ref.n_ar + 150, 20000);
  scrub_stop();
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].latency = 120;
    pd_log::check(env.scrub_ref.max_in_flight[c] == SCRUB_SLOTS,
                  $sformatf("at most %0d scrub reads open on channel %0d, expected %0d", env.scrub_ref.max_in_flight[c],
                            c, SCRUB_SLOTS));
  end
  scrub_check("slow memory", 150);
  drain();
  logs_check(1, n);
  pd_log::check(n == 0, $sformatf("%0d log entries from clean lines", n));
endtask

// a partial write sent while the scrub read of its line is at memory waits for the write-back
task t_scrub_pwr_second();
  bit [31:0] p;
  pd_txn w[$];
  int lines = 16;
  start();
  std_setup(2);
  bg_room(3);
  p = {pool_of(0, 0), 21'(rng.below(1 << 20)) & ~21'h7};
  for (int i = 0; i < lines; i++) mark_corr(p + i);
  scrub_start(p, 1000);
  for (int i = 0; i < lines; i++) begin
    bit [31:0] pl = p + i;
    wait_line_read(pl, 3000);
    cycles((i * 37) % 240);
    w.push_back(req(0, OP_PWR, haddr(0, key_of_pool_line(pl)), rng.line(), rng.next() | 64'h1));
  end
  wait_all(w);
  scrub_stop();
  drain();
  pwr_survived(p, w);
  scrub_check("partial write after the scrub read", lines);
endtask

// the write after its line's write-back, and its bytes in memory and in a read by the host
task pwr_survived(bit [31:0] p, pd_txn w[$], bit after_wb = 1);
  foreach (w[i]) begin
    bit [31:0] pl = p + i;
    bit [511:0] m = mem_line(pl);
    bit [511:0] s = strobe_bits(w[i].mask);
    if (after_wb)
      pd_log::check(env.scrub_ref.wb_b_cycle.exists(pl) && w[i].axi_cycle > env.scrub_ref.wb_b_cycle[pl],
                    $sformatf("partial write of pool line %h at AXI in cycle %0d, before its write-back's response",
                              pl, w[i].axi_cycle));
    pd_log::check((m & s) == (w[i].data & s), $sformatf("pool line %h lost bytes of the partial write", pl));
    pd_log::check(m == env.ref_model.read_line(key_of_pool_line(pl)),
                  $sformatf("pool line %h differs from the model after scrub and partial write", pl));
    read_line_of(0, pl);
  end
endtask

// the scrub of a line is programmed after its partial write reached AXI, then while the write is still
// on its way, so that the two are granted close together in either order
task t_scrub_pwr_first();
  bit [31:0] p;
  pd_txn w[$];
  int lines = 12;
  start();
  std_setup(2);
  bg_room(3);
  p = {pool_of(0, 0), 21'(rng.below(1 << 20)) & ~21'h7};
  for (int i = 0; i < lines; i++) begin
    bit [31:0] pl = p + i;
    int k = 0;
    pd_txn t;
    mark_corr(pl);
    t = req(0, OP_PWR, haddr(0, key_of_pool_line(pl)), rng.line(), rng.next() | 64'h1);
    w.push_back(t);
    if (i < lines / 2) begin
      while (!t.axi_seen && k < 2000) begin
        cycles(1);
        k++;
      end
      pd_log::check(t.axi_seen, $sformatf("partial write of pool line %h never reached AXI", pl));
      cycles(i);
    end else cycles(i - lines / 2);
    scrub_start(pl, 1000);
    wait_line_wb(pl, 1, 3000);
    scrub_stop();
    wait_done(t);
    if (i < lines / 2)
      pd_log::check(env.scrub_ref.rd_cycle.exists(pl) && env.scrub_ref.rd_cycle[pl] > t.b_cycle,
                    $sformatf("scrub read of pool line %h at AXI in cycle %0d, before the partial write's response in %0d",
                              pl, env.scrub_ref.rd_cycle[pl], t.b_cycle));
  end
  drain();
  pwr_survived(p, w, 0);
  scrub_check("scrub after the partial write", lines);
endtask

// hammering hosts are kept at a fixed number of requests outstanding, enough to fill their park
// quotas, because the line serves one request at a time and a deeper queue only lengthens the drain
task hammer_hold(bit [3:0] hosts, ref bit on, input int depth = 24);
  while (on) begin
    for (int h = 0; h < HOSTS; h++)
      if (hosts[h]) env.gen[h].remaining = env.host[h].outst.num() < depth ? depth - env.host[h].outst.num() : 0;
    cycles(50);
  end
endtask

task hammer_scrub(bit [31:0] pl, int runs, ref int wbs);
  for (int r = 0; r < runs; r++) begin
    longint done = 0;
    for (int h = 0; h < HOSTS; h++) done -= env.host[h].n_done;
    scrub_start(pl, 4096);
    wbs++;
    wait_line_wb(pl, wbs, 30000);
    scrub_stop();
    for (int h = 0; h < HOSTS; h++) done += env.host[h].n_done;
    pd_log::check(done > 0, "the hammering hosts made no progress during a scrub run");
  end
endtask

// all hosts hammer one shared line while scrub corrects it again and again
task t_scrub_hammer();
  longint d[5];
  longint tot;
  real base, hot;
  bit [10:0] pb;
  bit [34:0] k;
  bit [31:0] pl;
  bit on;
  int wbs = 0;
  start();
  std_setup(8);
  bg_room(3);
  irq_setup();
  share_block(1, 0, 4'hF, 0, pb);
  pl = {pb, 21'(rng.below(1 << 21))};
  k = key_of_pool_line(pl);
  mark_corr(pl);

  flood(2);
  flood(3);
  cycles(3000);
  count_lines(10000, d, tot);
  base = real'(d[2] + d[3]) / 10000.0;

  // hosts 0 and 1 hammer the line while scrub reads and writes it back twice
  for (int h = 0; h < 2; h++) begin
    env.gen[h].clear();
    env.gen[h].lines.push_back(haddr(h, k));
    traffic(h, 500, 300, 0, 1000);
  end
  on = 1;
  fork
    hammer_hold(4'h3, on);
    begin
      cycles(2000);
      fork
        count_lines(10000, d, tot);
        hammer_scrub(pl, 2, wbs);
      join
      on = 0;
    end
  join
  hot = real'(d[2] + d[3]) / 10000.0;
  $display("hosts 2-3: %0.4f lines a cycle alone, %0.4f with the hot line scrubbed", base, hot);
  perf("scrub_hammer_others_throughput_ratio", hot / base, 0.97, hot / base >= 0.97);

  // all four hosts on the line fill the park buffer; the write-back needs none of it
  for (int h = 2; h < HOSTS; h++) begin
    env.gen[h].clear();
    env.gen[h].lines.push_back(haddr(h, k));
    traffic(h, 500, 300, 0, 1000);
  end
  on = 1;
  fork
    hammer_hold(4'hF, on);
    begin
      cycles(2000);
      hammer_scrub(pl, 3, wbs);
      on = 0;
    end
  join

  // at each of these write-backs every host had more requests open than its park quota (16, and 8 for
  // host 3), so the quotas of the lane were full
  for (int i = env.scrub_ref.wb_outst.size() - 3; i >= 0 && i < env.scrub_ref.wb_outst.size(); i++) begin
    bit [31:0] o = env.scrub_ref.wb_outst[i];
    pd_log::check(o[7:0] > 16 && o[15:8] > 16 && o[23:16] > 16 && o[31:24] > 8,
                  $sformatf("write-back %0d with %0d, %0d, %0d and %0d requests open at the hosts", i, o[7:0], o[15:8],
                            o[23:16], o[31:24]));
  end
  pd_log::check(env.scrub_ref.wb_outst.size() >= 3, "no write-back of the hot line while all hosts hammered it");
  drain(200000);
  scrub_check("hammered line", 5);
  pd_log::check(env.scrub_ref.obs_wb[pl] == wbs, $sformatf("%0d write-backs of the hot line, expected %0d",
                                                           env.scrub_ref.obs_wb[pl], wbs));
  logs_expect(5 * (wbs < ERRLOG_DEPTH ? wbs : ERRLOG_DEPTH), "corrected hot line");
  irq_check("hammered line");
  sf_quiet_check();
endtask

// the scrub rate while the hosts flood, against one read every INTERVAL cycles
task t_scrub_share();
  bit [31:0] p;
  longint n0;
  real ratio;
  int n;
  start();
  std_setup(8);
  bg_room(3);
  p = {pool_of(1, 0), 21'h0};
  for (int i = 0; i < 6; i++) mark_corr(p + (100 + 100 * i));
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(2000);
  scrub_start(p, 32);
  cycles(3000);
  n0 = env.scrub_ref.n_ar;
  cycles(20000);
  ratio = real'(env.scrub_ref.n_ar - n0) * 32.0 / 20000.0;
  $display("%0d scrub reads in 20,000 cycles at INTERVAL 32", env.scrub_ref.n_ar - n0);
  perf("scrub_share_of_programmed", ratio, 1.0, ratio >= 0.97 && ratio <= 1.03);
  stop_traffic();
  scrub_stop();
  drain();
  scrub_check("hosts flooding", 600);
  cycles(200);
  logs_check(1, n);
  pd_log::check(n == 2 * (ERRLOG_DEPTH < 6 ? ERRLOG_DEPTH : 6),
                $sformatf("%0d log entries of six corrected lines, expected %0d", n, 2 * (ERRLOG_DEPTH < 6 ? ERRLOG_DEPTH : 6)));
endtask

// the host targets with scrub running at its reset INTERVAL over host 1's blocks
task scrub_bg_on(int h = 3, int host_cap = 64);
  bg_room(h, host_cap);
  scrub_start({pool_of(1, 0), 21'h0}, 64);
endtask

task scrub_bg_off(string what);
  longint reads = env.scrub_ref.n_ar;
  stop_traffic();
  scrub_stop();
  drain();
  $display("FIGURE %s_scrub_reads %0d", what, reads);
  scrub_check(what, 10);
endtask

task t_throughput_scrub();
  longint d[5];
  longint tot;
  real tput;
  start();
  std_setup(8);
  scrub_bg_on();
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(3000);
  count_lines(10000, d, tot);
  tput = real'(tot - d[4]) / (2.0 * 10000.0);
  $display("host lines %0d, background lines %0d in 10,000 cycles", tot - d[4], d[4]);
  perf("throughput_2to1_scrub", tput, 0.92, tput >= 0.92);
  scrub_bg_off("throughput");
endtask

task t_share_scrub();
  int weight[4] = '{4, 2, 1, 1};
  int windows = 4;
  void'($value$plusargs("windows=%d", windows));
  start();
  std_setup(8);

  // host 0 gives up 16 of its cap of 128 and 8 of its park quota to the background requester
  wr(R_BG_BASE + O_QOS_CAP, 0);
  set_caps(112, 64, 32, 32);
  scrub_bg_on(0, 128);
  for (int h = 0; h < HOSTS; h++) wr(hreg(h, O_QOS_WEIGHT), weight[h]);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(5000);
  for (int w = 0; w < windows; w++) begin
    longint d[5];
    longint tot;
    real worst = 0.0;
    string shares = "";
    count_lines(20000, d, tot);
    tot -= d[4];
    for (int h = 0; h < HOSTS; h++) begin
      real share = tot == 0 ? 0.0 : real'(d[h]) / real'(tot);
      real target = real'(weight[h]) / 8.0;
      real dev = share / target - 1.0;
      if (dev < 0) dev = -dev;
      if (dev > worst) worst = dev;
      shares = {shares, $sformatf(" %0.4f", share)};
    end
    $display("window %0d shares%s, %0.4f host lines and %0d background lines", w, shares, real'(tot) / 20000.0, d[4]);
    perf($sformatf("share_window%0d_max_rel_dev_scrub", w), worst, 0.03, worst <= 0.03);
  end
  scrub_bg_off("share");
endtask

// reads one at a time on a device idle but for scrub
task idle_reads_scrub(int h, bit [51:0] addrs[$]);
  foreach (addrs[i]) begin
    int n = 0;
    void'(req(h, OP_RD, addrs[i]));
    while ((env.host[h].outst.num() != 0 || env.host[h].q.size() != 0 || env.host[h].pending != null) && n < 2000) begin
      cycles(1);
      n++;
    end
    cycles(int'(rng.below(8)));
  end
endtask

task t_latency_scrub();
  int worst;
  bit [51:0] addrs[$];
  bit [10:0] pb;
  start();
  std_setup(4);
  share_block(2, 0, 4'h5, 0, pb);
  scrub_bg_on();
  env.check_load_idle = 1;
  for (int i = 0; i < 200; i++) addrs.push_back(env.gen[0].pick_addr());
  env.rec_dev_lat = 1;
  idle_reads_scrub(0, addrs);
  env.rec_dev_lat = 0;
  worst = percentile(env.dev_lat, 100);
  $display("device-added read latency with scrub: min %0d mean %0.2f max %0d over %0d reads", percentile(env.dev_lat, 1),
           mean(env.dev_lat), worst, env.dev_lat.size());
  pd_log::check(env.dev_lat.size() == 200, "latency samples missing");
  perf("idle_read_latency_max_scrub", real'(worst), 24.0, worst <= 24);

  addrs.delete();
  for (int i = 0; i < 100; i++) addrs.push_back(haddr(0, key_of_pool_line({pb, 21'(rng.below(1 << 21))})));
  for (int i = 0; i < 100; i++) addrs.push_back(addrs[i]);
  env.dev_lat.delete();
  env.rec_dev_lat = 1;
  idle_reads_scrub(0, addrs);
  env.rec_dev_lat = 0;
  worst = percentile(env.dev_lat, 100);
  $display("device-added read latency of a shared block with scrub: min %0d mean %0.2f max %0d over %0d reads",
           percentile(env.dev_lat, 1), mean(env.dev_lat), worst, env.dev_lat.size());
  pd_log::check(env.dev_lat.size() == 200, "shared latency samples missing");
  perf("idle_shared_read_latency_max_scrub", real'(worst), 24.0, worst <= 24);
  scrub_bg_off("latency");
endtask

task t_p99_scrub();
  int alone, loaded;
  real ratio;
  start();
  std_setup(8);
  scrub_bg_on();
  light_reads(500, alone);
  for (int h = 1; h < HOSTS; h++) flood(h);
  cycles(3000);
  light_reads(500, loaded);
  ratio = real'(loaded) / real'(alone);
  $display("light host p99 read latency with scrub alone %0d, with three hosts flooding %0d", alone, loaded);
  perf("p99_latency_ratio_scrub", ratio, 1.5, ratio <= 1.5);
  scrub_bg_off("p99");
endtask

// poison on a shared block reaches its owner and sharers with their own addresses, never another host
task t_err_route();
  pd_dec_t two_way = '0;
  bit [10:0] pb, pb2;
  bit [31:0] p;
  start();

  // host 0 maps the shared block through a 2-way decoder at 1 KB, position 1
  two_way.en = 1;
  two_way.base = 24'h200;
  two_way.size = 2;
  two_way.ways = 3'd1;
  two_way.gran = 3'd2;
  two_way.pos = 1;
  two_way.dbase = 10'd32;
  set_dec(0, 1, two_way);
  std_setup(2);
  bg_room(3);
  irq_setup();

  // owner 1, sharer 0 at host block 64, sharer 3 at a block near the top of its table (2000 at release
  // size), which no decoder of host 3 covers
  pb = alloc_pool();
  map_cmd(map_word(1, sh_hblk(1, 0), pb));
  commit();
  map_cmd(map_word(0, 11'd64, pb, MAP_ADD_SHARER));
  map_cmd(map_word(3, 11'(POOL_BLOCKS - 48), pb, MAP_ADD_SHARER));
  commit();
  clear_omh(pb);

  p = {pb, 21'(rng.below(1 << 20)) & ~21'h7};
  for (int i = 0; i < 4; i++) begin
    bit [31:0] pl = p + 4 * i + i / 2;
    mark_poison(pl);
    read_line_of(i % 2, pl);
    cycles(40);
  end
  pd_log::check(env.n_poison_done == 4, $sformatf("%0d poisoned completions, expected 4", env.n_poison_done));
  logs_expect(16, "poison on a shared block");
  irq_check("poison on a shared block");

  // a private block of host 2 reports to host 2 alone
  pb2 = pool_of(2, 1);
  mark_poison({pb2, 21'h777});
  read_line_of(2, {pb2, 21'h777});
  logs_expect(2, "poison on a private block");
  irq_check("poison on a private block");

  // scrub of the shared block: corrected and poisoned lines reach the same three hosts
  mark_corr(p + 40);
  mark_poison(p + 43);
  scrub_start(p + 38, 64);
  wait_scrub_reads(env.scrub_ref.n_ar + 8, 3000);
  scrub_stop();
  scrub_check("shared block", 8);
  logs_expect(8, "scrub of a shared block");
  irq_check("scrub of a shared block");
endtask

// write errors of each source: a host write, a scrub write-back and a sanitize zero write
task t_err_write();
  bit [10:0] pbs, pbd;
  bit [31:0] p1, p2, p3;
  bit [31:0] d;
  pd_txn t;
  longint k0;
  int k = 0;
  keep_clean = 0;
  start();
  pbd = alloc_pool();
  backdoor_free(~(2048'(1) << pbd));
  std_setup(2);
  bg_room(3);
  irq_setup();
  share_block(2, 0, 4'h5, 0, pbs);

  // host 1 writes its own block, host 0 writes a block that host 2 owns
  p1 = {pool_of(1, 0), 21'h1234};
  mark_fail(p1);
  t = req(1, OP_WR, haddr(1, key_of_pool_line(p1)), rng.line());
  wait_done(t);
  p2 = {pbs, 21'h4321};
  mark_fail(p2);
  t = req(0, OP_PWR, haddr(0, key_of_pool_line(p2)), rng.line(), 64'hFF00);
  wait_done(t);
  pd_log::check(chan_of(p1) != chan_of(p2), "host write errors not on both channels");
  logs_expect(5, "host write errors");
  irq_check("host write errors");

  // a corrected line whose write-back fails: the line keeps its data
  p3 = {pool_of(3, 1), 21'h2000};
  mark_corr(p3 + 2);
  mark_fail(p3 + 2);
  scrub_start(p3, 64);
  wait_line_wb(p3 + 2, 1, 3000);
  scrub_stop();
  pd_log::check(env.mem[chan_of(p3 + 2)].n_bresp_err != 0, "the write-back was not answered with an error");
  pd_log::check(mem_line(p3 + 2) == env.ref_model.read_line(key_of_pool_line(p3 + 2)), "failed write-back changed the line");
  scrub_check("failed write-back", 3);
  logs_expect(4, "failed write-back");
  irq_check("failed write-back");

  // the first zero write on each channel fails; the block is sanitizing, so only the fabric manager hears
  for (int c = 0; c < CHANS; c++) env.mem[c].fail_san = 1;
  k0 = env.err_ref.by_kind[EK_WRITE_ERR];
  map_cmd(map_word(0, next_hblk(0), pbd));
  commit(0);
  while (env.err_ref.by_kind[EK_WRITE_ERR] < k0 + 2 && k < 20000) begin
    cycles(10);
    k += 10;
  end
  pd_log::check(env.err_ref.by_kind[EK_WRITE_ERR] == k0 + 2, "failed zero writes not answered");
  logs_expect(2, "failed zero writes");
  irq_check("failed zero writes");
  rd(R_SAN_ERR, d);
  pd_log::check(d[15:0] == 2 && d[26:16] == pbd, $sformatf("SAN_ERR %h, expected two errors in block %0d", d, pbd));

  // rst_n stops the sanitize and a scrub with reads at memory, empties the logs and resets the scrub
  // registers; a scrub read after it matches nothing and fails
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 400;
  scrub_start({pool_of(1, 0), 21'h40}, 0);
  wait_scrub_reads(env.scrub_ref.n_ar + 8, 2000);
  global_reset(12);
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 120;
  wait_init(0);
  for (int g = 0; g <= LOG_FM; g++) rd_check(log_base(g), 0);
  rd_check(R_SCRUB_CTRL, 32'h0040_0000);
  rd_check(R_SCRUB_POS, 0);
  rd_check(R_SCRUB_STATUS, 0);
  rd_check(R_SCRUB_READS, 0);
  cycles(2000);
endtask

// more reports than a log holds: the first ones stay, OVERFLOW counts the rest, POP and CLEAR_OVF
task t_err_overflow();
  bit [31:0] p;
  bit [31:0] d;
  pd_err_rec r;
  pd_txn ts[$];
  int n;
  start();
  std_setup(2);
  irq_setup();
  p = {pool_of(0, 0), 21'h8000};

  // twelve poisoned reads on channel 0, one at a time
  for (int i = 0; i < 14; i++) mark_poison(p + 8 * i);
  for (int i = 0; i < 12; i++) read_line_of(0, p + 8 * i);
  cycles(200);
  log_head(0, r, d);
  pd_log::check(d[15:12] == ERRLOG_DEPTH && d[31:16] == 12 - ERRLOG_DEPTH,
                $sformatf("host 0 log head %h, expected COUNT %0d OVERFLOW %0d", d, ERRLOG_DEPTH, 12 - ERRLOG_DEPTH));
  irq_check("twelve poisoned reads");

  // one POP, then CLEAR_OVF; the fabric manager's log takes both in one write
  wr(log_base(0) + 16'hC, 32'h1);
  void'(env.err_ref.held[0].pop_front());
  wr(log_base(0) + 16'hC, 32'h2);
  env.err_ref.overflow[0] = 0;
  wr(log_base(LOG_FM) + 16'hC, 32'h3);
  void'(env.err_ref.held[LOG_FM].pop_front());
  env.err_ref.overflow[LOG_FM] = 0;
  for (int g = 0; g <= LOG_FM; g += LOG_FM) begin
    log_head(g, r, d);
    pd_log::check(d[15:12] == ERRLOG_DEPTH - 1 && d[31:16] == 0,
                  $sformatf("log %0d head %h, expected COUNT %0d OVERFLOW 0", g, d, ERRLOG_DEPTH - 1));
    pd_log::check(r.same(env.err_ref.held[g][0]), $sformatf("log %0d head %s after a pop, expected %s", g, r.show(),
                                                            env.err_ref.held[g][0].show()));
  end

  // two more: one fills the freed entry, one overflows
  read_line_of(0, p + 8 * 12);
  read_line_of(0, p + 8 * 13);
  logs_expect(2 * ERRLOG_DEPTH, "after POP and CLEAR_OVF");
  irq_check("two more poisoned reads");

  // POP of an empty log, and the register refusals of the log
  wr(log_base(0) + 16'hC, 32'h1);
  rd_check(log_base(0), 32'h0001_0000);
  rd(log_base(0) + 16'hC, d, 1);
  wr(log_base(1), 32'h0, -1);
  wr(log_base(LOG_FM) + 16'h4, 32'h0, -1);
  rd(16'h0390, d, 1);
  rd(16'h03F0, d, 1);

  // a burst on both channels may lose events at capture, which the fabric manager's overflow counts
  wr(log_base(0) + 16'hC, 32'h2);
  wr(log_base(LOG_FM) + 16'hC, 32'h2);
  for (int g = 0; g <= LOG_FM; g++) env.err_ref.sync(g);
  for (int i = 0; i < 40; i++) begin
    bit [31:0] pl = {pool_of(0, 1), 21'(i)};
    mark_poison(pl);
    ts.push_back(req(0, OP_RD, haddr(0, key_of_pool_line(pl))));
  end
  wait_all(ts);
  cycles(300);
  logs_check(0, n);
  pd_log::check(n == 2 * ERRLOG_DEPTH, $sformatf("%0d entries after the burst, expected %0d", n, 2 * ERRLOG_DEPTH));
  irq_check("burst of poisoned reads");
endtask

// a snoop time-out is reported to the fabric manager alone, with the host in INFO
task t_err_timeout();
  int n;
  start();
  sf_setup(2);
  irq_setup();
  sf_tick(64);
  for (int round = 0; round < 3; round++) begin
    bit [34:0] k = shared_line(round % 2);
    pd_txn w;
    wait_all('{rd_line(1, k), rd_line(2, k)});
    env.host[1].silent = 1;
    w = wr_line(3, k, round[0]);
    wait_done(w, 5000);
    sf_to_cnt(1, n);
    pd_log::check(n == round + 1, $sformatf("SF_TO_CNT[1] is %0d, expected %0d", n, round + 1));
    env.err_ref.timeout_event(4'b0010);
    env.host[1].reset_req = 1;
    cycles(20);
    env.host[1].release_req = 1;
    env.host[1].silent = 0;
    wait_port_up(1);
  end
  logs_expect(3, "snoop time-outs");
  irq_check("snoop time-outs");
endtask

// the environment and models alone: each fault of scrub or of a log must be reported
task t_bg_selfcheck();
  bit [10:0] pb, pfree;
  bit [31:0] pl;
  bit [51:0] a;
  bit hit;
  int c;
  bit [39:0] axi;
  longint reads, wbs;
  pd_err_rec r;
  pd_dec_t two_way = '0;
  string e;
  start();
  std_setup(1);
  pb = pool_of(1, 0);
  pfree = alloc_pool();

  // host addresses of the routing model, worked by hand: host 1 maps its first block at DPA 4 GB
  // through a 1-way decoder at 16 GB, and host 0 a block at DPA 8 GB through a 2-way decoder at 1 KB
  // granularity, position 1, at 128 GB
  a = env.ref_model.host_addr_of_line(1, {pb, 21'h5}, hit);
  pd_log::check(hit && a == 52'h4_0000_0140, $sformatf("host 1 address of line 5 is %h, expected 4_0000_0140", a));
  two_way.en = 1;
  two_way.base = 24'h200;
  two_way.size = 2;
  two_way.ways = 3'd1;
  two_way.gran = 3'd2;
  two_way.pos = 1;
  two_way.dbase = 10'd32;
  env.ref_model.active[0][1] = two_way;
  env.ref_model.rev_hblk[pfree][0] = 11'd64;
  a = env.ref_model.host_addr_of_line(0, {pfree, 21'h11}, hit);
  pd_log::check(hit && a == 52'h20_0000_0C40, $sformatf("host 0 address of line 0x11 is %h, expected 20_0000_0C40", a));
  env.ref_model.rev_hblk[pfree][0] = 11'd2000;
  void'(env.ref_model.host_addr_of_line(0, {pfree, 21'h11}, hit));
  pd_log::check(!hit, "a host block outside every decoder translated");
  env.ref_model.active[0][1] = '0;
  env.ref_model.rev_hblk[pfree][0] = 0;

  // routing: an owned block reaches its owner and the fabric manager, a free block the manager alone
  env.err_ref.line_event(EK_READ_POISON, 1, 0, {pb, 21'h5});
  env.err_ref.line_event(EK_SCRUB_UNCORR, 4, 1, {pfree, 21'h9});
  pd_log::check(env.err_ref.held[1].size() == 1 && env.err_ref.held[LOG_FM].size() == 2 &&
                env.err_ref.held[0].size() == 0 && env.err_ref.held[1][0].addr == 52'h4_0000_0140 &&
                env.err_ref.held[LOG_FM][1].addr == {14'h0, pfree, 21'h9, 6'h0},
                "error routing model");
  pd_log::expecting = 1;
  pd_log::caught = 0;

  // log heads out of order within one source, and a head the model never reported
  r = new();
  r.kind = EK_SCRUB_UNCORR;
  r.info = 4;
  r.avalid = 1;
  r.addr = {14'h0, pfree, 21'h9, 6'h0};
  e = env.err_ref.take(LOG_FM, r);
  pd_log::check(e == "", e);
  env.err_ref.line_event(EK_READ_POISON, 1, 0, {pb, 21'h6});
  r.kind = EK_READ_POISON;
  r.info = 1;
  r.addr = {14'h0, pb, 21'h6, 6'h0};
  e = env.err_ref.take(LOG_FM, r);
  if (e != "") pd_log::err(e);
  pd_log::check_caught(1, "a log entry ahead of an older one of its source");
  r.addr = {14'h0, pb, 21'h7, 6'h0};
  e = env.err_ref.take(LOG_FM, r);
  if (e != "") pd_log::err(e);
  pd_log::check_caught(1, "a log entry the model never reported");
  for (int g = 0; g <= LOG_FM; g++) env.err_ref.sync(g);

  // scrub reads outside a scrubbed block and behind the start, then a line the run did not read
  pl = {pb, 21'h100};
  pool_split({pfree, 21'h3}, c, axi);
  env.scrub_ref.run_start(pl, 64);
  void'(env.on_ar(c, 8'h0, axi, env.now));
  pd_log::check_caught(1, "a scrub read of a free block");
  pool_split(pl - 1, c, axi);
  void'(env.on_ar(c, 8'h0, axi, env.now));
  pd_log::check_caught(1, "a scrub read behind the start");
  void'(env.scrub_ref.run_end(pl + 2));
  void'(scrub_compare("self-check", reads, wbs));
  pd_log::check_caught(2, "lines the run did not read");

  // write-backs: wrong data for a corrected read, and a line whose reads are not corrected
  pool_split(pl, c, axi);
  mark_corr(pl);
  env.scrub_ref.wb_wait[pl] = 1;
  void'(env.on_w(c, 8'h0, axi, ~env.mem[c].peek(axi), '1, env.now));
  pd_log::check_caught(1, "a write-back with other data than the line");
  pool_split(pl + 1, c, axi);
  void'(env.on_w(c, 8'h0, axi, env.mem[c].peek(axi), '1, env.now));
  pd_log::check_caught(1, "a write-back of a line read clean");
  pd_log::expecting = 0;
  env.scrub_ref.reset();
  drain();
endtask

// reset values of the QoS registers from QOS_WEIGHT to QOS_PARK, of the hosts and of the background
// requester, and the bound on a sanitize, release or dirty add with every one of them at reset
localparam bit [31:0] QOS_RESET_HOST[9] = '{32'h1, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0030_0030, 32'h000E_000E};
localparam bit [31:0] QOS_RESET_BG[9] = '{32'h1, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0040_0040,
                                          32'h0008_0008};
localparam longint BG_RESET_BOUND = 11_000_000;

task qos_reset_check();
  bit [15:0] regs[9] = '{O_QOS_WEIGHT, O_QOS_PEAK_INT, O_QOS_PEAK_TOL, O_QOS_SUST_INT, O_QOS_SUST_TOL,
                         O_QOS_GUAR_INT, O_QOS_GUAR_LIM, O_QOS_CAP, O_QOS_PARK};
  for (int i = 0; i < 9; i++) begin
    for (int h = 0; h < HOSTS; h++) rd_check(hreg(h, regs[i]), QOS_RESET_HOST[i]);
    rd_check(R_BG_BASE + regs[i], QOS_RESET_BG[i]);
  end
  for (int h = 0; h < HOSTS; h++) rd_check(hreg(h, O_QOS_LOAD_THR), QOS_LOAD_THR_RESET);
endtask

// the reset weights give a zero write every 5 cycles over both channels, and the bound leaves the
// rest of its 11,000,000 cycles for the drain, the sweep and the last answers, so a sanitize may
// never be further behind than that
localparam longint BG_RESET_CYCLES_PER_WRITE = 5;
function longint san_due(longint elapsed);
  longint spare = BG_RESET_BOUND - BG_RESET_CYCLES_PER_WRITE * longint'(BLOCK_LINES);
  return elapsed <= spare ? 0 : (elapsed - spare) / BG_RESET_CYCLES_PER_WRITE;
endfunction

// a sanitize of pb started at cycle t0 is watched until RCFG_BUSY falls: the hosts flood for the first
// flood_cycles (all of it with +flood_to_end) and then send 2% of cycles, and at every look the zero
// writes acknowledged must keep up with the bound
task san_watch(bit [10:0] pb, longint t0, string what, output longint done_at, input int irq_bit = -1);
  int flood_cycles = 200000;
  bit thinned = 0;
  bit [31:0] d;
  bit [31:0] irq;
  done_at = -1;
  void'($value$plusargs("flood_cycles=%d", flood_cycles));
  if ($test$plusargs("flood_to_end")) flood_cycles = 1 << 30;
  forever begin
    longint acked;
    for (int i = 0; i < 100 && done_at < 0; i++) begin
      cycles(100);
      if (env.ref_model.pass_acked.exists(pb) && env.ref_model.pass_acked[pb] == BLOCK_LINES)
        done_at = env.ref_model.san_ack_cycle;
    end
    if (done_at < 0) begin
      acked = env.ref_model.pass_acked.exists(pb) ? longint'(env.ref_model.pass_acked[pb]) : 0;
      san_progress();
      if (acked < san_due(env.now - t0)) begin
        pd_log::err($sformatf("%s: %0d zero writes acknowledged %0d cycles after the commit, %0d are due", what, acked,
                              env.now - t0, san_due(env.now - t0)));
        finish_test();
      end
      pd_log::ok();
    end
    if (!thinned && env.now - t0 >= flood_cycles) begin
      thinned = 1;
      $display("[%0d] %s: %0d zero writes under the flood", env.now, what, env.n_san_w);
      thin_traffic();
    end
    if (irq_bit >= 0) rd(R_FM_IRQ_STATUS, irq);
    rd(R_STATUS, d);
    if (irq_bit >= 0)
      pd_log::check(!irq[irq_bit] || !d[ST_RCFG_BUSY], $sformatf("%s: interrupt bit %0d set while RCFG_BUSY is", what,
                                                                 irq_bit));
    if (!d[ST_RCFG_BUSY] || env.hung || env.now - t0 > BG_RESET_BOUND + 100000) break;
  end
  pd_log::check(done_at >= 0, $sformatf("%s: the sanitize did not end", what));
  wait_rcfg_done();
endtask

// the event ends the work: it must come after the last zero write's answer and within the bound
task bound_check(string what, longint t0, longint done_at, longint irq_at);
  longint took = irq_at - t0;
  $display("%s: last zero write answered after %0d cycles, interrupt after %0d, bound %0d", what, done_at - t0, took,
           BG_RESET_BOUND);
  pd_log::check(irq_at >= done_at && done_at >= 0,
                $sformatf("%s: interrupt in cycle %0d, last zero write answered in cycle %0d", what, irq_at, done_at));
  perf($sformatf("%s_at_reset_qos_cycles_over_bound", what), real'(took) / real'(BG_RESET_BOUND), 1.0,
       irq_at >= 0 && took <= BG_RESET_BOUND);
endtask

// cycle of the next rise of irq_fm
longint irq_fm_rose;

task watch_irq_fm();
  irq_fm_rose = -1;
  fork
    begin
      @(posedge vif.irq_fm);
      irq_fm_rose = env.now;
    end
  join_none
endtask

// with every QoS register at its reset value, a release under a four-host flood frees its block
// within the bound, raising RELEASE_DONE and not DIRTY_ADD_DONE, and the next owner reads zeros
task t_bg_reset_release();
  bit [10:0] pb;
  bit [51:0] a[$];
  bit [51:0] b[$];
  bit [31:0] d;
  longint t0;
  longint done_at;
  start();
  std_setup(4);
  qos_reset_check();
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE | 32'h1 << FM_DIRTY_ADD_DONE);
  pb = pool_of(1, 0);
  fill_block(1, pb, 16, a);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(3000);
  watch_irq_fm();
  t0 = env.now;
  release_block(pb, 0);
  san_watch(pb, t0, "release", done_at);
  bound_check("release", t0, done_at, irq_fm_rose);
  rb_done(FM_RELEASE_DONE, "release at reset QoS");
  rd(R_FM_IRQ_STATUS, d);
  pd_log::check(d[FM_RELEASE_DONE] && !d[FM_DIRTY_ADD_DONE],
                $sformatf("FM_IRQ_STATUS %h after a release, expected RELEASE_DONE alone", d));
  check_irq(FM_RELEASE_DONE);
  check_tables(pb);

  // the next owner reads zeros where host 1 wrote
  map_cmd(map_word(2, next_hblk(2), pb));
  commit();
  std_traffic(2);
  foreach (a[i]) begin
    bit [37:0] x;
    void'(env.ref_model.decode(1, a[i], x));
    b.push_back(block_addr(2, pb, int'(x[26:6])));
  end
  read_zeros(2, pb, b);
endtask

// with every QoS register at its reset value, a dirty block added under a four-host flood is
// sanitized within the bound, and DIRTY_ADD_DONE rises once its forward entry is valid and at no
// other time: not for an add of a free block, not while RCFG_BUSY is set
task t_bg_reset_dirty_add();
  bit [10:0] pb;
  bit [10:0] clean;
  bit [31:0] d;
  longint t0;
  longint done_at;
  keep_clean = 0;
  start();
  pb = alloc_pool();
  backdoor_free(~(2048'(1) << pb));
  std_setup(4);
  qos_reset_check();
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_DIRTY_ADD_DONE);

  // an add of a free block raises nothing
  clean = alloc_pool();
  map_cmd(map_word(2, next_hblk(2), clean));
  commit();
  cycles(20);
  rd_check(R_FM_IRQ_STATUS, 0, 32'h1 << FM_DIRTY_ADD_DONE);
  pd_log::check(!vif.irq_fm, "irq_fm high after an add of a free block");

  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(3000);
  watch_irq_fm();
  t0 = env.now;
  map_cmd(map_word(0, next_hblk(0), pb));
  commit(0);
  check_rev_state(pb, BLK_SANITIZING);
  san_watch(pb, t0, "dirty_add", done_at, FM_DIRTY_ADD_DONE);
  bound_check("dirty_add", t0, done_at, irq_fm_rose);
  rb_done(FM_DIRTY_ADD_DONE, "dirty add at reset QoS");

  // the bit is W1C: a write of the other bits leaves it, a write of 1 clears it and irq_fm falls
  rd(R_FM_IRQ_STATUS, d);
  pd_log::check(d[FM_DIRTY_ADD_DONE] && vif.irq_fm,
                $sformatf("FM_IRQ_STATUS %h and irq_fm %0d after the dirty add", d, vif.irq_fm));
  wr(R_FM_IRQ_STATUS, ~(32'h1 << FM_DIRTY_ADD_DONE));
  rd_check(R_FM_IRQ_STATUS, 32'h1 << FM_DIRTY_ADD_DONE, 32'h1 << FM_DIRTY_ADD_DONE);
  check_irq(FM_DIRTY_ADD_DONE);
  cycles(4);
  pd_log::check(!vif.irq_fm, "irq_fm high after DIRTY_ADD_DONE was cleared");
  check_tables(pb);
  std_traffic(0);
  begin
    bit [51:0] none[$];
    read_zeros(0, pb, none);
  end
endtask
