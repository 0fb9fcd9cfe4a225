pd_tel_model tel;
longint tel_cum[HOSTS][TC_N];
longint tel_base_sum[HOSTS];
longint tel_base_lines[HOSTS];
longint tel_last_snap = -1;
int tel_queries;
int tel_exact_queries;
int tel_query_wait_max;
int tel_est_waits_max;
longint tel_est_took[$];

// a request waits in the ingress queue at most this long under the heaviest traffic of these tests
localparam int TEL_QUEUE_WAIT = 2000;

// A CM_EST read has seven wait states. One that completes in cycle D took cycle
// D - 5 and reflects every request on AXI by cycle D - 7. A clear or halving that
// starts at the end of cycle S walks 128 cycles and one more for each CM_EST read
// that takes a cycle in the walk, and CM_BUSY reads 0 four cycles after the walk.
localparam int TEL_EST_WAITS = 7;
localparam int TEL_EST_TAKES = 5;
localparam int TEL_EST_SEEN = 7;
localparam int TEL_WALK = 128;
localparam int TEL_BUSY_TAIL = 4;
localparam int TEL_WALK_MAX = 148;

// zero-mask writes may or may not reach AXI, so they are left out
task tel_start(bit with_tel = 1, bit first_access = 0);
  tel = new(vif, env);
  fork
    tel.run();
  join_none
  for (int h = 0; h < HOSTS; h++) env.gen[h].no_zero_mask = 1;
  if (first_access) begin
    cycles(10);
    env.rst_release_req = 1;
    cycles(2);
    tel_after_reset();
    wait_init();
  end else start();
  if (with_tel) rd_check(R_TEL_STATUS, 32'h0, 32'h1);
endtask

// rst_n clears the sketches at once, so CM_BUSY reads 0 at the first access, a query
// reads zero and a halving is accepted
task tel_after_reset();
  int unsigned e;
  int n;
  rd_check(R_CM_QUERY, 32'h0);
  rd_check(R_TEL_STATUS, 32'h0);
  tel_query(1, 25'(rng.next()), e);
  pd_log::check(e == 0, $sformatf("a query right after rst_n returned %0d", e));
  tel_cmd(3'b100);
  tel_wait_idle(n);
  $display("first APB access %0d cycles after rst_n, halving then done in %0d cycles",
           tel.cmd_cycle[0] - env.rst_release_cycle, n);
endtask

function bit [15:0] tel_host_reg(int h, int i);
  return R_TEL_HOST + 16'(h) * 16'h40 + 16'(4 * i);
endfunction

function bit [24:0] tel_page_of(bit [34:0] key);
  return key[30:6];
endfunction

function bit [34:0] tel_key(int c, bit [24:0] page, int line);
  return {1'(c), 3'b0, page, 6'(line)};
endfunction

// channel and page of an address of host h
function void tel_route(int h, bit [51:0] a, output int c, output bit [24:0] page);
  bit [39:0] axi;
  bit [10:0] pb;
  void'(env.ref_model.route(h, a, c, axi, pb));
  page = axi[36:12];
endfunction

// a refused access in the telemetry region leaves LAST_ERR alone
task tel_refused(bit [15:0] a, bit write, bit [31:0] v = 32'hFFFF_FFFF);
  bit e;
  bit [31:0] d, status0, status1;
  rd(R_RCFG_STATUS, status0);
  if (write) env.apb.write(a, v, e);
  else env.apb.read(a, d, e);
  pd_log::check(e, $sformatf("telemetry %s at %h completes without PSLVERR", write ? "write" : "read", a));
  rd(R_RCFG_STATUS, status1);
  pd_log::check(status1[11:8] == status0[11:8], $sformatf("a refusal at %h changed RCFG_STATUS.LAST_ERR", a));
endtask

task tel_query(int c, bit [24:0] page, output int unsigned est);
  bit [31:0] d;
  longint t0;
  wr(R_CM_QUERY, {3'b0, 1'(c), 3'b0, page});
  t0 = env.now;
  rd(R_CM_EST, d);
  if (int'(env.now - t0) > tel_query_wait_max) tel_query_wait_max = int'(env.now - t0);
  if (env.apb.waits > tel_est_waits_max) tel_est_waits_max = env.apb.waits;
  pd_log::check(
      env.apb.waits == TEL_EST_WAITS, $sformatf(
      "CM_EST read of channel %0d page %h had %0d wait states, expected %0d", c, page, env.apb.waits, TEL_EST_WAITS));
  tel_est_took.push_back(env.now - 1 - TEL_EST_TAKES);
  pd_log::check(d[31:16] == 0, $sformatf("CM_EST reads %h, bits [31:16] set", d));
  est = d[15:0];
  tel_queries++;
endtask

// every AXI request of the drained device has reached the model and no operation window is open
task tel_settle();
  cycles(tel.axi_slack + 8);
  tel.process(env.now);
endtask

// a query at rest: the estimate is exactly the model's wherever the model knows it, and
// never below the page's true count
task tel_check_page(int c, bit [24:0] page);
  int unsigned l, h, e;
  tel.sketch.bounds(c, page, l, h);
  tel_query(c, page, e);
  if (l == h) begin
    tel_exact_queries++;
    pd_log::check(
        e == l, $sformatf(
        "channel %0d page %h: estimate %0d, model %0d (true count %0d)", c, page, e, l, tel.sketch.true_count(c, page)
        ));
  end else
    pd_log::check(e >= l && e <= h, $sformatf(
                  "channel %0d page %h: estimate %0d outside the model's %0d to %0d", c, page, e, l, h));
  if (tel.sketch.counts_valid) begin
    longint t = tel.sketch.true_count(c, page);
    pd_log::check(longint'(e) >= (t > TEL_CMAX ? longint'(TEL_CMAX) : t), $sformatf(
                  "channel %0d page %h: estimate %0d below the true count %0d", c, page, e, t));
  end
endtask

// the pages counted since the last clear (at most limit of them) and a few never counted
task tel_check_all(int limit = 400, int untouched = 24);
  bit [25:0] k;
  bit [25:0] keys[$];
  tel_settle();
  if (tel.sketch.count.first(k)) do keys.push_back(k); while (tel.sketch.count.next(k));
  for (int i = keys.size() - 1; i > 0; i--) begin
    int j = int'(rng.below(i + 1));
    bit [25:0] x = keys[i];
    keys[i] = keys[j];
    keys[j] = x;
  end
  foreach (keys[i]) begin
    if (i >= limit) break;
    tel_check_page(int'(keys[i][25]), keys[i][24:0]);
  end
  for (int i = 0; i < untouched; i++) tel_check_page(i % CHANS, 25'(rng.next()));
  pd_log::check(tel.sketch.rebuild_check() == 0, "telemetry model: counters differ from the true counts rebuilt");
endtask

// estimates read under traffic lie between the model before each query and the model
// a little after it
task tel_query_batch(int n, bit [34:0] keys[$]);
  int cs[$];
  bit [24:0] ps[$];
  int unsigned lows[$];
  int unsigned ests[$];
  for (int i = 0; i < n && keys.size() != 0; i++) begin
    bit [34:0] k = keys[rng.below(keys.size())];
    int unsigned l, h, e;
    tel.process(env.now);
    tel.sketch.bounds(int'(k[34]), tel_page_of(k), l, h);
    tel_query(int'(k[34]), tel_page_of(k), e);
    cs.push_back(int'(k[34]));
    ps.push_back(tel_page_of(k));
    lows.push_back(l);
    ests.push_back(e);
  end
  cycles(tel.axi_slack + 4);
  tel.process(env.now);
  foreach (ps[i]) begin
    int unsigned l, h;
    tel.sketch.bounds(cs[i], ps[i], l, h);
    pd_log::check(
        ests[i] >= lows[i] && ests[i] <= h, $sformatf(
        "channel %0d page %h under traffic: estimate %0d outside %0d to %0d", cs[i], ps[i], ests[i], lows[i], h));
  end
endtask

// lines the hosts send to: their line sets and a few lines of each block
function void tel_traffic_keys(ref bit [34:0] keys[$]);
  keys.delete();
  for (int h = 0; h < HOSTS; h++)
  foreach (env.gen[h].lines[i]) begin
    int c;
    bit [39:0] axi;
    bit [10:0] pb;
    if (env.ref_model.route(h, env.gen[h].lines[i], c, axi, pb) == ST_OK) keys.push_back(pd_ref::key_of(c, axi));
  end
endfunction

// snapshot of every host, checked against the port events it must hold
task tel_snapshot(bit exact_launch, output longint got[HOSTS][TC_N], input bit at_rest = 0, bit [2:0] bits = 3'b001);
  int n0 = tel.snap_cycle.size();
  bit [31:0] v, hi;
  longint d;
  wr(R_TEL_CMD, {29'h0, bits});
  if (tel.snap_cycle.size() != n0 + 1) begin
    pd_log::err("telemetry monitor missed the snapshot write");
    return;
  end
  d = tel.snap_cycle[n0];
  for (int h = 0; h < HOSTS; h++) begin
    for (int i = 0; i < TC_LAT_SUM; i++) begin
      rd(tel_host_reg(h, i), v);
      got[h][i] = v;
    end
    rd(tel_host_reg(h, 8), v);
    rd(tel_host_reg(h, 9), hi);
    pd_log::check(hi[31:16] == 0, $sformatf("LAT_SUM_HI[%0d] reads %h", h, hi));
    got[h][TC_LAT_SUM] = {hi[15:0], v};
    rd(tel_host_reg(h, 10), v);
    pd_log::check(v[31:24] == 0, $sformatf("LAT_MAX[%0d] reads %h", h, v));
    got[h][TC_LAT_MAX] = v[23:0];
  end
  tel_check_snapshot(d, got, exact_launch, at_rest);
endtask

function void tel_check_cnt(int h, int i, longint got, longint lo, longint hi, string what);
  if (got >= lo && got <= hi) pd_log::ok();
  else if (lo == hi) pd_log::err($sformatf("host%0d %s %s: %0d, expected %0d", h, tel_counter_name(i), what, got, lo));
  else pd_log::err($sformatf("host%0d %s %s: %0d, expected %0d to %0d", h, tel_counter_name(i), what, got, lo, hi));
endfunction

// A snapshot written with PREADY in cycle d holds the events up to d - 5: completions at
// the port in those cycles, and requests launched by then, which is exactly two cycles
// after the port when the ingress queue is empty and later when it is not. At rest every
// request has long been launched.
function void tel_check_snapshot(longint d, longint got[HOSTS][TC_N], bit exact_launch, bit at_rest = 0);
  longint dp = tel_last_snap;
  longint at = d - TEL_SNAP_LAG;
  for (int h = 0; h < HOSTS; h++) begin
    longint lines, sum, mx, span;
    for (int i = 0; i <= TC_LINES; i++) tel_cum[h][i] += got[h][i];
    for (int i = TC_ERR; i <= TC_LINES; i++)
      tel_check_cnt(h, i, tel_cum[h][i], tel.total_at(h, i, at), tel.total_at(h, i, at), "since reset");
    for (int i = TC_RD; i <= TC_PWR; i++) begin
      longint up = tel.total_at(h, i, at - TEL_LAUNCH);
      longint low = exact_launch || at_rest ? up : tel.total_at(h, i, at - TEL_LAUNCH - TEL_QUEUE_WAIT);
      tel_check_cnt(h, i, tel_cum[h][i], low, up, "since reset");
    end

    // latency of the completions in this snapshot
    lines = tel.total_at(h, TC_LINES, at) - tel_base_lines[h];
    sum = tel.total_at(h, TC_LAT_SUM, at) - tel_base_sum[h];
    mx = tel.lat_max_in(h, dp < 0 ? 0 : dp - TEL_SNAP_LAG + 1, at);
    if (exact_launch) begin
      tel_check_cnt(h, TC_LAT_SUM, got[h][TC_LAT_SUM], sum, sum, "in the snapshot");
      tel_check_cnt(h, TC_LAT_MAX, got[h][TC_LAT_MAX], mx, mx, "in the snapshot");
    end else begin
      tel_check_cnt(h, TC_LAT_SUM, got[h][TC_LAT_SUM], lines * env.mem[0].latency, sum, "in the snapshot");
      tel_check_cnt(h, TC_LAT_MAX, got[h][TC_LAT_MAX], lines != 0 ? env.mem[0].latency : 0, mx, "in the snapshot");
    end
    tel_base_lines[h] += lines;
    tel_base_sum[h] += sum;

    // held cycles: none while the regulator was off, at most one a cycle
    span = d - (dp < 0 ? 0 : dp) + 8;
    if (tel.peak_on_cycle[h] < (dp < 0 ? 0 : dp - 8))
      tel_check_cnt(h, TC_HELD_PEAK, got[h][TC_HELD_PEAK], 0, 0, "with the peak regulator off");
    else tel_check_cnt(h, TC_HELD_PEAK, got[h][TC_HELD_PEAK], 0, span, "in the snapshot");
    if (tel.sust_on_cycle[h] < (dp < 0 ? 0 : dp - 8))
      tel_check_cnt(h, TC_HELD_SUST, got[h][TC_HELD_SUST], 0, 0, "with the sustained regulator off");
    else tel_check_cnt(h, TC_HELD_SUST, got[h][TC_HELD_SUST], 0, span, "in the snapshot");
  end
  tel_last_snap = d;
endfunction

task tel_read_hot(int c, output bit valid[TEL_HOT], output bit [24:0] page[TEL_HOT], output int unsigned est[TEL_HOT]);
  bit [31:0] d;
  for (int i = 0; i < TEL_HOT; i++) begin
    rd(R_HOT_PAGE + 16'(32 * c + 8 * i), d);
    pd_log::check(d[30:25] == 0, $sformatf("HOT_PAGE[%0d][%0d] reads %h", c, i, d));
    valid[i] = d[31];
    page[i]  = d[24:0];
    pd_log::check(valid[i] || page[i] == 0, $sformatf("HOT_PAGE[%0d][%0d] reads %h, not zero while not valid", c, i, d
                  ));
    rd(R_HOT_PAGE + 16'(32 * c + 8 * i + 4), d);
    pd_log::check(d[31:16] == 0 && (valid[i] || d == 0), $sformatf("HOT_EST[%0d][%0d] reads %h", c, i, d));
    est[i] = d[15:0];
  end
endtask

// the lists at rest: entry by entry where the model knows them, otherwise what any order
// of the counted requests must leave
task tel_check_hot();
  bit valid[TEL_HOT];
  bit [24:0] page[TEL_HOT];
  int unsigned est[TEL_HOT];
  tel_settle();
  for (int c = 0; c < CHANS; c++) begin
    tel_read_hot(c, valid, page, est);
    if (tel.hot_known[c]) begin
      for (int i = 0; i < TEL_HOT; i++)
      pd_log::check(
          valid[i] == tel.hot[c].valid[i] && (!valid[i] || (page[i] == tel.hot[c].page[i] &&
                                                                         est[i] == tel.hot[c].est[i])),
          $sformatf(
          "channel %0d hot entry %0d: valid %0d page %h estimate %0d, expected %0d %h %0d",
          c,
          i,
          valid[i],
          page[i],
          est[i],
          tel.hot[c].valid[i],
          tel.hot[c].page[i],
          tel.hot[c].est[i]
          ));
    end else begin
      int unsigned l, h, n_hot = 0;
      bit [25:0] k;
      for (int i = 0; i < TEL_HOT; i++) begin
        if (!valid[i]) continue;
        for (int j = 0; j < i; j++)
          pd_log::check(!valid[j] || page[j] != page[i],
                        $sformatf("channel %0d hot list holds page %h twice", c, page[i]));
        tel.sketch.bounds(c, page[i], l, h);
        if (tel.sketch.counts_valid)
          pd_log::check(est[i] >= tel.thr && est[i] <= h, $sformatf(
                        "channel %0d hot entry %0d: page %h estimate %0d, threshold %0d, page now %0d to %0d",
                        c,
                        i,
                        page[i],
                        est[i],
                        tel.thr,
                        l,
                        h
                        ));
      end
      if (tel.sketch.counts_valid && tel.thr != 0) begin
        int n_valid = 0;
        if (tel.sketch.count.first(k))
          do if (k[25] == c[0] && tel.sketch.count[k] >= tel.thr) n_hot++; while (tel.sketch.count.next(k));
        for (int i = 0; i < TEL_HOT; i++) n_valid += valid[i];
        pd_log::check(n_valid >= (n_hot < TEL_HOT ? n_hot : TEL_HOT), $sformatf(
                      "channel %0d hot list has %0d entries, %0d pages reached the threshold", c, n_valid, n_hot));
      end
    end
  end
endtask

task tel_cmd(bit [2:0] bits, bit exp_err = 0);
  bit e;
  env.apb.write(R_TEL_CMD, {29'h0, bits}, e);
  pd_log::check(e == exp_err, $sformatf("TEL_CMD write %b: PSLVERR %0d, expected %0d", bits, e, exp_err));
endtask

// start of the last clear or halving written, while the decay timer has been off since
// before it, or -1
function longint tel_op_start();
  for (int i = tel.cmd_cycle.size() - 1; i >= 0; i--)
    if (tel.cmd_bits[i][2:1] != 0) begin
      if (tel.decay_int != 0 || tel.decay_int_cycle >= tel.cmd_cycle[i] - 2) return -1;
      return tel.cmd_cycle[i];
    end
  return -1;
endfunction

// first cycle in which CM_BUSY reads 0 after an operation that starts at the end of cycle s
function longint tel_walk_fall(longint s);
  longint last = s + TEL_WALK;
  int q = 0;
  foreach (tel_est_took[i])
    if (tel_est_took[i] > s && tel_est_took[i] <= last) begin
      q++;
      last++;
    end
  return last + TEL_BUSY_TAIL;
endfunction

// a TEL_STATUS read, checked cycle by cycle against the walk of a known operation
task tel_status(output bit busy);
  bit [31:0] d;
  longint s;
  rd(R_TEL_STATUS, d);
  busy = d[0];
  pd_log::check(d[31:1] == 0, $sformatf("TEL_STATUS reads %h", d));
  s = tel_op_start();
  if (s >= 0) begin
    longint fall = tel_walk_fall(s);
    pd_log::check(busy == (env.now - 1 < fall), $sformatf(
                  "TEL_STATUS read in cycle %0d: CM_BUSY %0d, expected 0 from cycle %0d (operation started at cycle %0d)",
                  env.now - 1,
                  busy,
                  fall,
                  s
                  ));
  end
endtask

// cycles from the last TEL_CMD write until CM_BUSY reads 0
task tel_wait_idle(output int n, input int limit = 40000);
  bit busy;
  longint t0 = env.now;
  do tel_status(busy); while (busy && env.now - t0 < limit);
  pd_log::check(!busy, "TEL_STATUS.CM_BUSY never fell");
  n = tel.cmd_cycle.size() != 0 ? int'(env.now - 1 - tel.cmd_cycle[$]) : 0;
endtask

// pages of the hosts' own blocks, lines spread over a few pages per host
function void tel_page_lines(int h, int pages, int per_page, ref bit [51:0] lines[$], ref bit [34:0] keys[$]);
  lines.delete();
  for (int p = 0; p < pages; p++) begin
    int c;
    bit [24:0] page;
    tel_route(h, env.gen[h].pick_addr(), c, page);
    for (int i = 0; i < per_page; i++) begin
      bit [34:0] k = tel_key(c, page, int'(rng.below(64)));
      lines.push_back(haddr(h, k));
      keys.push_back(k);
    end
  end
endfunction

// registers: reset values, access rules, strobes, and a halving on an idle device
task t_tel_regs();
  bit [15:0] unmapped[7] = '{16'h0418, 16'h04FC, 16'h052C, 16'h053C, 16'h05FC, 16'h0640, 16'h07FC};
  int n;
  tel_start(1, 1);
  std_setup(2);
  rd_check(R_CM_THRESH, 32'h0);
  rd_check(R_CM_DECAY_INT, 32'h0);
  for (int h = 0; h < HOSTS; h++) for (int i = 0; i < 11; i++) rd_check(tel_host_reg(h, i), 32'h0);
  for (int c = 0; c < CHANS; c++)
    for (int i = 0; i < TEL_HOT; i++) begin
      rd_check(R_HOT_PAGE + 16'(32 * c + 8 * i), 32'h0);
      rd_check(R_HOT_PAGE + 16'(32 * c + 8 * i + 4), 32'h0);
    end

  // refusals
  tel_refused(R_TEL_CMD, 0);
  tel_refused(R_TEL_STATUS, 1);
  tel_refused(R_CM_EST, 1);
  tel_refused(tel_host_reg(1, 3), 1);
  tel_refused(R_HOT_PAGE + 16'h24, 1);
  foreach (unmapped[i]) begin
    tel_refused(unmapped[i], 0);
    tel_refused(unmapped[i], 1);
  end
  rd_check(tel_host_reg(1, 3), 32'h0);

  // read-write fields and strobes
  wr(R_CM_THRESH, 32'hFFFF_FFFF);
  rd_check(R_CM_THRESH, 32'h0000_FFFF);
  wr(R_CM_THRESH, 32'h0000_1234, 0, 4'b0001);
  rd_check(R_CM_THRESH, 32'h0000_FF34);
  wr(R_CM_THRESH, 32'h0);
  wr(R_CM_DECAY_INT, 32'hDEAD_BEEF);
  rd_check(R_CM_DECAY_INT, 32'hDEAD_BEEF);
  wr(R_CM_DECAY_INT, 32'h0012_3400, 0, 4'b0100);
  rd_check(R_CM_DECAY_INT, 32'hDE12_BEEF);
  wr(R_CM_DECAY_INT, 32'h0);
  wr(R_CM_QUERY, 32'hFFFF_FFFF);
  rd_check(R_CM_QUERY, 32'h11FF_FFFF);

  // a halving on an idle device, with a query and refused operations while it runs
  tel_cmd(3'b100);
  rd_check(R_TEL_STATUS, 32'h1, 32'h1);
  tel_cmd(3'b011, 1);
  tel_cmd(3'b100, 1);
  begin
    int unsigned e;
    tel_query(0, 25'(rng.next()), e);
  end
  tel_wait_idle(n);
  $display("CM_BUSY fell %0d cycles after an idle halving", n);
  pd_log::check(n <= TEL_WALK_MAX + 8, $sformatf("an idle halving kept CM_BUSY for %0d cycles", n));

  // a command byte without its strobe does nothing
  begin
    bit e;
    env.apb.write(R_TEL_CMD, 32'h7, e, 4'b1110);
    pd_log::check(!e, "TEL_CMD write without PSTRB[0] completes with PSLVERR");
    rd_check(R_TEL_STATUS, 32'h0, 32'h1);
  end

  // short traffic, then every counter at rest
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 30, 500, 200);
  cycles(3000);
  drain();
  tel_check_all();
  begin
    longint got[HOSTS][TC_N];
    tel_snapshot(1, got);
    tel_snapshot(1, got);
    for (int h = 0; h < HOSTS; h++)
    for (int i = 0; i < TC_N; i++)
    pd_log::check(got[h][i] == 0, $sformatf("second snapshot of host%0d %s is %0d", h, tel_counter_name(i), got[h][i]));
  end
endtask

// random traffic of every kind with errors and poison; estimates and counters under
// traffic and at rest
task t_tel_random();
  bit [34:0] keys[$];
  longint got[HOSTS][TC_N];
  tel_start();
  std_setup(4);
  wr(R_CM_THRESH, 32'd24);
  backpressure(0, 40);
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].poison_pm = 20;
    env.mem[c].rd_poison_pm = 10;
    env.mem[c].wr_err_pm = 10;
  end
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 300, 40, 600, 450);
    env.gen[h].rsvd_pm = 5;
    env.host[h].delay_max = 12;
  end
  tel_traffic_keys(keys);
  for (int phase = 0; phase < 6; phase++) begin
    cycles(1500 + int'(rng.below(500)));
    tel_query_batch(12, keys);
    tel_snapshot(0, got);
  end
  drain();
  tel_check_all();
  tel_snapshot(0, got, 1);
  tel_check_hot();
  for (int h = 0; h < HOSTS; h++)
    $display(
        "host%0d reads %0d writes %0d partial %0d errors %0d poisoned %0d lines %0d",
        h,
        tel_cum[h][TC_RD],
        tel_cum[h][TC_WR],
        tel_cum[h][TC_PWR],
        tel_cum[h][TC_ERR],
        tel_cum[h][TC_POISON],
        tel_cum[h][TC_LINES]
    );
  $display("queries %0d (%0d exact), longest CM_EST read %0d cycles, AXI requests %0d %0d", tel_queries,
           tel_exact_queries, tel_query_wait_max, tel.n_axi[0], tel.n_axi[1]);
  pd_log::check(
      tel_cum[0][TC_ERR] + tel_cum[1][TC_ERR] + tel_cum[2][TC_ERR] + tel_cum[3][TC_ERR] != 0 &&
                    tel_cum[0][TC_POISON] + tel_cum[1][TC_POISON] + tel_cum[2][TC_POISON] + tel_cum[3][TC_POISON] != 0,
      "the traffic made no error or poisoned completion");
endtask

// light traffic keeps the ingress queues empty, so every counter of every snapshot taken
// under traffic is exact; two hosts run with a regulator
task t_tel_snapshot();
  longint got[HOSTS][TC_N];
  longint held_peak = 0, held_sust = 0;
  tel_start();
  std_setup(4);
  backpressure(0, 20);
  for (int c = 0; c < CHANS; c++) env.mem[c].poison_pm = 30;
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 40, 500, h < 2 ? 150 : 100);
  wr(hreg(2, O_QOS_PEAK_INT), 32'h0600);
  wr(hreg(3, O_QOS_SUST_INT), 32'h0800);
  for (int phase = 0; phase < 10; phase++) begin
    cycles(400 + int'(rng.below(800)));
    tel_snapshot(1, got);
    held_peak += got[2][TC_HELD_PEAK];
    held_sust += got[3][TC_HELD_SUST];
  end
  $display("peak-held cycles of host 2: %0d, sustained-held cycles of host 3: %0d", held_peak, held_sust);
  pd_log::check(held_peak > 0 && held_sust > 0, "a regulated host shows no held cycles");

  // a heavier phase, where launches wait, then at rest
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 40, 500, 900);
  for (int phase = 0; phase < 4; phase++) begin
    cycles(1000 + int'(rng.below(500)));
    tel_snapshot(0, got);
  end
  drain();
  cycles(20);
  tel_snapshot(0, got, 1);
  tel_check_all();
endtask

// several hosts read one page of a shared block back to back, so every cycle updates the
// same four counters
task t_tel_hammer();
  bit [10:0] pb;
  bit [34:0] k0;
  bit [34:0] keys[$];
  bit [24:0] page, other;
  longint got[HOSTS][TC_N];
  tel_start();
  std_setup(2);
  backpressure(0, 0);

  // a short memory latency lets the 64 lines of the page keep each channel busy every cycle
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 24;
  share_block(0, 0, 4'hF, 0, pb);
  k0   = key_of_pool_line({pb, 21'(rng.below(1 << 21)) & 21'h1F_FF80});
  page = tel_page_of(k0);

  // a second page of the block that shares only its row 0 counter with the first
  for (bit [24:0] x = 1; x < 25'h4000; x++)
    if (pd_tel_sketch::index(
            0, x
        ) == 0 && pd_tel_sketch::index(
            1, x
        ) != 0 && pd_tel_sketch::index(
            2, x
        ) != 0 && pd_tel_sketch::index(
            3, x
        ) != 0) begin
      other = page ^ x;
      break;
    end
  pd_log::check(other != page && other[24:14] == page[24:14],
                "no page of the block shares only row 0 with the hammered page");
  for (int c = 0; c < CHANS; c++)
    for (int i = 0; i < 64; i++) begin
      keys.push_back(tel_key(c, page, i));
      if (i < 16) keys.push_back(tel_key(c, other, i));
    end
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].clear();
    foreach (keys[i]) env.gen[h].lines.push_back(haddr(h, keys[i]));
    env.gen[h].set_pm = 1000;
    traffic(h, 950, 300, 0, 1000, 1000);
  end
  cycles(4000);

  // estimates under a lighter hammer
  for (int h = 0; h < HOSTS; h++) env.gen[h].rate_pm = 200;
  for (int phase = 0; phase < 3; phase++) begin
    cycles(500);
    tel_query_batch(6, keys);
  end
  drain();
  tel_settle();
  for (int c = 0; c < CHANS; c++) begin
    tel_check_page(c, page);
    tel_check_page(c, other);
  end
  tel_check_all(200, 40);
  tel_snapshot(0, got, 1);
  $display("page %h counted %0d and %0d times, longest CM_EST read %0d cycles", page, tel.sketch.true_count(0, page),
           tel.sketch.true_count(1, page), tel_query_wait_max);
  pd_log::check(tel.sketch.true_count(0, page) > 3000, "the hammer reached memory too rarely");
endtask

// one page read past the counter's limit, then halved and counted again
task t_tel_saturate();
  bit [34:0] keys[$];
  bit [51:0] a;
  int c;
  bit [24:0] page;
  int n;
  longint got[HOSTS][TC_N];
  tel_start();
  std_setup(2);
  backpressure(0, 0);
  for (int m = 0; m < CHANS; m++) env.mem[m].latency = 16;
  wr(R_BG_BASE + O_QOS_CAP, 32'h0);
  set_caps(192, 16, 16, 16);
  a = env.gen[0].pick_addr();
  tel_route(0, a, c, page);
  env.gen[0].clear();
  for (int i = 0; i < 64; i++) begin
    keys.push_back(tel_key(c, page, i));
    env.gen[0].lines.push_back(haddr(0, keys[i]));
  end
  env.gen[0].set_pm = 1000;
  traffic(0, 1000, 0, 0, 1000, 1000);
  while (tel.sketch.true_count(c, page) < longint'(TEL_CMAX) + 2000 && env.now < 400000) cycles(1000);
  drain();
  tel_settle();
  tel_check_page(c, page);
  $display("page %h of channel %0d counted %0d times by cycle %0d", page, c, tel.sketch.true_count(c, page), env.now);

  // halving a saturated counter, then counting on from half
  tel_cmd(3'b100);
  tel_wait_idle(n);
  tel_settle();
  tel_check_page(c, page);
  traffic(0, 1000, 0, 0, 1000, 1000);
  cycles(3000);
  drain();
  tel_check_all(100, 40);
  tel_snapshot(0, got, 1);
endtask

// halvings and clears under traffic, a refused command while one runs, quiet ones that
// leave exact values, and halvings started by the decay timer
task t_tel_decay_clear();
  bit [34:0] keys[$];
  longint got[HOSTS][TC_N];
  bit [31:0] d;
  int n;
  longint t_write, t_busy;
  tel_start();
  std_setup(4);
  wr(R_CM_THRESH, 32'd16);
  backpressure(0, 20);
  for (int h = 0; h < HOSTS; h++) traffic(h, 700, 300, 0, 700, 300);
  tel_traffic_keys(keys);
  cycles(3000);
  tel_query_batch(8, keys);

  // a halving and a clear under traffic, each queried while it runs
  for (int k = 0; k < 2; k++) begin
    tel_cmd(k == 0 ? 3'b100 : 3'b110);
    rd_check(R_TEL_STATUS, 32'h1, 32'h1);
    tel_cmd(3'b011, 1);
    tel_query_batch(6, keys);
    tel_wait_idle(n);
    $display("%s under traffic kept CM_BUSY about %0d cycles", k == 0 ? "halving" : "clear", n);
    cycles(500);
    tel_query_batch(6, keys);
  end
  drain();
  tel_check_all(200, 20);
  tel_check_hot();

  // quiet halving, together with a snapshot, and a quiet clear are exact
  tel_snapshot(0, got, 1, 3'b101);
  tel_wait_idle(n);
  tel_check_all(200, 20);
  tel_check_hot();
  tel_cmd(3'b010);
  tel_wait_idle(n);
  tel_check_all(200, 20);
  tel_check_hot();

  // reads only from here, so the lists are known entry by entry
  for (int h = 0; h < HOSTS; h++) traffic(h, 1000, 0, 0, 800, 300);
  cycles(3000);
  drain();
  tel_check_all(300, 20);
  tel_check_hot();

  // the decay timer at rest: exactly one halving between one and one and a half intervals
  wr(R_CM_DECAY_INT, 32'd3000);
  t_write = tel.decay_int_cycle;
  do rd(R_TEL_STATUS, d); while (!d[0] && env.now < t_write + 4000);
  t_busy = env.now - 1;
  $display("decay timer written at cycle %0d, CM_BUSY seen at %0d", t_write, t_busy);
  pd_log::check(t_busy >= t_write + 2996 && t_busy <= t_write + 3020, $sformatf(
                "decay halving seen %0d cycles after CM_DECAY_INT was written, expected 3000", t_busy - t_write));
  if (d[0]) tel.add_op(t_busy - 24, t_busy + tel.axi_slack, 1);
  while (env.now < t_write + 4500) cycles(50);
  wr(R_CM_DECAY_INT, 32'd0);
  tel_wait_idle(n);
  tel_check_all(300, 20);
  tel_check_hot();

  // the decay timer under traffic: each halving is placed from CM_BUSY rising
  for (int h = 0; h < HOSTS; h++) traffic(h, 700, 300, 0, 700, 250);
  wr(R_CM_DECAY_INT, 32'd4000);
  begin
    bit busy = 0;
    int seen = 0;
    longint t_prev = env.now;
    longint t_end = env.now + 15000;
    while (env.now < t_end || busy) begin
      if (env.now >= t_end && tel.decay_int != 0) wr(R_CM_DECAY_INT, 32'd0);
      rd(R_TEL_STATUS, d);
      if (d[0] && !busy) begin
        tel.add_op(t_prev - 8, env.now + tel.axi_slack, 1);
        seen++;
      end
      busy   = d[0];
      t_prev = env.now;
    end
    if (tel.decay_int != 0) wr(R_CM_DECAY_INT, 32'd0);
    rd(R_TEL_STATUS, d);
    if (d[0] && !busy) begin
      tel.add_op(t_prev - 8, env.now + tel.axi_slack, 1);
      seen++;
    end
    $display("decay timer started %0d halvings under traffic", seen);
    pd_log::check(seen >= 2, $sformatf("decay timer started %0d halvings in 15,000 cycles at an interval of 4,000", seen
                  ));
  end
  tel_wait_idle(n);
  drain();
  tel_check_all(300, 20);
  tel_snapshot(0, got, 1);
endtask

// read-only traffic over a few pages per host, so each list is known entry by entry; the
// threshold moves, and a halving and a clear act on the lists
task t_tel_hot();
  bit [34:0] keys[$];
  int n;
  tel_start();
  std_setup(2);
  backpressure(0, 20);
  wr(R_CM_THRESH, 32'd40);
  for (int h = 0; h < HOSTS; h++) begin
    bit [51:0] lines[$];
    tel_page_lines(h, 3, 12, lines, keys);
    env.gen[h].lines = lines;
    traffic(h, 1000, 0, 0, 700, 300);
  end
  cycles(4000);
  tel_query_batch(8, keys);
  drain();
  tel_check_hot();
  tel_check_all(200, 10);

  // a higher threshold: listed pages stay, new ones need more
  wr(R_CM_THRESH, 32'd150);
  for (int h = 0; h < HOSTS; h++) traffic(h, 1000, 0, 0, 800, 300);
  cycles(4000);
  drain();
  tel_check_hot();

  // halving halves the recorded estimates
  tel_cmd(3'b100);
  tel_wait_idle(n);
  tel_check_hot();
  for (int h = 0; h < HOSTS; h++) traffic(h, 1000, 0, 0, 800, 300);
  cycles(2000);
  drain();
  tel_check_hot();

  // threshold zero stops list updates; a clear empties the lists
  wr(R_CM_THRESH, 32'd0);
  for (int h = 0; h < HOSTS; h++) traffic(h, 1000, 0, 0, 800, 300);
  cycles(2000);
  drain();
  tel_check_hot();
  tel_cmd(3'b010);
  tel_wait_idle(n);
  tel_check_hot();
  tel_check_all(200, 10);
endtask

// a port reset under light traffic: every counter stays exact, the reset host's included
task t_tel_port_reset();
  longint got[HOSTS][TC_N];
  tel_start();
  std_setup(4);
  backpressure(0, 20);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 40, 500, 150);
  traffic(1, 700, 300, 0, 500, 300);
  env.host[1].delay_max = 30;
  cycles(1500);
  tel_snapshot(1, got);
  cycles(300);
  env.host[1].reset_req = 1;
  cycles(200);
  tel_snapshot(1, got);
  env.host[1].release_req = 1;
  wait_port_up(1, 20000);
  cycles(1500);
  tel_snapshot(1, got);
  drain();
  cycles(20);
  tel_snapshot(1, got);
  tel_check_all();
endtask

// a query under traffic, which the model checks once it has passed the query's cycles
task tel_query_live(bit [34:0] k);
  int unsigned e;
  tel_query(int'(k[34]), tel_page_of(k), e);
  tel.add_query(int'(k[34]), tel_page_of(k), env.now - 1 - TEL_EST_SEEN, env.now - 1, e);
  if (env.apb.waits > TEL_EST_WAITS + 100) begin
    pd_log::err("CM_EST reads no longer complete in time, test stopped");
    finish_test();
  end
endtask

// a clear or halving under traffic with queries between polls of CM_BUSY, each poll
// checked against the walk
task tel_walk_live(bit [2:0] bits, bit [34:0] keys[$]);
  bit busy;
  longint s;
  int i = 0;
  tel_cmd(bits);
  s = tel.cmd_cycle[$];
  do begin
    tel_query_live(keys[(i++)%keys.size()]);
    tel_status(busy);
  end while (busy && env.now - s <= TEL_WALK_MAX + 100);
  $display("%s at full rate: CM_BUSY read 0 from cycle %0d at the latest, %0d after the start, %0d queries meanwhile",
           bits[1] ? "clear" : "halving", tel_walk_fall(s), tel_walk_fall(s) - s, i);
  pd_log::check(!busy && tel_walk_fall(s) - s <= TEL_WALK_MAX, $sformatf(
                "%s at full rate still busy %0d cycles after its start", bits[1] ? "clear" : "halving", env.now - 1 - s
                ));
  if (busy) finish_test();
endtask

// Every host reads random lines of its blocks and two hot pages at one request a
// cycle, which keeps both channels counting a request in every cycle. Estimates
// are read throughout, and a halving, a clear and halvings of the decay timer run
// meanwhile, each within its bound.
task t_tel_full_rate();
  bit [34:0] keys[$];
  bit [31:0] d;
  longint t_begin, t_end;
  int idle[CHANS];
  tel_start();
  std_setup(4);
  backpressure(0, 0);
  wr(R_CM_THRESH, 32'd40);
  // one hot page of each host on each channel, because any excess of requests for one
  // channel leaves the other idle once the request buffers are full
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].lines.delete();
    for (int c = 0; c < CHANS; c++) begin
      int pc;
      bit [24:0] page;
      do tel_route(h, env.gen[h].pick_addr(), pc, page); while (pc != c);
      for (int i = 0; i < 32; i++) begin
        bit [34:0] k = tel_key(c, page, int'(rng.below(64)));
        env.gen[h].hot_lines.push_back(haddr(h, k));
        if (i == 0) keys.push_back(k);
      end
    end
    env.gen[h].hot_pm = 60;
    for (int i = 0; i < 16; i++) begin
      int c;
      bit [24:0] page;
      tel_route(h, env.gen[h].pick_addr(), c, page);
      keys.push_back(tel_key(c, page, 0));
    end
    traffic(h, 1000, 0, 0, 0, 1000);
  end
  for (int i = 0; i < 16; i++) keys.push_back(tel_key(i % CHANS, 25'(rng.next()), 0));
  for (int i = keys.size() - 1; i > 0; i--) begin
    int j = int'(rng.below(i + 1));
    bit [34:0] x = keys[i];
    keys[i] = keys[j];
    keys[j] = x;
  end
  cycles(3000);

  // no checks of the model run late from here, and every cycle is watched for traffic
  env.apb.max_wait = 2000;
  tel.watch_idle = 1;
  t_begin = env.now;
  for (int i = 0; i < 60; i++) tel_query_live(keys[i%keys.size()]);
  tel_walk_live(3'b100, keys);
  for (int i = 0; i < 40; i++) tel_query_live(keys[(i+7)%keys.size()]);
  tel_walk_live(3'b010, keys);
  for (int i = 0; i < 40; i++) tel_query_live(keys[(i+13)%keys.size()]);

  // halvings of the decay timer, each placed from CM_BUSY rising
  begin
    longint t_write, t_prev, t_first, t_last;
    longint rises[$];
    bit busy = 0;
    int i = 0;
    wr(R_CM_DECAY_INT, 32'd3000);
    t_write = tel.decay_int_cycle;
    t_prev  = env.now - 1;
    t_first = -1;
    t_last  = -1;
    while (env.now < t_write + 7000 || busy) begin
      if (env.now >= t_write + 7000 && tel.decay_int != 0) wr(R_CM_DECAY_INT, 32'd0);
      tel_query_live(keys[(i++)%keys.size()]);
      rd(R_TEL_STATUS, d);
      if (d[0] && !busy) begin
        tel.add_op(t_prev - 8, env.now + tel.axi_slack, 1);
        tel.no_hi_from(t_prev - 8);
        t_first = env.now - 1;
        rises.push_back(t_first);
      end
      if (d[0]) t_last = env.now - 1;
      if (d[0] && t_last - t_first >= TEL_WALK_MAX) begin
        pd_log::err($sformatf("decay halving at full rate: CM_BUSY read 1 for %0d cycles", t_last - t_first));
        finish_test();
      end
      busy   = d[0];
      t_prev = env.now - 1;
    end
    if (tel.decay_int != 0) wr(R_CM_DECAY_INT, 32'd0);
    rd(R_TEL_STATUS, d);
    if (d[0] && !busy) begin
      tel.add_op(t_prev - 8, env.now + tel.axi_slack, 1);
      tel.no_hi_from(t_prev - 8);
    end
    $display("decay timer at full rate: CM_DECAY_INT written in cycle %0d, halvings seen at %p", t_write, rises);
    pd_log::check(rises.size() >= 2, $sformatf("decay timer at full rate: %0d halvings in 7,000 cycles", rises.size()));
    if (rises.size() >= 2)
      pd_log::check(
          rises[0] - t_write <= 3000 + 40 && rises[1] - rises[0] <= 3000 + TEL_WALK_MAX + 40, $sformatf(
          "decay timer at full rate: halvings seen %0d and %0d cycles apart", rises[0] - t_write, rises[1] - rises[0]));
  end
  t_end = env.now;
  tel.watch_idle = 0;

  // The channels must take a request at AXI in nearly every cycle of the run. The
  // block leaves about one cycle in 500 empty at full load by itself, as in
  // perf_throughput, so one in 200 may be.
  for (int c = 0; c < CHANS; c++) begin
    idle[c] = 0;
    foreach (tel.idle_cycles[c][i]) if (tel.idle_cycles[c][i] >= t_begin && tel.idle_cycles[c][i] <= t_end) idle[c]++;
  end
  $display("full rate from cycle %0d to %0d: cycles without a request at AXI %0d on channel 0, %0d on channel 1",
           t_begin, t_end, idle[0], idle[1]);
  pd_log::check(t_end - t_begin > 8000 && idle[0] * 200 <= t_end - t_begin && idle[1] * 200 <= t_end - t_begin,
                "the channels did not take a request in nearly every cycle of the run");

  drain();
  tel_check_all(300, 20);
  tel_check_hot();
  $display("queries %0d, checked under traffic %0d (%0d against the lower bound only)", tel_queries,
           tel.n_live_checked, tel.n_live_no_hi);
  pd_log::check(tel.n_live_no_lo == 0, $sformatf(
                "%0d queries under traffic ended too late for the model to check", tel.n_live_no_lo));
  pd_log::check(tel.n_live_checked >= 300, "too few queries checked under traffic");
endtask

// the model alone: hash properties, the sketch against a second computation, the list
// rules on a known sequence, range arithmetic of walks, monitor totals against the
// scoreboard's, and checks that must fail do
task t_tel_selfcheck();
  pd_tel_sketch s = new();
  pd_tel_hot hl = new();
  int bad = 0;
  longint n_req[HOSTS];
  bit [24:0] pages[$];
  tel_start(0);
  std_setup(2);

  // H3 is linear, and pages 0 to 1,023 fall on distinct counters of every row
  for (int i = 0; i < 200; i++) begin
    bit [24:0] a = 25'(rng.next());
    bit [24:0] b = 25'(rng.next());
    for (int r = 0; r < TEL_ROWS; r++)
    if (pd_tel_sketch::index(r, a ^ b) != (pd_tel_sketch::index(r, a) ^ pd_tel_sketch::index(r, b))) bad++;
  end
  for (int r = 0; r < TEL_ROWS; r++) begin
    bit seen[TEL_COLS];
    if (pd_tel_sketch::index(r, 0) != 0) bad++;
    for (int p = 0; p < TEL_COLS; p++) begin
      if (seen[pd_tel_sketch::index(r, 25'(p))]) bad++;
      seen[pd_tel_sketch::index(r, 25'(p))] = 1;
    end
  end
  pd_log::check(bad == 0, $sformatf("hash self-check: %0d failures", bad));

  // the sketch against counts rebuilt from scratch, and the count-min bound
  for (int i = 0; i < 40; i++) pages.push_back(25'(rng.next()));
  for (int i = 0; i < 20000; i++) s.update(int'(rng.below(2)), pages[rng.below(i<10000?40 : 5)]);
  pd_log::check(s.rebuild_check() == 0, "sketch self-check: counters differ from the rebuilt counts");
  foreach (pages[i])
    for (int c = 0; c < CHANS; c++) begin
      int unsigned l, h;
      s.bounds(c, pages[i], l, h);
      if (l != h || longint'(l) < s.true_count(c, pages[i])) bad++;
    end
  for (int i = 0; i < 70000; i++) s.update(0, pages[0]);
  begin
    int unsigned l, h;
    s.bounds(0, pages[0], l, h);
    pd_log::check(l == TEL_CMAX && h == TEL_CMAX, $sformatf("sketch self-check: saturated estimate %0d", l));
    s.walk_open(1);
    s.walk_close();
    s.bounds(0, pages[0], l, h);
    pd_log::check(l == TEL_CMAX / 2 && h == l, $sformatf("sketch self-check: halved saturated estimate %0d", l));
  end

  // a walk met by w updates of a counter at c: every order lies in the range
  for (int i = 0; i < 50; i++) begin
    int unsigned c0 = rng.below(100);
    int unsigned w = rng.below(20);
    bit decay = rng.chance(500);
    int unsigned l, h;
    bit [24:0] p = pages[1];
    s.reset();
    repeat (c0) s.update(1, p);
    s.walk_open(decay);
    repeat (w) s.update(1, p);
    s.bounds(1, p, l, h);
    s.walk_close();
    begin
      int unsigned l2, h2;
      s.bounds(1, p, l2, h2);
      if (l2 != l || h2 != h) bad++;
    end
    for (int a = 0; a <= w; a++) begin
      int unsigned v = decay ? ((c0 + a) >> 1) + (w - a) : w - a;
      if (v < l || v > h) bad++;
    end
  end
  pd_log::check(bad == 0, $sformatf("sketch self-check: %0d failures", bad));

  // the list rules on a sequence worked by hand: threshold 5, pages 1 to 6
  hl.clear();
  hl.update(25'd1, 4, 5);
  hl.update(25'd1, 5, 5);
  hl.update(25'd2, 9, 5);
  hl.update(25'd3, 6, 5);
  hl.update(25'd4, 7, 5);
  hl.update(25'd5, 5, 5);
  hl.update(25'd6, 8, 5);
  hl.update(25'd2, 3, 5);
  hl.update(25'd4, 12, 5);
  pd_log::check(
      hl.valid[0] && hl.valid[1] && hl.valid[2] && hl.valid[3] && hl.page[0] == 6 && hl.est[0] == 8 && hl.page[1] == 2 && hl.est[1] == 9 &&
                    hl.page[2] == 3 && hl.est[2] == 6 && hl.page[3] == 4 && hl.est[3] == 12,
      $sformatf("hot list self-check: %p %p", hl.page, hl.est));

  // monitor totals against the scoreboard under traffic with errors
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 40, 500, 700);
  for (int c = 0; c < CHANS; c++) env.mem[c].poison_pm = 30;
  cycles(4000);
  drain();
  cycles(20);
  tel.process(env.now);
  for (int h = 0; h < HOSTS; h++) begin
    longint sent = tel.total[h][TC_RD] + tel.total[h][TC_WR] + tel.total[h][TC_PWR];
    pd_log::check(sent == env.host[h].n_sent && tel.total[h][TC_LINES] + tel.total[h][TC_ERR] <= env.host[h].n_done,
                  $sformatf(
                  "host%0d monitor: %0d requests, %0d lines, %0d errors; scoreboard %0d sent, %0d done",
                  h,
                  sent,
                  tel.total[h][TC_LINES],
                  tel.total[h][TC_ERR],
                  env.host[h].n_sent,
                  env.host[h].n_done
                  ));
  end
  pd_log::check(
      tel.total[0][TC_POISON] + tel.total[1][TC_POISON] + tel.total[2][TC_POISON] + tel.total[3][TC_POISON] ==
                    env.n_poison_done,
      "monitor: poisoned completions differ from the scoreboard's");
  for (int c = 0; c < CHANS; c++)
    pd_log::check(
        tel.n_axi[c] == env.mem[c].n_ar + env.mem[c].n_w, $sformatf(
        "monitor: %0d requests on AXI %0d, memory model saw %0d", tel.n_axi[c], c, env.mem[c].n_ar + env.mem[c].n_w));
  pd_log::check(tel.sketch.rebuild_check() == 0, "telemetry model: counters differ from the true counts rebuilt");

  // wrong values must be caught
  pd_log::expecting = 1;
  pd_log::caught = 0;
  begin
    longint got[HOSTS][TC_N];
    longint keep = tel_last_snap;
    for (int h = 0; h < HOSTS; h++) for (int i = 0; i < TC_N; i++) got[h][i] = 0;
    got[2][TC_WR] = 1;
    tel_check_snapshot(env.now, got, 1);
    tel_last_snap = keep;
  end
  pd_log::check_caught(HOSTS * 4, "snapshot values of zero after traffic");
  pd_log::expecting = 0;
endtask
