// guarantee grants a channel may make in a row while a requester that is not behind is eligible
localparam int GUAR_RUN_MAX = 15;

// caps of the sanitize tests, in which host 3 is idle until it reads its block
localparam int SAN_CAPS[4] = '{96, 96, 24, 8};

// host h sends to n lines of its blocks that map to channel 0
function void chan0_lines(int h, int n);
  bit [51:0] picked[$];
  for (int i = 0; i < n; i++) picked.push_back(line_on_chan(h, 0));
  env.gen[h].clear();
  env.gen[h].lines = picked;
endfunction

function void reads_only(int h);
  traffic(h, 1000, 0, 0, 0, 1000);
endfunction

function real sum_weights(int weight[4], int bg_weight);
  real w = real'(bg_weight);
  for (int h = 0; h < HOSTS; h++) w += real'(weight[h]);
  return w;
endfunction

// hosts 0 and 1 get guarantees and caps that let them take every grant of channel 0, hosts 2 and 3
// none, and the background requester its own weight and cap
task guar_qos(bit [31:0] guar_int[2], bit [31:0] guar_lim[2], int weight[4], int caps[4], int bg_weight, int bg_cap);
  // At the 120-cycle base latency a host keeps only about a quarter line a cycle in flight on one
  // channel, so two hosts could not ask for every grant. The memory answers in 24 cycles instead.
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 24;
  set_caps(caps[0], caps[1], caps[2], caps[3]);
  wr(R_BG_BASE + O_QOS_CAP, {7'h0, 9'(bg_cap), 7'h0, 9'(bg_cap)});
  wr(R_BG_BASE + O_QOS_WEIGHT, bg_weight);
  for (int h = 0; h < HOSTS; h++) wr(hreg(h, O_QOS_WEIGHT), weight[h]);
  for (int h = 0; h < 2; h++) begin
    wr(hreg(h, O_QOS_GUAR_INT), guar_int[h]);
    wr(hreg(h, O_QOS_GUAR_LIM), guar_lim[h]);
  end
endtask

// lines of each host on channel 0 over n cycles; every host line must go to channel 0, or the counts
// would not be the grants of one channel
task chan0_count(int n, output longint d[5]);
  longint tot;
  longint chan1_before = env.lines_by_chan[1];
  count_lines(n, d, tot);
  pd_log::check(env.lines_by_chan[1] == chan1_before && d[4] == 0,
                $sformatf("%0d lines on channel 1 and %0d background lines in a channel 0 window",
                          env.lines_by_chan[1] - chan1_before, d[4]));
endtask

// Fewest grants requester h must have in a stretch of rounds deficit grants: every round gives it its
// weight and makes at most the sum of the five weights, and the stretch holds whole rounds but for
// one part-round at each end. A line is seen at AXI after its grant, and up to the park quota of
// the requester's grants may not have reached AXI when the window closes.
function longint round_share(longint rounds, real weight_sum, int weight);
  real whole = (real'(rounds) - 2.0 * weight_sum + 2.0) / weight_sum;
  if (whole < 0.0) whole = 0.0;
  return longint'($floor(whole)) * weight - QOS_PARK_RESET;
endfunction

// Hosts 0 and 1 are each guaranteed a grant every cycle on channel 0 and stay backlogged there, so
// both are behind throughout. Hosts 2 and 3 have no guarantee, are backlogged on channel 0 too and
// take every grant that is not a guarantee grant. Each window checks the limit of 15 guarantee grants
// in a row on their sum, and their split by weight.
task t_qos_oversub();
  int weight[4] = '{1, 1, 1, 2};
  bit [31:0] guar_int[2] = '{32'h100, 32'h100};
  bit [31:0] guar_lim[2] = '{32'h1000, 32'h1000};
  int caps[4] = '{96, 96, 32, 24};
  real weight_sum = sum_weights(weight, 1);
  start();
  std_setup(8);
  guar_qos(guar_int, guar_lim, weight, caps, 1, 8);
  for (int h = 0; h < HOSTS; h++) begin
    chan0_lines(h, 16384);
    reads_only(h);
  end
  cycles(3000);

  for (int w = 0; w < 3; w++) begin
    longint d[5];
    longint guar_seen, rounds, floor_all;
    chan0_count(4000, d);

    // guarantee grants G of hosts 0 and 1 are at most their lines plus their park quotas, and
    // G <= 15 * (R + 1) for the R other grants in the window
    guar_seen = d[0] + d[1] - 2 * QOS_PARK_RESET;
    rounds = (guar_seen + GUAR_RUN_MAX - 1) / GUAR_RUN_MAX - 1;
    floor_all = rounds - 2 * QOS_PARK_RESET;
    $display("window %0d: channel 0 lines %0d %0d %0d %0d, at least %0d grants not by guarantee", w, d[0], d[1], d[2],
             d[3], rounds);
    pd_log::check(floor_all > 0, $sformatf("window %0d: too few guarantee grants (%0d lines) to test the limit", w,
                                           d[0] + d[1]));
    perf($sformatf("oversub_window%0d_unguaranteed_lines", w), real'(d[2] + d[3]), real'(floor_all),
         d[2] + d[3] >= floor_all);
    for (int h = 2; h < HOSTS; h++) begin
      longint floor_host = round_share(rounds, weight_sum, weight[h]);
      perf($sformatf("oversub_window%0d_host%0d_lines", w, h), real'(d[h]), real'(floor_host), d[h] >= floor_host);
    end
  end
endtask

// QoS register of requester r, the background requester at 4
function bit [15:0] req_reg(int r, bit [15:0] off);
  return r < HOSTS ? hreg(r, off) : R_BG_BASE + off;
endfunction

function int req_weight(int r);
  return int'(rb_reg(req_reg(r, O_QOS_WEIGHT), 1) & 32'hFF);
endfunction

// guaranteed grants a cycle of requester r as written, 0 without a guarantee
function real guar_rate(int r);
  real interval = real'(rb_reg(req_reg(r, O_QOS_GUAR_INT), 0) & 32'hFFFF);
  return interval == 0.0 ? 0.0 : 256.0 / interval;
endfunction

// grants by which requester r can run ahead of its guarantee, the term of B
function real guar_late(int r);
  real interval = real'(rb_reg(req_reg(r, O_QOS_GUAR_INT), 0) & 32'hFFFF);
  if (interval == 0.0) return 0.0;
  return real'(rb_reg(req_reg(r, O_QOS_GUAR_LIM), 0) & 32'hFF_FFFF) / interval + 2.0;
endfunction

// Grants a cycle per unit of weight in the deficit rounds of a channel that the requesters in busy
// keep granting every cycle. Every grant raises the guarantee meter, so a requester with a guarantee
// takes the larger of its guarantee and its weight's part of the rounds, never both.
function real round_rate(bit busy[PD_REQS]);
  bit held[PD_REQS];
  bit moved = 1;
  real rate = 0.0;
  for (int r = 0; r < PD_REQS; r++) held[r] = busy[r] && guar_rate(r) > 0.0;
  while (moved) begin
    real left = 1.0;
    real weight = 0.0;
    moved = 0;
    for (int r = 0; r < PD_REQS; r++)
      if (held[r]) left -= guar_rate(r);
      else if (busy[r]) weight += real'(req_weight(r));
    rate = left > 0.0 && weight > 0.0 ? left / weight : 0.0;
    for (int r = 0; r < PD_REQS; r++)
      if (held[r] && real'(req_weight(r)) * rate > guar_rate(r)) begin
        held[r] = 0;
        moved = 1;
      end
  end
  return rate;
endfunction

// Hosts 0 to 2 flood channel 0 and host 0 and 1 have guarantees that leave room for deficit rounds.
// Each host must get its part of the n grants from the registers as written: a guaranteed host the
// larger of its guarantee and its weight's part of the rounds, less its own term of B, and host 2 its
// weight's part less all of B. Each also loses two part-rounds of its weight per guaranteed host, and
// the lines of up to its park quota of grants may not have reached AXI when the window closes.
task guar_below_window(int n);
  bit busy[PD_REQS] = '{1, 1, 1, 0, 0};
  real rate = round_rate(busy);
  real late = 0.0;
  int guaranteed = 0;
  longint d[5];
  for (int h = 0; h < HOSTS; h++)
    if (busy[h] && guar_rate(h) > 0.0) begin
      late += guar_late(h);
      guaranteed++;
    end
  pd_log::check(guaranteed > 0 && rate > 0.0, "no guarantee, or no room left by the guarantees, on channel 0");
  chan0_count(n, d);
  pd_log::check(d[3] == 0, $sformatf("%0d lines of host 3 in a channel 0 window", d[3]));
  $display("channel 0 lines %0d %0d %0d over %0d cycles, %0.4f grants a cycle per unit of weight in the rounds",
           d[0], d[1], d[2], n, rate);
  for (int h = 0; h < HOSTS; h++) begin
    real share = real'(req_weight(h)) * rate;
    real loss = 2.0 * real'(req_weight(h) * guaranteed) + real'(QOS_PARK_RESET);
    longint floor_host;
    if (!busy[h]) continue;
    if (guar_rate(h) > 0.0) begin
      if (guar_rate(h) > share) share = guar_rate(h);
      loss += guar_late(h);
    end else loss += late;
    floor_host = longint'($floor(share * real'(n) - loss));
    perf($sformatf("guar_below_host%0d_lines", h), real'(d[h]), real'(floor_host), d[h] >= floor_host);
  end
endtask

// The sanitize of pb is watched from the commit: the hosts keep their flood for flood_cycles cycles and then
// drop to 2% of cycles. At every look the zero writes acknowledged must leave the rest of the block
// room before the bound at one grant every I cycles. The interval and the bound are those of the
// registers as written and the longest write latency seen so far.
task san_bound_watch(bit [10:0] pb, int src, string what, int flood_cycles, output longint done_at);
  int looks = 0;
  int checked = 0;
  bit thinned = 0;
  longint limit = 6_000_000;
  done_at = -1;
  while (done_at < 0) begin
    string why = "";
    real l, interval;
    longint bound, acked;
    cycles(2000);
    looks++;
    if (env.ref_model.pass_acked.exists(pb) && env.ref_model.pass_acked[pb] == BLOCK_LINES) begin
      done_at = env.ref_model.san_ack_cycle;
      break;
    end
    acked = env.ref_model.pass_acked.exists(pb) ? longint'(env.ref_model.pass_acked[pb]) : 0;
    bound = rb_bound(src, why);
    interval = rb_interval(why, l);
    if (bound >= 0 && interval > 0.0) begin
      longint due = longint'(BLOCK_LINES) - longint'($ceil(real'(bound - env.now) / interval));
      checked++;
      if (looks % 25 == 1)
        $display("[%0d] %s: %0d zero writes acknowledged, %0d due, interval %0.3f, bound %0d after the commit", env.now,
                 what, acked, due, interval, bound - rb_p);
      if (acked < due) begin
        pd_log::err($sformatf("%s: %0d zero writes acknowledged %0d cycles after the commit, %0d due at one every %0.3f cycles",
                              what, acked, env.now - rb_p, due, interval));
        finish_test();
      end
      pd_log::ok();
    end
    if (looks % 5 == 0) san_progress();
    if (!thinned && env.now - rb_p >= flood_cycles) begin
      thinned = 1;
      $display("[%0d] %s: %0d zero writes acknowledged under the flood", env.now, what, acked);
      pd_log::check(checked >= looks / 2, $sformatf("%s: the bound was known at %0d of %0d looks (%s)", what, checked,
                                                    looks, why));
      thin_traffic();
    end
    if (env.hung || env.now - rb_p > limit) break;
  end
  pd_log::check(done_at >= 0, $sformatf("%s: the sanitize did not end within %0d cycles of the commit", what, limit));
  if (done_at < 0) finish_test();
  wait_rcfg_done();
endtask

// the interval of the bound is the guarantee term given, unless the cap term of 32 is larger
function void interval_check(real guar_term);
  string why = "";
  real l, interval, expected;
  interval = rb_interval(why, l);
  expected = l / 32.0 > guar_term ? l / 32.0 : guar_term;
  $display("interval %0.4f cycles, L %0.0f cycles", interval, l);
  pd_log::check(interval > expected - 1e-6 && interval < expected + 1e-6,
                $sformatf("interval of the bound %0.4f, expected %0.4f (%s)", interval, expected, why));
endfunction

// the done source after the last zero write's answer and within the bound
task san_done_check(int src, string what, longint done_at);
  rb_done(src, what);
  pd_log::check(rb_seen() >= done_at, $sformatf("%s: done source raised in cycle %0d, last zero write answered in %0d",
                                                what, rb_seen(), done_at));
endtask

// A dirty block is added to host 3 while hosts 0 and 1, guaranteed half a grant a cycle each, and
// host 2 flood channel 0. The background requester has weight 4, so the interval it can count on
// is 16 * 8 / 4 = 32 cycles.
task t_qos_oversub_san();
  int weight[4] = '{1, 1, 1, 1};
  bit [31:0] guar_int[2] = '{32'h200, 32'h200};
  bit [31:0] guar_lim[2] = '{32'h4000, 32'h4000};
  bit [10:0] pb;
  longint done_at;
  keep_clean = 0;
  start();
  pb = alloc_pool();
  backdoor_free(~(2048'(1) << pb));
  std_setup(8);
  guar_qos(guar_int, guar_lim, weight, SAN_CAPS, 4, 32);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_DIRTY_ADD_DONE);
  for (int h = 0; h < 3; h++) begin
    chan0_lines(h, 16384);
    flood(h);
  end
  cycles(3000);
  map_cmd(map_word(3, next_hblk(3), pb));
  commit(0);
  check_rev_state(pb, BLK_SANITIZING);
  san_bound_watch(pb, FM_DIRTY_ADD_DONE, "dirty add", 200000, done_at);
  interval_check(32.0);
  san_done_check(FM_DIRTY_ADD_DONE, "dirty add beside guarantees of one grant a cycle", done_at);
  check_irq(FM_DIRTY_ADD_DONE);
  check_tables(pb);
  std_traffic(3);
  begin
    bit [51:0] none[$];
    read_zeros(3, pb, none);
  end
endtask

// The same under guarantees of 0.75 grants a cycle (one every 2.0 and 4.0 cycles), with a release of
// a block of host 3: the first term of I is (8 + 10) / (0.25 * 4) = 18 cycles, below 16 * 8 / 4. Before
// the release hosts 0 and 1 get their guarantees and host 2 the quarter they leave.
task t_qos_guar_below();
  int weight[4] = '{1, 1, 1, 1};
  bit [31:0] guar_int[2] = '{32'h200, 32'h400};
  bit [31:0] guar_lim[2] = '{32'h800, 32'h800};
  bit [10:0] pb;
  bit [51:0] a[$];
  bit [51:0] b[$];
  longint done_at;
  start();
  std_setup(8);
  guar_qos(guar_int, guar_lim, weight, SAN_CAPS, 4, 32);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE);
  pb = pool_of(3, 0);
  fill_block(3, pb, 16, a);
  for (int h = 0; h < 3; h++) begin
    chan0_lines(h, 16384);
    reads_only(h);
  end
  cycles(3000);
  guar_below_window(4000);

  release_block(pb, 0);
  san_bound_watch(pb, FM_RELEASE_DONE, "release", 200000, done_at);
  interval_check(18.0);
  san_done_check(FM_RELEASE_DONE, "release beside guarantees of 0.75 grants a cycle", done_at);
  check_irq(FM_RELEASE_DONE);
  check_tables(pb);

  // host 3 takes the block back and reads zeros where it wrote
  map_cmd(map_word(3, next_hblk(3), pb));
  commit();
  std_traffic(3);
  foreach (a[i]) begin
    bit [37:0] x;
    void'(env.ref_model.decode(3, a[i], x));
    b.push_back(block_addr(3, pb, int'(x[26:6])));
  end
  read_zeros(3, pb, b);
endtask
