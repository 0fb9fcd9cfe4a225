bit [10:0] sh_pool[$];
bit [9:0] sets_used[$];

// private blocks as std_setup, then shared blocks with rotating owners and every host a sharer
task sf_setup(int nshared, int nprivate = 2, bit keep_omh = 0);
  std_setup(nprivate);
  sh_pool.delete();
  for (int j = 0; j < nshared; j++) begin
    bit [10:0] pb;
    share_block(j % HOSTS, j, 4'hF, keep_omh, pb);
    sh_pool.push_back(pb);
  end
  for (int h = 0; h < HOSTS; h++) std_traffic(h);
endtask

// n lines of a filter set no earlier step of the test has used
function void fresh_set(bit [10:0] pb, int c, int n, ref bit [34:0] keys[$]);
  bit [9:0] s;
  do s = 10'(rng.below(SF_SETS)); while (s inside {sets_used});
  sets_used.push_back(s);
  set_lines(pb, c, s, n, keys);
endfunction

function bit [34:0] shared_line(int j = 0);
  bit [34:0] keys[$];
  fresh_set(sh_pool[j], int'(rng.below(CHANS)), 1, keys);
  return keys[0];
endfunction

function pd_txn rd_line(int h, bit [34:0] key);
  return req(h, OP_RD, haddr(h, key));
endfunction

function pd_txn wr_line(int h, bit [34:0] key, bit partial = 0);
  return req(h, partial ? OP_PWR : OP_WR, haddr(h, key), rng.line(), partial ? rng.next() | 64'h1 : '1);
endfunction

task wait_all(pd_txn ts[$], int limit = 20000);
  foreach (ts[i]) wait_done(ts[i], limit);
endtask

task wait_snoop(int h, bit [34:0] key, int from, int limit = 5000);
  int n = 0;
  while (snoops_of(h, key, from) == 0 && n < limit) begin
    cycles(1);
    n++;
  end
  pd_log::check(n < limit, $sformatf("host%0d never received a snoop for line %h", h, key));
endtask

// the first snoop host h received for a line since entry n of its log, or -1
function int snoop_index(int h, bit [34:0] key, int from = 0);
  for (int i = from; i < env.host[h].snp_key_log.size(); i++) if (env.host[h].snp_key_log[i] == key) return i;
  return -1;
endfunction

function longint ack_after(int h, bit [34:0] key, longint since);
  foreach (env.host[h].ack_key_log[i])
    if (env.host[h].ack_key_log[i] == key && env.host[h].ack_cycle_log[i] >= since) return env.host[h].ack_cycle_log[i];
  return -1;
endfunction

function void snoop_delay(int h, int lo, int hi);
  env.host[h].snp_delay_min = lo;
  env.host[h].snp_delay_max = hi;
endfunction

// two hosts read lines of one filter set in consecutive grants; a third host then writes each line
task t_sf_same_set_reads();
  start();
  sf_setup(1);
  for (int round = 0; round < 12; round++) begin
    bit [34:0] keys[$];
    pd_txn reads[$];
    pd_txn writes[$];
    int reader[$];
    int from[$];
    int n = round < 4 ? 2 : 4 + 2 * round;
    int c = round % CHANS;
    fresh_set(sh_pool[0], c, n, keys);

    // every request queued at once, so the lane grants them back to back
    foreach (keys[i]) begin
      int h = i % 2;
      from.push_back(env.host[h].snp_key_log.size());
      reader.push_back(h);
      reads.push_back(rd_line(h, keys[i]));
      if (round % 3 == 2) begin
        from.push_back(env.host[1 - h].snp_key_log.size());
        reader.push_back(1 - h);
        reads.push_back(rd_line(1 - h, keys[i]));
      end
    end
    wait_all(reads);
    foreach (keys[i]) writes.push_back(wr_line(2 + round % 2, keys[i], i % 3 == 0));
    wait_all(writes);
    cycles(50);

    // each reader was recorded: the write or an eviction snooped it
    foreach (reads[i]) begin
      bit [34:0] k = reads[i].key;
      pd_log::check(snoops_of(reader[i], k, from[i]) != 0,
                    $sformatf("round %0d: host%0d read line %h (set %0d) and was never snooped for it", round,
                              reader[i], k, sf_set(k[30:0])));
    end
  end
  drain();
  sf_quiet_check();
endtask

// reads of one line from every host in consecutive grants, never two at memory together
task t_sf_same_line_grants();
  start();
  sf_setup(2);
  for (int c = 0; c < CHANS; c++) env.mem[c].one_read_per_line = 1;
  for (int round = 0; round < 30; round++) begin
    bit [34:0] k = shared_line(round % 2);
    pd_txn ts[$];
    for (int h = 0; h < HOSTS; h++) ts.push_back(rd_line(h, k));
    if (round % 3 == 0) ts.push_back(wr_line(round % HOSTS, k));
    for (int h = 0; h < HOSTS; h++) ts.push_back(rd_line(h, k));
    wait_all(ts);
  end

  // and on private lines of one host
  for (int round = 0; round < 20; round++) begin
    bit [51:0] a = line_on_chan(round % HOSTS, round % CHANS);
    repeat (4) void'(req(round % HOSTS, OP_RD, a));
  end
  drain();
  sf_quiet_check();
endtask

// R2: a write parked behind a read is re-injected after an eviction of its line has started
task t_sf_evict_parked_write();
  start();
  sf_setup(1);
  for (int round = 0; round < 6; round++) begin
    bit [34:0] keys[$];
    pd_txn a_rd, w;
    pd_txn more[$];
    int from0 = env.host[0].snp_key_log.size();
    int i0;
    longint ack;
    fresh_set(sh_pool[0], round % CHANS, 16, keys);
    snoop_delay(0, 300, 300);
    a_rd = rd_line(0, keys[0]);

    // the write must be granted after the read, so it waits for the read at memory
    while (!a_rd.axi_seen) cycles(1);
    w = wr_line(1, keys[0], round[0]);
    for (int i = 1; i < 16; i++) more.push_back(rd_line(0, keys[i]));
    wait_done(w, 30000);
    wait_all(more);
    i0 = snoop_index(0, keys[0], from0);
    begin
      string sets = "";
      for (int i = from0; i < env.host[0].snp_key_log.size(); i++)
        sets = {sets, $sformatf(" %h", env.host[0].snp_key_log[i])};
      $display("round %0d: set %0d on channel %0d, line A %h, host 0 snooped for%s", round, sf_set(keys[0][30:0]),
               round % CHANS, keys[0], sets);
    end
    pd_log::check(i0 >= 0, $sformatf("round %0d: line %h was never evicted from host 0", round, keys[0]));
    if (i0 < 0) begin
      $display("round %0d: read of A sent %0d done %0d snooped %0d, write sent %0d at memory %0d done %0d", round,
               a_rd.send_cycle, a_rd.done_cycle, a_rd.snooped, w.send_cycle, w.w_cycle, w.done_cycle);
      snoop_delay(0, 0, 20);
      drain();
      continue;
    end
    pd_log::check(env.host[0].snp_cycle_log[i0] < a_rd.done_cycle,
                  $sformatf("round %0d: the eviction snoop did not meet host 0's read of the line", round));
    ack = ack_after(0, keys[0], env.host[0].snp_cycle_log[i0]);
    $display("round %0d: eviction snoop at %0d, acknowledged at %0d, write at memory %0d, completed %0d", round,
             env.host[0].snp_cycle_log[i0], ack, w.w_cycle, w.done_cycle);
    pd_log::check(ack >= 0 && w.w_cycle > ack,
                  $sformatf("round %0d: write tag %h reached memory at %0d, before the eviction snoop was answered (%0d)",
                            round, w.tag, w.w_cycle, ack));
    snoop_delay(0, 0, 20);
    drain();
  end
  sf_quiet_check();
endtask

// R6: a snooped host is reset while another host's write waits for it
task t_sf_port_reset_write();
  bit [31:0] d;
  start();
  sf_setup(2);
  backpressure(50, 10);
  for (int round = 0; round < 8; round++) begin
    int victim = round % HOSTS;
    int other = (victim + 1) % HOSTS;
    int writer = (victim + 2) % HOSTS;
    bit [34:0] k = shared_line(round % 2);
    pd_txn r0, r1, w, own;
    int from;
    r0 = rd_line(victim, k);
    r1 = rd_line(other, k);
    wait_done(r0);
    wait_done(r1);

    // the victim never answers; its own read of the line parks behind the write
    env.host[victim].silent = 1;
    from = env.host[victim].snp_key_log.size();
    w = wr_line(writer, k, round[0]);
    wait_snoop(victim, k, from);
    own = rd_line(victim, k);
    for (int h = 0; h < HOSTS; h++) if (h != victim) traffic(h, 600, 300, 0, 300, 500);
    env.gen[victim].enable = 0;
    cycles(30 + int'(rng.below(200)));
    pd_log::check(w.done_cycle < 0, "the write completed while a snooped host had not answered");
    env.host[victim].reset_req = 1;
    wait_done(w);
    env.host[victim].silent = 0;
    cycles(int'(rng.below(100)));
    void'(first_request(victim, OP_RD, haddr(victim, k)));
    env.host[victim].release_req = 1;
    wait_port_up(victim);
    cycles(10);
    check_first_access(victim, "port reset during a shared write");

    // the records left by the reset cost an extra snoop that the host answers at once
    w = wr_line(writer, k);
    wait_done(w);
    stop_traffic();
    drain();
  end
  rd(R_STATUS, d);
  pd_log::check(d[7:4] == 4'hF, $sformatf("ports not all ready at the end (STATUS %h)", d));
  sf_quiet_check();
endtask

// S2: two sharers write one line together, and a snoop meets the host's own outstanding write
task t_sf_crossing_writes();
  start();
  sf_setup(2);
  for (int round = 0; round < 24; round++) begin
    int a = round % HOSTS;
    int b = (round + 1 + round / 8) % HOSTS;
    bit [34:0] k = shared_line(round % 2);
    pd_txn wa, wb;
    int fa, fb;
    if (a == b) b = (b + 1) % HOSTS;
    wait_all('{rd_line(a, k), rd_line(b, k)});
    fa = env.host[a].snp_key_log.size();
    fb = env.host[b].snp_key_log.size();

    // no-data completions withheld so the snoop finds the write still outstanding
    if (round % 2 == 0) env.host[a].hold_ndc = 1;
    wa = wr_line(a, k, round % 4 == 1);
    wb = wr_line(b, k, round % 4 == 3);
    cycles(400);
    env.host[a].hold_ndc = 0;
    wait_done(wa);
    wait_done(wb);
    pd_log::check(snoops_of(a, k, fa) != 0 && snoops_of(b, k, fb) != 0,
                  $sformatf("round %0d: crossing writes of hosts %0d and %0d did not snoop each other (%0d, %0d)",
                            round, a, b, snoops_of(a, k, fa), snoops_of(b, k, fb)));

    // a reader after both sees the later write
    wait_done(rd_line((b + 1) % HOSTS, k));
  end
  drain();
  sf_quiet_check();
endtask

// a filter eviction crossing the same host's write to that line
task t_sf_evict_own_write();
  start();
  sf_setup(1);
  for (int round = 0; round < 8; round++) begin
    int b = round % HOSTS;
    int c = (b + 1) % HOSTS;
    bit [34:0] keys[$];
    pd_txn w;
    pd_txn ts[$];
    int from;
    fresh_set(sh_pool[0], round % CHANS, 16, keys);
    wait_done(rd_line(b, keys[0]));
    from = env.host[b].snp_key_log.size();
    env.host[b].hold_ndc = 1;
    w = wr_line(b, keys[0], round[0]);
    for (int i = 1; i < 16; i++) ts.push_back(rd_line(c, keys[i]));
    wait_all(ts);
    cycles(200);
    env.host[b].hold_ndc = 0;
    wait_done(w);
    pd_log::check(w.snooped, $sformatf("round %0d: the eviction of line %h did not reach host %0d during its write",
                                       round, keys[0], b));

    // the line left the filter, so a write by another host snoops nobody
    from = env.host[b].snp_key_log.size();
    wait_done(wr_line((b + 2) % HOSTS, keys[0]));
    cycles(50);
    pd_log::check(snoops_of(b, keys[0], from) == 0,
                  $sformatf("round %0d: host %0d snooped for line %h after it left the filter", round, b, keys[0]));
  end
  drain();
  sf_quiet_check();
endtask

// a write without a copy does not allocate, so a later write snoops nobody
task t_sf_write_no_copy();
  start();
  sf_setup(2);
  for (int round = 0; round < 16; round++) begin
    int a = round % HOSTS;
    int b = (round + 1) % HOSTS;
    bit [34:0] k = shared_line(round % 2);
    int from[HOSTS];
    for (int h = 0; h < HOSTS; h++) from[h] = env.host[h].snp_key_log.size();
    wait_done(wr_line(a, k, round[0]));
    wait_done(wr_line(b, k));
    cycles(50);
    for (int h = 0; h < HOSTS; h++)
      pd_log::check(snoops_of(h, k, from[h]) == 0,
                    $sformatf("round %0d: host%0d snooped for line %h that no host ever read", round, h, k));
    wait_done(rd_line(a, k));
  end
  drain();
  sf_quiet_check();
endtask

// bursts on a few sets with evictions, slow acknowledgments and quotas that sum to 64
task t_sf_park_quota();
  bit [34:0] keys[$];
  bit [31:0] d;
  int peak = 0;
  start();
  sf_setup(2);
  wr(R_BG_BASE + O_QOS_PARK, 0);
  for (int h = 0; h < HOSTS; h++) wr(hreg(h, O_QOS_PARK), 32'h0010_0010);
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].clear();
    snoop_delay(h, 0, 200);
  end
  for (int s = 0; s < 4; s++) begin
    fresh_set(sh_pool[s % 2], s % CHANS, 12, keys);
    foreach (keys[i]) for (int h = 0; h < HOSTS; h++) env.gen[h].lines.push_back(haddr(h, keys[i]));
  end
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 0, 1000);
  for (int i = 0; i < 60; i++) begin
    cycles(100);
    rd(R_SF_STATUS, d);
    if (int'(d[6:0]) > peak) peak = int'(d[6:0]);
    pd_log::check(d[6:0] <= 64, $sformatf("SF_STATUS reads %0d invalidations, more than 64", d[6:0]));
  end
  $display("largest SF_STATUS seen %0d", peak);
  pd_log::check(peak > 0, "no invalidation was ever seen in progress");
  drain();
  for (int h = 0; h < HOSTS; h++) snoop_delay(h, 0, 20);
  sf_quiet_check();
endtask

// poisoned data of a shared line, then a write by another host
task t_sf_poison();
  start();
  sf_setup(2);
  for (int round = 0; round < 8; round++) begin
    int a = round % HOSTS;
    int b = (round + 2) % HOSTS;
    bit [34:0] k = shared_line(round % 2);
    bit [39:0] axi = {k[33:0], 6'h0};
    pd_txn r, w;
    int from;
    env.mem[k[34]].poison_line[axi[39:6]] = 1;
    r = rd_line(a, k);
    wait_done(r);
    from = env.host[a].snp_key_log.size();
    w = wr_line(b, k, round[0]);
    wait_done(w);
    env.mem[k[34]].poison_line.delete(axi[39:6]);
    pd_log::check(snoops_of(a, k, from) != 0, $sformatf("round %0d: the reader of a poisoned line was not snooped", round));
    r = rd_line(a, k);
    wait_done(r);
  end
  drain();
  pd_log::check(env.n_poison_done >= 8, "poisoned completions of shared lines missing");
  sf_quiet_check();
endtask

// a host that never answers: the block completes the invalidation after three to four ticks
task t_sf_timeout();
  int tick = 64;
  int n;
  bit [31:0] d;
  start();
  sf_setup(2);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SNP_TIMEOUT | 32'h1 << FM_PROTO_ERR);
  sf_tick(tick);
  for (int round = 0; round < 3; round++) begin
    bit [34:0] k = shared_line(round % 2);
    pd_txn w;
    int from, i0;
    longint recv;
    bit [5:0] id;
    wait_all('{rd_line(1, k), rd_line(2, k)});
    env.host[1].silent = 1;
    from = env.host[1].snp_key_log.size();
    w = wr_line(3, k, round[0]);
    wait_done(w, 5000);
    i0 = snoop_index(1, k, from);
    pd_log::check(i0 >= 0, "the silent host was not snooped");
    if (i0 < 0) continue;
    recv = env.host[1].snp_cycle_log[i0];
    id = env.host[1].snp_id_log[i0];
    $display("round %0d: write sent %0d, silent host snooped %0d, write at memory %0d", round, w.send_cycle, recv,
             w.w_cycle);
    pd_log::check(w.w_cycle - w.send_cycle >= 3 * tick,
                  $sformatf("write reached memory %0d cycles after it was sent, before three ticks", w.w_cycle - w.send_cycle));
    pd_log::check(w.w_cycle - recv <= 4 * tick + 60,
                  $sformatf("write reached memory %0d cycles after the silent host's snoop, later than four ticks",
                            w.w_cycle - recv));
    sf_to_cnt(1, n);
    pd_log::check(n == round + 1, $sformatf("SF_TO_CNT[1] is %0d, expected %0d", n, round + 1));
    sf_to_cnt(2, n);
    pd_log::check(n == 0, $sformatf("SF_TO_CNT[2] is %0d for a host that answered", n));
    rd_check(R_FM_IRQ_STATUS, 32'h1 << FM_SNP_TIMEOUT, 32'h1 << FM_SNP_TIMEOUT);
    pd_log::check(vif.irq_fm == 1, "irq_fm low with SNP_TIMEOUT pending");
    wr(R_FM_IRQ_STATUS, 32'h1 << FM_SNP_TIMEOUT);
    cycles(2);
    pd_log::check(vif.irq_fm == 0, "irq_fm high after clearing SNP_TIMEOUT");

    // the late answer is a protocol error carrying the snoop ID
    env.host[1].silent = 0;
    env.host[1].silent_ids.delete();
    env.host[1].respond(id, env.now);
    cycles(30);
    expect_perr(4, 1, int'(id));
    wr(R_FM_IRQ_STATUS, 32'h1 << FM_PROTO_ERR);
    wr(R_PORT_ERR, 32'hF);

    // the fabric manager resets the failed host
    env.host[1].reset_req = 1;
    cycles(20);
    env.host[1].release_req = 1;
    wait_port_up(1);
  end

  // a tick of zero turns the time-out off
  sf_tick(0);
  wr(R_SF_TO_CNT + 16'(4 * 1), 0);
  begin
    bit [34:0] k = shared_line(0);
    pd_txn w;
    int from;
    wait_done(rd_line(1, k));
    env.host[1].silent = 1;
    from = env.host[1].snp_key_log.size();
    w = wr_line(3, k);
    wait_snoop(1, k, from);
    cycles(5 * 64 * 4);
    pd_log::check(w.done_cycle < 0 && w.w_cycle < 0, "a write went on without an answer with the time-out off");
    env.host[1].silent = 0;
    env.host[1].failed = 0;
    foreach (env.host[1].silent_ids[i]) env.host[1].respond(env.host[1].silent_ids[i], env.now);
    env.host[1].silent_ids.delete();
    wait_done(w);
    sf_to_cnt(1, n);
    pd_log::check(n == 0, $sformatf("SF_TO_CNT[1] is %0d with the time-out off", n));
  end
  rd(R_FM_IRQ_STATUS, d);
  pd_log::check(!d[FM_SNP_TIMEOUT], "SNP_TIMEOUT raised with the time-out off");
  drain();
  sf_quiet_check(4'h2);
endtask

function bit [51:0] private_line(int h);
  repeat (200) begin
    bit [51:0] a = env.gen[h].pick_addr();
    int c;
    bit [39:0] axi;
    bit [10:0] pb;
    if (env.ref_model.route(h, a, c, axi, pb) == ST_OK && !env.ref_model.is_shared(pb)) return a;
  end
  pd_log::err($sformatf("host%0d: no private line found", h));
  return 0;
endfunction

// exactly one snoop credit leaves the host, and the ones it owes stay withheld
task give_snp_credit(int h);
  int owed = env.host[h].owe_snp;
  env.host[h].owe_snp = 1;
  env.host[h].hold_snp = 0;
  cycles(1);
  env.host[h].hold_snp = 1;
  env.host[h].owe_snp += owed;
endtask

// a host withholding snoop credits delays other hosts' writes to its lines, not its own requests
task t_sf_withhold_snp();
  env.host[1].buf_snp = 0;
  env.host[1].hold_snp = 1;
  start();
  sf_setup(2);
  for (int round = 0; round < 4; round++) begin
    bit [34:0] k = shared_line(round % 2);
    pd_txn w;
    pd_txn own[$];
    int from;
    longint ack;
    longint own_done = 0;
    wait_done(rd_line(1, k));
    from = env.host[1].snp_key_log.size();
    w = wr_line(2, k, round[0]);
    for (int i = 0; i < 40; i++) own.push_back(req(1, i % 3 == 0 ? OP_WR : OP_RD, private_line(1), rng.line()));
    wait_all(own, 3000);
    foreach (own[i]) if (own[i].done_cycle > own_done) own_done = own[i].done_cycle;
    pd_log::check(w.done_cycle < 0 && w.w_cycle < 0, "a write went on before the snooped host had a snoop credit");
    pd_log::check(snoops_of(1, k, from) == 0, "a snoop was sent without a credit");
    $display("round %0d: host 1 finished 40 own requests by %0d while host 2's write waited", round, own_done);

    // one credit lets the snoop go
    give_snp_credit(1);
    wait_snoop(1, k, from);
    wait_done(w);
    ack = ack_after(1, k, env.host[1].snp_cycle_log[snoop_index(1, k, from)]);
    pd_log::check(ack >= 0 && w.w_cycle > ack, "the write reached memory before the snoop was answered");
  end
  env.host[1].owe_snp += SRSP_CDT_TOTAL;
  env.host[1].hold_snp = 0;
  drain();
  sf_quiet_check();
endtask

// owner-may-hold: the owner is snooped by a sharer's write miss until it is cleared; sharing refusals
task t_sf_omh();
  bit [10:0] pb, pb2, pb3;
  bit [34:0] keys[$];
  bit [31:0] d;
  int from;
  pd_txn w, r;
  start();
  std_setup(2);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SHARE_DONE);

  // refusals of add sharer and clear owner-may-hold
  pb = alloc_pool();
  map_cmd(map_word(0, sh_hblk(0, 0), pb));
  commit();
  pb2 = alloc_pool();
  map_cmd(map_word(1, sh_hblk(1, 1), pb2, MAP_ADD_SHARER));
  commit();
  discard();
  map_cmd(map_word(0, sh_hblk(0, 1), pb, MAP_ADD_SHARER));
  commit();
  discard();
  map_cmd(map_word(1, std_hblk(1, 0), pb, MAP_ADD_SHARER));
  commit();
  discard();
  map_cmd(map_word(1, sh_hblk(1, 0), pb, MAP_ADD_SHARER));
  map_cmd(map_word(1, sh_hblk(1, 2), pb, MAP_ADD_SHARER));
  commit();
  discard();
  map_cmd(map_word(0, 11'd0, pb, MAP_CLEAR_OMH));
  commit();
  discard();

  // the owner takes copies while the block is private
  env.host[0].cache_blocks[pb] = 1;
  fresh_set(pb, 0, 4, keys);
  begin
    bit [34:0] k2[$];
    fresh_set(pb, 1, 4, k2);
    foreach (k2[i]) keys.push_back(k2[i]);
  end
  foreach (keys[i]) wait_done(rd_line(0, keys[i]));
  pd_log::check(env.host[0].cache.num() != 0, "the owner took no copy while the block was private");

  // add sharer with the drain held open by a read at memory
  env.mem[0].hold_ar = 1;
  env.mem[1].hold_ar = 1;
  r = req(0, OP_RD, env.gen[0].lines[0]);
  cycles(40);
  map_cmd(map_word(1, sh_hblk(1, 0), pb, MAP_ADD_SHARER));
  map_cmd(map_word(2, sh_hblk(2, 0), pb, MAP_ADD_SHARER));
  commit(0);
  rd(R_STATUS, d);
  pd_log::check(d[ST_RCFG_BUSY], "STATUS.RCFG_BUSY clear while a sharing change waits for its drain");
  wr(R_MAP_CMD, map_word(3, sh_hblk(3, 0), pb, MAP_ADD_SHARER), E_COMMIT);
  wr(R_COMMIT, 32'h1, E_COMMIT);
  w = req(1, OP_RD, env.ref_model.hpa_of(1, 0, {sh_hblk(1, 0), 27'h40}));
  cycles(100);
  pd_log::check(w.done_cycle >= 0, "a sharer's request before SHARE_DONE did not complete");
  env.mem[0].hold_ar = 0;
  env.mem[1].hold_ar = 0;
  wait_rcfg_done();
  rb_done(FM_SHARE_DONE, "two add sharers behind a read held at memory");
  rd_check(R_FM_IRQ_STATUS, 32'h1 << FM_SHARE_DONE, 32'h1 << FM_SHARE_DONE);
  wr(R_FM_IRQ_STATUS, 32'h1 << FM_SHARE_DONE);
  for (int h = 0; h < HOSTS; h++) std_traffic(h);
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd1, 1'b0, sh_hblk(1, 0)});
  rd_check(R_TBL_DATA0, {16'h0, env.ref_model.fwd_entry(1, sh_hblk(1, 0))}, 32'hFFFF);
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd0, 1'b0, sh_hblk(0, 0)});
  rd_check(R_TBL_DATA0, {16'h0, env.ref_model.fwd_entry(0, sh_hblk(0, 0))}, 32'hFFFF);
  wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, pb});
  begin
    bit [52:0] rv = env.ref_model.rev_entry(pb);
    rd_check(R_TBL_DATA0, rv[31:0]);
    rd_check(R_TBL_DATA1, {11'h0, rv[52:32]}, 32'h1F_FFFF);
  end

  // a sharer's write miss snoops the owner
  foreach (keys[i]) begin
    from = env.host[0].snp_key_log.size();
    w = wr_line(1 + i % 2, keys[i], i[0]);
    wait_done(w);
    pd_log::check(snoops_of(0, keys[i], from) != 0,
                  $sformatf("a sharer's write miss to line %h did not snoop the owner with owner-may-hold set", keys[i]));
  end

  // an allocation records the owner too
  fresh_set(pb, 0, 2, keys);
  wait_done(rd_line(2, keys[0]));
  from = env.host[0].snp_key_log.size();
  wait_done(wr_line(1, keys[0]));
  pd_log::check(snoops_of(0, keys[0], from) != 0, "an allocation with owner-may-hold did not record the owner");

  // the owner's own write miss snoops nobody
  begin
    int fr[HOSTS];
    for (int h = 0; h < HOSTS; h++) fr[h] = env.host[h].snp_key_log.size();
    wait_done(wr_line(0, keys[1]));
    cycles(50);
    for (int h = 0; h < HOSTS; h++)
      pd_log::check(snoops_of(h, keys[1], fr[h]) == 0, $sformatf("the owner's write miss snooped host %0d", h));
  end

  // cleared: a sharer's write miss no longer snoops the owner
  clear_omh(pb);
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd2, 1'b0, sh_hblk(2, 0)});
  rd_check(R_TBL_DATA0, {16'h0, env.ref_model.fwd_entry(2, sh_hblk(2, 0))}, 32'hFFFF);
  fresh_set(pb, 1, 4, keys);
  foreach (keys[i]) begin
    from = env.host[0].snp_key_log.size();
    wait_done(wr_line(1 + i % 2, keys[i]));
    pd_log::check(snoops_of(0, keys[i], from) == 0, "a sharer's write miss snooped the owner after clear owner-may-hold");
  end
  clear_omh(pb);
  discard();

  // a third block shared while traffic runs on the others
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 300, 0, 300, 500);
  pb3 = alloc_pool();
  map_cmd(map_word(3, sh_hblk(3, 3), pb3));
  commit();
  map_cmd(map_word(0, sh_hblk(0, 3), pb3, MAP_ADD_SHARER));
  commit();
  clear_omh(pb3);
  for (int h = 0; h < HOSTS; h++) std_traffic(h);
  cycles(3000);
  drain();
  sf_quiet_check();
endtask

// snoop responses that match no snoop sent and unanswered
task t_sf_bad_srsp();
  start();
  sf_setup(2);
  wr_fm_irq_enable();
  for (int round = 0; round < 4; round++) begin
    bit [34:0] k = shared_line(round % 2);
    pd_txn w;
    int f1, f2, i1, i2;
    bit [5:0] id1, id2;
    wait_all('{rd_line(1, k), rd_line(2, k)});
    f1 = env.host[1].snp_key_log.size();
    f2 = env.host[2].snp_key_log.size();
    snoop_delay(2, 200, 200);
    w = wr_line(3, k);
    wait_snoop(1, k, f1);
    wait_snoop(2, k, f2);
    i1 = snoop_index(1, k, f1);
    i2 = snoop_index(2, k, f2);
    id1 = env.host[1].snp_id_log[i1];
    id2 = env.host[2].snp_id_log[i2];

    // host 1 answers twice; host 0 answers host 2's snoop
    env.host[1].respond(id1, env.now + 60);
    env.host[0].respond(id2, env.now + 1);
    cycles(20);
    expect_perr(4, 0, int'(id2));
    cycles(80);
    expect_perr(4, 1, int'(id1));
    wait_done(w);
    pd_log::check(w.w_cycle > ack_after(2, k, 0), "the write went on after a foreign answer, before its own");
    snoop_delay(2, 0, 20);
  end
  rd_check(R_PORT_ERR, 32'h3, 32'hF);
  drain();
  sf_quiet_check();
endtask

// the scoreboard must see a copy left behind by a shared write and a snoop it cannot explain
task t_sf_selfcheck();
  bit [34:0] k;
  start();
  sf_setup(1);
  k = shared_line();
  wait_done(rd_line(1, k));
  pd_log::expecting = 1;
  pd_log::caught = 0;

  // host 3 pretends to hold the line without having read it
  env.host[3].cache[k] = env.ref_model.hist_last(k);
  wait_done(wr_line(2, k));
  pd_log::check_caught(1, "a stale copy at a shared write");
  env.host[3].cache.delete(k);

  // host 1 forgets its record, so the write's snoop to it is unexplained
  wait_done(rd_line(1, k));
  env.host[1].may_rec.delete(k);
  wait_done(wr_line(2, k));
  pd_log::check_caught(1, "a snoop to a line the host never read");
  pd_log::expecting = 0;
  drain();
  sf_quiet_check();
endtask

// all hosts on private and shared blocks with backpressure, errors, snoop delays and port resets
task t_sf_random();
  start();
  sf_setup(4, 2);
  backpressure(150, 20);
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].poison_pm = 5;
    env.mem[c].corr_pm = 20;
    env.mem[c].wr_err_pm = 10;
  end

  // a few lines every host hammers, and lines packed into a few sets for evictions
  for (int s = 0; s < 6; s++) begin
    bit [34:0] keys[$];
    fresh_set(sh_pool[s % 4], s % CHANS, s < 2 ? 3 : 11, keys);
    foreach (keys[i]) for (int h = 0; h < HOSTS; h++) env.gen[h].hot_lines.push_back(haddr(h, keys[i]));
  end
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 300, 10, 300, 800);
    env.gen[h].shr_pm = 500;
    env.gen[h].hot_pm = 250;
    env.gen[h].rsvd_pm = 3;
    env.host[h].delay_max = 10;
    snoop_delay(h, 0, 40);
  end
  for (int phase = 0; phase < 14; phase++) begin
    int h = int'(rng.below(HOSTS));
    cycles(1500 + int'(rng.below(1000)));
    case (rng.below(4))
      0: begin
        env.host[h].reset_req = 1;
        cycles(20 + int'(rng.below(200)));
        env.host[h].release_req = 1;
        wait_port_up(h);
      end
      1: begin
        env.host[h].hold_snp = 1;
        cycles(300 + int'(rng.below(500)));
        env.host[h].hold_snp = 0;
      end
      2: begin
        env.host[h].hold_dc = 1;
        env.host[(h + 1) % HOSTS].hold_ndc = 1;
        cycles(300);
        env.host[h].hold_dc = 0;
        env.host[(h + 1) % HOSTS].hold_ndc = 0;
      end
      default: snoop_delay(h, int'(rng.below(50)), 50 + int'(rng.below(300)));
    endcase
  end
  drain();
  pd_log::check(env.n_sh_wr_checked > 500 && env.n_sh_rd_checked > 1000,
                "too few shared reads and writes were checked");
  sf_quiet_check();
endtask

// pool throughput with half of each host's traffic on shared blocks, a figure without a target
task t_perf_shared_mix();
  longint d[5];
  longint tot;
  real tput;
  start();
  sf_setup(4, 8);
  for (int h = 0; h < HOSTS; h++) begin
    flood(h);
    env.gen[h].shr_pm = 500;
  end
  cycles(3000);
  count_lines(10000, d, tot);
  tput = real'(tot) / (2.0 * 10000.0);
  $display("FIGURE shared_mix_throughput %0.4f of two lines a cycle", tput);
  drain();
  sf_quiet_check();
endtask

localparam int FILTER_LINES = CHANS * SF_SETS * SF_WAYS;

// tracker entries in use, read over APB while tracker_watch is set
bit tracker_watch;
bit tracker_reading;
longint tracker_sum;
int tracker_reads;

task watch_tracker();
  tracker_sum = 0;
  tracker_reads = 0;
  while (tracker_watch) begin
    bit [31:0] d;
    rd(R_SF_STATUS, d);
    tracker_sum += longint'(d[6:0]);
    tracker_reads++;
  end
  tracker_reading = 0;
endtask

// Every host floods its own lines of one shared block, so nearly every read evicts a line recorded
// for one host. Owner-may-hold is cleared, because with it every line would also be recorded for the
// owner, and port 0 alone, at one snoop a cycle, would limit the evicting reads.
task t_sf_shared_flood();
  int lines = 1 << 18;
  bit [2:0] gran = 3'(rng.below(5));
  bit [10:0] pb;
  longint s[5];
  longint tot = 0;
  longint snoops = 0;
  int multi = 0;
  real tput;
  void'($value$plusargs("lines=%d", lines));
  keep_clean = 0;
  start();
  for (int h = 0; h < HOSTS; h++) set_dec(h, 0, std_dec(h));
  if (gran != 0) begin
    wr(R_CTRL, {29'h0, gran});
    env.ref_model.chan_gran = gran;
  end
  $display("CTRL.CHAN_GRAN %0d, %0d lines a host", gran, lines);
  qos_reset_check();

  // a dirty block added for host 0, or a free one with +clean_add
  pb = alloc_pool();
  if ($test$plusargs("clean_add")) begin
    backdoor_free(2048'(1) << pb);
    map_cmd(map_word(0, sh_hblk(0, 0), pb));
    commit();
  end else begin
    wr(R_FM_IRQ_ENABLE, 32'h1 << FM_DIRTY_ADD_DONE);
    map_cmd(map_word(0, sh_hblk(0, 0), pb));
    commit(0);
    check_rev_state(pb, BLK_SANITIZING);
    wait_rcfg_done();
    rb_done(FM_DIRTY_ADD_DONE, "dirty add");
    check_irq(FM_DIRTY_ADD_DONE);
  end

  // hosts 1 to 3 as sharers in one commit
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SHARE_DONE);
  for (int h = 1; h < HOSTS; h++) map_cmd(map_word(h, sh_hblk(h, 0), pb, MAP_ADD_SHARER));
  commit();
  rb_done(FM_SHARE_DONE, "add sharer");
  check_irq(FM_SHARE_DONE);
  clear_omh(pb);
  check_tables(pb);

  // host h on its own quarter of the block, answering snoops in the next cycle
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].clear();
    env.gen[h].add_region(0, {sh_hblk(h, 0), 27'(h << 25)}, longint'(lines), 1);
    snoop_delay(h, 0, 0);
    flood(h);
  end

  // The filter starts empty and evicts nothing until its sets are full, so the warmup starts once
  // the hosts have read twice as many lines as it holds.
  begin
    longint reads = env.n_sh_rd_checked;
    int n = 0;
    while (env.n_sh_rd_checked - reads < 2 * FILTER_LINES && n < 200000) begin
      cycles(100);
      n += 100;
    end
    pd_log::check(n < 200000, $sformatf("%0d shared reads in 200,000 cycles of flood", env.n_sh_rd_checked - reads));
    $display("[%0d] warmup starts after %0d cycles of flood", env.now, n);
  end
  cycles(3000);

  // lines and snoops over 10,000 cycles, tracker occupancy read alongside
  s = env.lines_by_host;
  tracker_watch = 1;
  tracker_reading = 1;
  fork
    watch_tracker();
  join_none
  for (int i = 0; i < 10000; i++) begin
    int n;
    cycles(1);
    n = $countones(vif.host_snp_vld);
    snoops += n;
    if (n >= 2) multi++;
  end
  tracker_watch = 0;
  while (tracker_reading) cycles(1);
  for (int i = 0; i < 5; i++) tot += env.lines_by_host[i] - s[i];
  tput = real'(tot) / (2.0 * 10000.0);
  $display("FIGURE shared_flood_snoops %0.4f a cycle, %0d cycles with snoops on two or more ports",
           real'(snoops) / 10000.0, multi);
  $display("FIGURE shared_flood_tracker %0.1f entries in use on average over %0d reads",
           real'(tracker_sum) / real'(tracker_reads), tracker_reads);
  perf("shared_flood_throughput_2to1", tput, 0.92, tput >= 0.92);
  drain();
  sf_quiet_check();
endtask
