// host block index of pool block pb for host h, as the reverse table holds it
function bit [10:0] hblk_of(int h, bit [10:0] pb);
  return env.ref_model.rev_hblk[pb][h];
endfunction

function bit [51:0] block_addr(int h, bit [10:0] pb, int line);
  return env.ref_model.hpa_of(h, 0, {hblk_of(h, pb), 21'(line), 6'h0});
endfunction

// traffic of every running host drops to 2% of cycles for the rest of a sanitize
function void thin_traffic();
  for (int h = 0; h < HOSTS; h++) if (env.gen[h].enable) env.gen[h].rate_pm = 20;
endfunction

// a release or dirty add reaches its sanitize after the drain and any sweep, so no host may hold
// a line of a released block, and the sanitize then runs for n cycles under watch
task wait_san_start(bit [10:0] pb, int n, longint limit = 400000);
  bit [31:0] st;
  longint t0 = env.now;
  longint asked;
  longint idle_at = -1;
  do begin
    cycles(40);
    asked = env.now;
    rd(R_SAN_STATUS, st);
    if (!(st[0] && st[26:16] == pb)) idle_at = asked;
  end while (!(st[0] && st[26:16] == pb) && env.now - t0 < limit);
  pd_log::check(st[0] && st[26:16] == pb, $sformatf("sanitize of pool block %0d never started", pb));
  $display("[%0d] sanitize of pool block %0d started %0d cycles after the commit", env.now, pb, env.now - t0);
  rb_san_start(pb, idle_at);
  if (env.ref_model.rev_state[pb] == BLK_RELEASING) begin
    for (int h = 0; h < HOSTS; h++) check_no_lines(h, pb, "release sweep");
    check_rev_state(pb, BLK_SANITIZING);
  end
  for (int i = 0; i < n; i += 5000) begin
    cycles(5000);
    san_progress();
  end
endtask

task release_block(bit [10:0] pb, bit wait_commit = 1);
  int o = int'(env.ref_model.rev_owner[pb]);
  map_cmd(map_word(o, hblk_of(o, pb), pb, MAP_RELEASE));
  commit(wait_commit);
endtask

task remove_sharer(int h, bit [10:0] pb, bit wait_commit = 1);
  map_cmd(map_word(h, hblk_of(h, pb), pb, MAP_REMOVE_SHARER));
  commit(wait_commit);
endtask

task check_rev_state(bit [10:0] pb, bit [2:0] st);
  wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, pb});
  rd_check(R_TBL_DATA0, {29'h0, st}, 32'h7);
endtask

task check_tables(bit [10:0] pb);
  bit [52:0] rv = env.ref_model.rev_entry(pb);
  wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, pb});
  rd_check(R_TBL_DATA0, rv[31:0]);
  rd_check(R_TBL_DATA1, {11'h0, rv[52:32]}, 32'h1F_FFFF);
  for (int h = 0; h < HOSTS; h++)
    if (rv[5+h]) begin
      wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'(h), 1'b0, hblk_of(h, pb)});
      rd_check(R_TBL_DATA0, {16'h0, env.ref_model.fwd_entry(h, hblk_of(h, pb))}, 32'hFFFF);
    end
endtask

task check_irq(int bit_index);
  rd_check(R_FM_IRQ_STATUS, 32'h1 << bit_index, 32'h1 << bit_index);
  wr(R_FM_IRQ_STATUS, 32'h1 << bit_index);
  rd_check(R_FM_IRQ_STATUS, 0, 32'h1 << bit_index);
endtask

// a free block for host h at the next unused host block index above the standard ones
function bit [10:0] next_hblk(int h);
  for (int i = 10; i < 22; i++) if (!env.ref_model.fwd_valid[h][std_hblk(h, 0) + 11'(i)]) return std_hblk(h, 0) + 11'(i);
  pd_log::err($sformatf("host%0d has no free host block index left", h));
  return 0;
endfunction

task add_owned(int h, output bit [10:0] pb);
  pb = alloc_pool();
  map_cmd(map_word(h, next_hblk(h), pb));
  commit();
endtask

// n lines of pool block pb written by host h, and their addresses
task fill_block(int h, bit [10:0] pb, int n, ref bit [51:0] addrs[$]);
  addrs.delete();
  for (int i = 0; i < n; i++) begin
    addrs.push_back(block_addr(h, pb, int'(rng.below(BLOCK_LINES))));
    void'(req(h, OP_WR, addrs[i], rng.line()));
  end
  drain();
endtask

// a host's reads of a block that was sanitized return zeros
task read_zeros(int h, bit [10:0] pb, bit [51:0] addrs[$]);
  bit [511:0] zero = '0;
  pd_txn ts[$];
  foreach (addrs[i]) ts.push_back(req(h, OP_RD, addrs[i]));
  for (int i = 0; i < 32; i++) ts.push_back(req(h, OP_RD, block_addr(h, pb, int'(rng.below(BLOCK_LINES)))));
  drain();
  foreach (ts[i])
    pd_log::check(ts[i].done_cycle >= 0 && ts[i].exp_dc && ts[i].exp_data == zero,
                  $sformatf("host%0d read of %h in a sanitized block did not end in zeros", h, ts[i].addr));
endtask

// a dirty block holding host 0's data goes to host 1, which reads zeros after about 2.1 million cycles
task t_dirty_reuse();
  bit [51:0] a[$];
  bit [37:0] dpa[$];
  bit [10:0] pb;
  pd_txn early[$];
  start();
  std_setup(1);
  for (int i = 0; i < 32; i++) begin
    bit [37:0] x;
    a.push_back(env.gen[0].lines[i] & ~52'h3F);
    void'(env.ref_model.decode(0, a[i], x));
    dpa.push_back(x);
    void'(req(0, OP_WR, a[i], rng.line()));
  end
  drain();
  pb = layout[0][10:0];

  global_reset();
  wait_init(0);
  check_rev_state(pb, BLK_DIRTY);
  bg_enable();
  set_dec(1, 0, std_dec(1));
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_DIRTY_ADD_DONE);
  map_cmd(map_word(1, std_hblk(1, 0), pb));
  commit(0);
  check_rev_state(pb, BLK_SANITIZING);

  // no access before the sanitize ends
  cycles(5000);
  foreach (dpa[i]) if (i < 8) early.push_back(req(1, OP_RD, env.ref_model.hpa_of(1, 0, {std_hblk(1, 0), dpa[i][26:0]})));
  drain();
  foreach (early[i]) pd_log::check(early[i].exp_status == ST_ACC_ERR, "read of a block being sanitized expected to succeed");
  san_progress();
  wait_rcfg_done();
  rb_done(FM_DIRTY_ADD_DONE, "dirty add");
  check_tables(pb);
  foreach (dpa[i]) void'(req(1, OP_RD, env.ref_model.hpa_of(1, 0, {std_hblk(1, 0), dpa[i][26:0]})));
  drain();
  begin
    bit [51:0] none[$];
    std_traffic(1);
    read_zeros(1, pb, none);
  end
endtask

// rst_n while a dirty block is sanitized leaves it dirty, and adding it again starts over
task t_san_rst();
  bit [10:0] pb;
  bit [31:0] d;
  bit [51:0] a[$];
  start();
  std_setup(1);
  pb = layout[0][10:0];
  fill_block(0, pb, 16, a);

  global_reset();
  wait_init(0);
  bg_enable();
  set_dec(1, 0, std_dec(1));
  map_cmd(map_word(1, std_hblk(1, 0), pb));
  commit(0);
  cycles(20000 + int'(rng.below(20000)));
  san_progress();
  rd(R_SAN_ACKED, d);
  pd_log::check(d > 1000, $sformatf("only %0d zero writes acknowledged before rst_n", d));
  $display("[%0d] rst_n with %0d lines of pool block %0d zeroed", env.now, d, pb);
  global_reset(12);
  wait_init(0);
  check_rev_state(pb, BLK_DIRTY);
  rd_check(R_SAN_STATUS, 0, 32'h1);
  rd_check(R_SAN_SENT, 0, 32'h3F_FFFF);
  rd_check(R_SAN_ACKED, 0, 32'h3F_FFFF);
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd1, 1'b0, std_hblk(1, 0)});
  rd_check(R_TBL_DATA0, 0, 32'h3FFF);

  // nothing more is written until the block is added again, and then every line once more
  cycles(3000);
  bg_enable();
  set_dec(1, 0, std_dec(1));
  map_cmd(map_word(1, std_hblk(1, 0), pb));
  commit(0);
  check_rev_state(pb, BLK_SANITIZING);
  cycles(20000);
  san_progress();
  rd(R_SAN_SENT, d);
  pd_log::check(d > 1000 && d < 40000, $sformatf("SAN_SENT %0d after the second start", d));
  global_reset(12);
  wait_init(0);
  check_rev_state(pb, BLK_DIRTY);
endtask

// writes in flight when a private block is released each complete once, and the next owner reads zeros
task t_release_inflight();
  bit [10:0] pb;
  bit [51:0] a[$];
  pd_txn wr_ts[$];
  pd_txn late[$];
  start();
  std_setup(2);
  bg_enable();
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE);

  // host 1 is guaranteed a grant in every four cycles, which stretches the sanitize bound
  wr(hreg(1, O_QOS_GUAR_INT), 32'h400);
  wr(hreg(1, O_QOS_GUAR_LIM), 32'h1000);
  pb = layout[0][10:0];
  for (int h = 1; h < HOSTS; h++) traffic(h, 600, 250, 10, 500, 300);
  fill_block(0, pb, 32, a);
  for (int h = 1; h < HOSTS; h++) traffic(h, 600, 250, 10, 500, 300);

  // slow write responses keep the writes at memory across the commit
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 1500;
  foreach (a[i]) begin
    wr_ts.push_back(req(0, i % 3 == 0 ? OP_PWR : OP_WR, a[i], rng.line(), rng.next()));
    if (i % 4 == 0) void'(req(0, OP_RD, a[i]));
  end
  cycles(300);
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 120;
  begin
    int n = 0;
    foreach (wr_ts[i]) if (wr_ts[i].axi_seen && !wr_ts[i].resp_seen) n++;
    $display("[%0d] release with %0d of %0d writes at memory", env.now, n, wr_ts.size());
    pd_log::check(n >= 8, "too few writes at memory when the release starts");
  end
  fork
    release_block(pb);
    begin
      // requests of the releasing block while it drains and after
      for (int i = 0; i < 40; i++) begin
        cycles(25);
        late.push_back(req(0, i % 2 != 0 ? OP_RD : OP_WR, a[i % a.size()], rng.line()));
      end
      cycles(20000);
      thin_traffic();
    end
  join
  drain();
  foreach (wr_ts[i])
    pd_log::check(wr_ts[i].done_cycle >= 0 && (wr_ts[i].refused || wr_ts[i].axi_seen),
                  $sformatf("write tag %h in flight at the release has no single outcome", wr_ts[i].tag));
  begin
    int n = 0;
    foreach (late[i]) if (!late[i].either && late[i].exp_status == ST_ACC_ERR) n++;
    pd_log::check(n > 10, $sformatf("only %0d requests sent after the release took effect", n));
  end
  rb_done(FM_RELEASE_DONE, "release with writes in flight");
  check_irq(FM_RELEASE_DONE);
  check_tables(pb);
  $display("writes in flight %0d, requests cut off and refused %0d of %0d", wr_ts.size(), env.n_either_refused,
           env.n_either_done);

  // the next owner reads zeros at the lines host 0 wrote
  map_cmd(map_word(2, next_hblk(2), pb));
  commit();
  std_traffic(2);
  begin
    bit [51:0] b[$];
    bit [37:0] x;
    foreach (a[i]) begin
      void'(env.ref_model.decode(0, a[i], x));
      b.push_back(block_addr(2, pb, int'(x[26:6])));
    end
    read_zeros(2, pb, b);
  end
  for (int h = 1; h < HOSTS; h++) traffic(h, 600, 250, 10, 500, 300);
  cycles(2000);
endtask

// a shared block is released while writes of it wait for slow snoop answers
task t_release_snoop();
  bit [10:0] pb;
  bit [34:0] keys[$];
  pd_txn ws[$];
  int owner;
  bit [10:0] owner_hblk;
  start();
  sf_setup(1, 1);
  bg_enable();
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE);
  pb = sh_pool[0];
  owner = int'(env.ref_model.rev_owner[pb]);
  owner_hblk = hblk_of(owner, pb);
  fresh_set(pb, 0, 6, keys);
  begin
    bit [34:0] more[$];
    fresh_set(pb, 1, 6, more);
    foreach (more[i]) keys.push_back(more[i]);
  end

  // every host holds every line, and hosts 2 and 3 answer snoops late
  foreach (keys[i]) for (int h = 0; h < HOSTS; h++) void'(rd_line(h, keys[i]));
  drain();
  snoop_delay(2, 400, 900);
  snoop_delay(3, 600, 1200);
  foreach (keys[i]) if (i % 2 == 0) ws.push_back(wr_line(i % 4 < 2 ? 0 : 1, keys[i], i % 3 == 0));
  cycles(150);
  pd_log::check(env.host[2].snp_pending.num() + env.host[3].snp_pending.num() != 0,
                "no snoop of the block outstanding when the release starts");
  release_block(pb, 0);
  wait_san_start(pb, 30000);
  foreach (ws[i]) pd_log::check(ws[i].done_cycle >= 0, $sformatf("write tag %h of the released block never completed", ws[i].tag));
  for (int h = 0; h < HOSTS; h++) void'(req(h, OP_RD, env.ref_model.hpa_of(h, 0, {sh_hblk(h, 0), 27'h40})));
  drain();
  sf_quiet_check();
  release_to_done(pb, owner, owner_hblk, "release with snoops open");
endtask

// a port resets while a shared block it uses is released under traffic
task t_release_port_reset();
  bit [10:0] pb;
  bit [34:0] keys[$];
  int victim;
  int offset;
  int owner;
  bit [10:0] owner_hblk;
  start();
  sf_setup(1, 2);
  bg_enable();
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE | 32'h1 << FM_PORT_READY);
  pb = sh_pool[0];
  owner = int'(env.ref_model.rev_owner[pb]);
  owner_hblk = hblk_of(owner, pb);
  fresh_set(pb, int'(rng.below(CHANS)), 8, keys);
  foreach (keys[i]) for (int h = 0; h < HOSTS; h++) void'(rd_line(h, keys[i]));
  drain();
  victim = 1 + int'(rng.below(HOSTS - 1));
  snoop_delay(victim, 200, 600);
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 250, 10, 300, 600);
    env.gen[h].shr_pm = 500;
    foreach (keys[i]) env.gen[h].hot_lines.push_back(haddr(h, keys[i]));
    env.gen[h].hot_pm = 200;
  end
  cycles(2000);
  offset = int'(rng.below(400));
  $display("[%0d] port %0d resets %0d cycles into the release", env.now, victim, offset);
  fork
    begin
      release_block(pb, 0);
      wait_san_start(pb, 20000);
    end
    begin
      cycles(offset);
      env.host[victim].reset_req = 1;
      cycles(50 + int'(rng.below(300)));
      env.host[victim].release_req = 1;
      wait_port_up(victim);
    end
  join
  for (int h = 0; h < HOSTS; h++) begin
    std_traffic(h);
    env.gen[h].hot_lines.delete();
    env.gen[h].hot_pm = 0;
    snoop_delay(h, 0, 20);
  end

  // the port that was reset reaches the released block no more
  foreach (keys[i]) if (i < 4) void'(req(victim, OP_RD, env.ref_model.hpa_of(victim, 0, {sh_hblk(victim, 0), 21'(i), 6'h0})));
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 500, 600);
  cycles(3000);

  // The port-ready event raised irq_fm during the release, so it is cleared and left disabled to
  // leave the next rise to RELEASE_DONE.
  if ($test$plusargs("to_done")) begin
    rd_check(R_FM_IRQ_STATUS, 32'h1 << FM_PORT_READY, 32'h1 << FM_PORT_READY | 32'h1 << FM_RELEASE_DONE);
    wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE);
    rb_quiet();
    rb_rises.delete();
    release_to_done(pb, owner, owner_hblk, "release beside a port reset");
  end
  drain();
  sf_quiet_check();
endtask

// a sharer is removed while its reads of the block wait in its request buffer behind its regulator
task t_unshare_regulated();
  bit [10:0] pb;
  bit [34:0] keys[$];
  pd_txn held[$];
  pd_txn after[$];
  bit [51:0] addr1[$];
  bit [31:0] d;
  int from;
  start();
  sf_setup(1, 2);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_UNSHARE_DONE);
  pb = sh_pool[0];
  fresh_set(pb, 0, 4, keys);
  begin
    bit [34:0] more[$];
    fresh_set(pb, 1, 4, more);
    foreach (more[i]) keys.push_back(more[i]);
  end
  for (int h = 0; h < HOSTS; h++) if (h != 1) traffic(h, 600, 250, 10, 500, 400);

  // one grant every 128 cycles for host 1
  wr(hreg(1, O_QOS_SUST_INT), 32'h8000);
  cycles(20);
  from = env.host[1].snp_key_log.size();
  foreach (keys[i]) begin
    addr1.push_back(haddr(1, keys[i]));
    held.push_back(rd_line(1, keys[i]));
  end
  cycles(60);
  remove_sharer(1, pb, 0);
  rd(R_STATUS, d);
  pd_log::check(d[ST_RCFG_BUSY], "RCFG_BUSY clear while the removed sharer's reads wait behind its regulator");
  wr(R_MAP_CMD, map_word(2, sh_hblk(2, 0), pb, MAP_REMOVE_SHARER), E_COMMIT);
  for (int i = 0; i < 4; i++) after.push_back(req(1, OP_RD, addr1[i]));
  wait_rcfg_done();
  foreach (held[i])
    pd_log::check(held[i].done_cycle >= 0 && !held[i].refused,
                  $sformatf("read tag %h mapped before the removal did not complete with data", held[i].tag));
  foreach (after[i]) pd_log::check(after[i].exp_status == ST_ACC_ERR, "read after the removal expected to succeed");
  foreach (keys[i])
    pd_log::check(snoops_of(1, keys[i], from) != 0, $sformatf("removed sharer never snooped for line %h it read", keys[i]));
  rb_done(FM_UNSHARE_DONE, "remove sharer behind a regulator");
  pd_log::check(rb_checked == 1 && rb_no_figure == 0, "the removal under traffic was not checked against its bound");
  check_irq(FM_UNSHARE_DONE);
  check_tables(pb);
  wr(hreg(1, O_QOS_SUST_INT), 0);

  // the owner and the other sharers go on, and a write snoops nobody at host 1
  from = env.host[1].snp_key_log.size();
  for (int h = 0; h < HOSTS; h++) std_traffic(h);
  foreach (keys[i]) void'(wr_line(i % 2 == 0 ? 0 : 2, keys[i]));
  drain();
  foreach (keys[i]) pd_log::check(snoops_of(1, keys[i], from) == 0, "removed sharer snooped after its removal");
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 500, 400);
  cycles(3000);
  drain();
  sf_quiet_check();
endtask

// every sharer leaves one by one, and the block is the owner's alone afterwards
task t_unshare_last();
  bit [10:0] pb;
  bit [34:0] keys[$];
  start();
  sf_setup(1, 2);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_UNSHARE_DONE);
  pb = sh_pool[0];
  fresh_set(pb, int'(rng.below(CHANS)), 6, keys);
  foreach (keys[i]) for (int h = 0; h < HOSTS; h++) void'(rd_line(h, keys[i]));
  drain();
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 250, 10, 500, 500);
    env.gen[h].shr_pm = 600;
  end
  for (int h = 1; h < HOSTS; h++) begin
    cycles(1500);
    remove_sharer(h, pb);
    rb_done(FM_UNSHARE_DONE, $sformatf("host %0d leaves under traffic", h));
    check_irq(FM_UNSHARE_DONE);
    check_tables(pb);
    for (int k = 0; k < HOSTS; k++) std_traffic(k);
  end
  pd_log::check(env.ref_model.rev_state[pb] == BLK_OWNED, "model does not hold the block as owned");
  cycles(3000);
  drain();

  // and with no traffic beside it: host 1 shares the block again and leaves it
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_UNSHARE_DONE | 32'h1 << FM_SHARE_DONE);
  rb_quiet();
  add_sharer(1, sh_hblk(1, 0), pb);
  rb_done(FM_SHARE_DONE, "host 1 shares the block again");
  foreach (keys[i]) for (int h = 0; h < 2; h++) void'(rd_line(h, keys[i]));
  drain();
  rb_quiet();
  remove_sharer(1, pb);
  rb_done(FM_UNSHARE_DONE, "the last sharer leaves with no traffic");
  check_tables(pb);
  pd_log::check(rb_checked == 5 && rb_no_figure == 0, "a removal or share was not checked against its bound");

  // A removal while evictions and writes of lines that other hosts hold keep the tracker full. Each
  // hot set holds twice as many lines as it has ways. The sweep finds no free entry, takes priority
  // over the hosts and keeps its bound.
  begin
    bit [34:0] hot[$];
    bit [31:0] d;
    int fullest = 0;
    for (int h = 1; h < HOSTS; h++) map_cmd(map_word(h, sh_hblk(h, 0), pb, MAP_ADD_SHARER));
    commit();
    for (int c = 0; c < CHANS; c++)
      for (int k = 0; k < 4; k++) begin
        bit [34:0] more[$];
        fresh_set(pb, c, 16, more);
        foreach (more[i]) hot.push_back(more[i]);
      end
    foreach (hot[i]) for (int h = 0; h < HOSTS; h++) void'(rd_line(h, hot[i]));
    drain();
    for (int h = 0; h < HOSTS; h++) begin
      snoop_delay(h, 800, 1600);
      traffic(h, 500, 250, 0, 0, 1000);
      foreach (hot[i]) env.gen[h].hot_lines.push_back(haddr(h, hot[i]));
      env.gen[h].hot_pm = 900;
    end
    for (int i = 0; i < 40; i++) begin
      cycles(100);
      rd(R_SF_STATUS, d);
      if (int'(d[6:0]) > fullest) fullest = int'(d[6:0]);
    end
    $display("[%0d] at most %0d tracker entries in use before the removal", env.now, fullest);
    pd_log::check(fullest >= SF_TRK_ENTRIES - 1, $sformatf("the writes held only %0d tracker entries", fullest));

    // lines that only host 2 reads, spread over the filter, give the sweep steps that need entries
    for (int i = 0; i < 512; i++) void'(req(2, OP_RD, block_addr(2, pb, int'(rng.below(BLOCK_LINES)))));
    cycles(4000);
    rb_quiet();
    remove_sharer(2, pb);
    rb_done(FM_UNSHARE_DONE, "host 2 leaves while the tracker is full");
    check_irq(FM_UNSHARE_DONE);
    for (int h = 0; h < HOSTS; h++) begin
      std_traffic(h);
      snoop_delay(h, 0, 20);
    end
    drain();
    check_tables(pb);
    pd_log::check(rb_checked == 6 && rb_no_figure == 0, "the removal beside a full tracker was not checked");
  end
  sf_quiet_check();
endtask

// blocks added, shared, unshared and released while every host runs random traffic
task t_rcfg_random();
  bit [10:0] shared_blocks[$];
  bit [10:0] owned_blocks[$];
  start();
  sf_setup(2, 2);
  bg_enable();
  backpressure(100, 10);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_RELEASE_DONE | 32'h1 << FM_UNSHARE_DONE | 32'h1 << FM_SHARE_DONE);
  shared_blocks = sh_pool;
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 300, 10, 300, 700);
    env.gen[h].shr_pm = 500;
    env.host[h].delay_max = 8;
    snoop_delay(h, 0, 60);
  end
  for (int phase = 0; phase < 12; phase++) begin
    int h = int'(rng.below(HOSTS));
    cycles(1000 + int'(rng.below(1500)));
    case (rng.below(4))
      0: begin
        bit [10:0] pb;
        rcfg_measure(FM_COMMIT_DONE);
        add_owned(h, pb);
        rb_done(FM_COMMIT_DONE, $sformatf("phase %0d: add owned", phase));
        owned_blocks.push_back(pb);
        $display("[%0d] phase %0d: host %0d owns pool block %0d", env.now, phase, h, pb);
      end
      1: begin
        bit [10:0] cands[$];
        bit [10:0] pb;
        for (int b = 0; b < 2048; b++)
          if (env.ref_model.rev_state[b] inside {BLK_OWNED, BLK_SHARED} && !env.ref_model.rev_hvalid[b][h])
            cands.push_back(11'(b));
        if (cands.size() == 0) continue;
        pb = cands[rng.below(cands.size())];
        rcfg_measure(FM_SHARE_DONE);
        map_cmd(map_word(h, next_hblk(h), pb, MAP_ADD_SHARER));
        commit();
        rb_done(FM_SHARE_DONE, $sformatf("phase %0d: add sharer", phase));
        $display("[%0d] phase %0d: host %0d shares pool block %0d", env.now, phase, h, pb);
      end
      2: begin
        bit [10:0] cands[$];
        bit [10:0] pb;
        for (int b = 0; b < 2048; b++)
          if (env.ref_model.rev_state[b] == BLK_SHARED && env.ref_model.rev_hvalid[b][h] &&
              int'(env.ref_model.rev_owner[b]) != h)
            cands.push_back(11'(b));
        if (cands.size() == 0) continue;
        pb = cands[rng.below(cands.size())];
        rcfg_measure(FM_UNSHARE_DONE);
        remove_sharer(h, pb);
        rb_done(FM_UNSHARE_DONE, $sformatf("phase %0d: remove sharer", phase));
        $display("[%0d] phase %0d: host %0d leaves pool block %0d", env.now, phase, h, pb);
      end
      default: begin
        bit [10:0] pb;
        for (int b = 0; b < 2048; b++)
          if (env.ref_model.rev_state[b] == BLK_SHARED && env.ref_model.fwd_omh[env.ref_model.rev_owner[b]][hblk_of(int'(env.ref_model.rev_owner[b]), 11'(b))]) begin
            pb = 11'(b);
            rcfg_measure(FM_COMMIT_DONE);
            clear_omh(pb);
            rb_done(FM_COMMIT_DONE, $sformatf("phase %0d: clear owner-may-hold", phase));
            $display("[%0d] phase %0d: owner-may-hold of pool block %0d cleared", env.now, phase, pb);
            break;
          end
      end
    endcase
    for (int k = 0; k < HOSTS; k++) std_traffic(k);
  end

  // one release under traffic, watched up to its sweep and into its sanitize
  begin
    bit [10:0] cands[$];
    bit [10:0] pb;
    int owner;
    bit [10:0] owner_hblk;
    for (int b = 0; b < 2048; b++) if (env.ref_model.rev_state[b] inside {BLK_OWNED, BLK_SHARED}) cands.push_back(11'(b));
    pb = cands[rng.below(cands.size())];
    owner = int'(env.ref_model.rev_owner[pb]);
    owner_hblk = hblk_of(owner, pb);
    $display("[%0d] release of pool block %0d (state %0d)", env.now, pb, env.ref_model.rev_state[pb]);
    if ($test$plusargs("to_done")) rcfg_measure(FM_RELEASE_DONE);
    release_block(pb, 0);
    wait_san_start(pb, 20000);
    for (int h = 0; h < HOSTS; h++) std_traffic(h);
    cycles(3000);
    release_to_done(pb, owner, owner_hblk, "release under random traffic");
  end
  drain();
  $display("requests cut off by a commit %0d, of which refused %0d", env.n_either_done, env.n_either_refused);
  $display("completion bounds checked %0d, commands with no bound in the specification %0d", rb_checked, rb_no_figure);
  pd_log::check(rb_checked > 0 && rb_no_figure == 0, "a command of the random reconfiguration had no bound checked");
  sf_quiet_check();
endtask

// the done source of the next command alone is enabled, with irq_fm low
task rcfg_measure(int src);
  wr(R_FM_IRQ_ENABLE, 32'h1 << src);
  rb_quiet();
endtask

// the environment must see each fault of a sanitize or a cut-off that the design could make
task t_rcfg_selfcheck();
  bit [10:0] pb;
  bit [10:0] pb2;
  int c;
  bit [39:0] axi;
  bit [39:0] axi2;
  bit [51:0] a;
  pd_txn t;
  string e;
  start();
  std_setup(1);
  pb = layout[0][10:0];
  a = block_addr(0, pb, 5);
  void'(env.ref_model.route(0, a, c, axi, pb2));
  axi2 = axi + 40'h40;
  pd_log::expecting = 1;
  pd_log::caught = 0;

  // zero writes outside a sanitize and twice to one line
  void'(env.on_w(c, 8'h0, axi, '0, '1, env.now));
  pd_log::check_caught(1, "a zero write outside a sanitize");
  env.ref_model.san_begin(pb);
  void'(env.on_w(c, 8'h0, axi, '0, '1, env.now));
  void'(env.on_w(c, 8'h0, axi, '0, '1, env.now));
  pd_log::check_caught(1, "a line zeroed twice in one sanitize");
  e = env.ref_model.san_end(pb);
  if (e != "") pd_log::err(e);
  pd_log::check_caught(1, "a sanitize that ended short");

  // a zero write while a host read of the block is at memory, then the read reaching AXI late
  for (int i = 0; i < CHANS; i++) env.mem[i].latency = 400;
  t = req(0, OP_RD, a);
  while (!t.axi_seen) cycles(1);
  env.ref_model.san_begin(pb);
  void'(env.on_w(c, 8'h0, axi2, '0, '1, env.now));
  pd_log::check_caught(1, "a sanitize before the drain");
  void'(req(0, OP_RD, a + 52'h80));
  drain();
  pd_log::check_caught(1, "a host access after the sanitize started");
  void'(env.ref_model.san_end(pb));
  for (int i = 0; i < CHANS; i++) env.mem[i].latency = 120;

  // a copy left behind by a sweep
  env.host[1].cache[pd_ref::key_of(c, axi)] = 0;
  check_no_lines(1, pb, "release");
  env.host[1].cache.delete(pd_ref::key_of(c, axi));
  pd_log::check_caught(1, "a copy kept after a release");
  pd_log::expecting = 0;
  drain();
endtask

// a sharer's decoder cannot move while it maps the block, but after remove sharer it can, and the
// host is snooped at its old address by the sweep and reaches the lines at the new one
task t_dec_move();
  bit [10:0] pb;
  bit [34:0] keys[$];
  bit [51:0] old_addr[$];
  pd_dec_t d1;
  pd_dec_t moved;
  int from;
  start();
  std_setup(2);
  d1 = '0;
  d1.en = 1;
  d1.base = 24'h800;
  d1.size = 1;
  d1.ways = 3'd1;
  d1.gran = 3'd2;
  d1.dbase = 10'h100;
  set_dec(1, 1, d1);
  commit();
  pb = alloc_pool();
  map_cmd(map_word(0, next_hblk(0), pb));
  commit();
  map_cmd(map_word(1, 11'h200, pb, MAP_ADD_SHARER));
  commit();
  clear_omh(pb);
  for (int h = 0; h < HOSTS; h++) std_traffic(h);
  fresh_set(pb, 0, 4, keys);
  begin
    bit [34:0] more[$];
    fresh_set(pb, 1, 4, more);
    foreach (more[i]) keys.push_back(more[i]);
  end
  foreach (keys[i]) begin
    old_addr.push_back(haddr(1, keys[i]));
    void'(rd_line(1, keys[i]));
    void'(rd_line(0, keys[i]));
  end
  drain();

  // refused with the decoder's number while host 1 holds the lines
  moved = d1;
  moved.base = 24'h900;
  moved.gran = 3'd3;
  set_dec(1, 1, moved);
  commit();
  set_dec(1, 1, d1);
  foreach (keys[i]) void'(rd_line(1, keys[i]));
  drain();

  // the last sharer leaves: host 1 is snooped at the old addresses
  from = env.host[1].snp_key_log.size();
  remove_sharer(1, pb);
  foreach (keys[i])
    pd_log::check(snoops_of(1, keys[i], from) != 0, $sformatf("host1 not snooped for line %h before the move", keys[i]));
  pd_log::check(env.ref_model.rev_state[pb] == BLK_OWNED, "model does not hold the block as owned");
  check_tables(pb);

  // the move goes through now, old addresses miss, and new ones reach the lines once shared again
  set_dec(1, 1, moved);
  commit();
  foreach (old_addr[i]) void'(req(1, OP_RD, old_addr[i]));
  drain();
  map_cmd(map_word(1, 11'h200, pb, MAP_ADD_SHARER));
  commit();
  clear_omh(pb);
  for (int h = 0; h < HOSTS; h++) std_traffic(h);
  foreach (keys[i]) begin
    pd_log::check(haddr(1, keys[i]) != old_addr[i], "moved decoder gives the old address");
    void'(rd_line(1, keys[i]));
  end
  drain();
  from = env.host[1].snp_key_log.size();
  foreach (keys[i]) void'(wr_line(0, keys[i]));
  drain();
  foreach (keys[i])
    pd_log::check(snoops_of(1, keys[i], from) != 0, $sformatf("host1 not snooped at its new address for line %h", keys[i]));
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 500, 500);
  cycles(3000);
  drain();
  sf_quiet_check();
endtask

// the zero writes of a sanitize take the share its regulator and guarantee give while every host
// floods, and the sanitize is cut short by rst_n once measured
task t_san_share();
  longint d[5];
  longint tot;
  longint z0;
  real share;
  bit [10:0] pb;
  keep_clean = 0;
  start();
  pb = alloc_pool();
  backdoor_free(~(2048'(1) << pb));
  std_setup(8);
  bg_enable();

  // one zero write every 4.0 cycles, with a tolerance so that late grants are made up
  wr(R_BG_BASE + O_QOS_SUST_INT, 32'h0400);
  wr(R_BG_BASE + O_QOS_SUST_TOL, 32'h8000);
  wr(R_BG_BASE + O_QOS_GUAR_INT, 32'h0400);
  wr(R_BG_BASE + O_QOS_GUAR_LIM, 32'h8000);
  for (int h = 0; h < HOSTS; h++) flood(h);
  cycles(2000);
  map_cmd(map_word(0, next_hblk(0), pb));
  commit(0);
  cycles(5000);
  z0 = env.n_san_w;
  count_lines(20000, d, tot);
  share = real'(env.n_san_w - z0) / 20000.0 * 4.0;
  $display("zero writes %0d, host lines %0d in 20,000 cycles", env.n_san_w - z0, tot - d[4]);
  perf("sanitize_share_of_programmed", share, 0.97, share >= 0.97 && share <= 1.03);
  san_progress();
  stop_traffic();
  global_reset(12);
  wait_init(0);
  check_rev_state(pb, BLK_DIRTY);
endtask

// error logs read as software reads them: the status bit is cleared, then each head is read and popped.
// A log that held entries before the clear must have had its status bit and interrupt output set, and
// no interrupt source is masked.
task log_read_all(int g, output int n);
  pd_err_rec r;
  bit [31:0] head;
  bit [31:0] st;
  bit [15:0] st_addr = g == LOG_FM ? R_FM_IRQ_STATUS : hreg(g, O_HOST_IRQ_STATUS);
  bit [31:0] st_bit = g == LOG_FM ? 32'h1 << FM_ERRLOG : 32'h1;
  bit line;
  int held;
  n = 0;
  log_head(g, r, head, 1);
  held = int'(head[15:12]);
  pd_log::check(head[31:16] == 0, $sformatf("log %0d: OVERFLOW %0d, the test drains too rarely", g, head[31:16]));
  if (head[31:16] != 0) wr(log_base(g) + 16'hC, 32'h2);
  rd(st_addr, st);
  line = g == LOG_FM ? vif.irq_fm : vif.irq_host[g];
  if (held != 0)
    pd_log::check((st & st_bit) != 0 && line,
                  $sformatf("log %0d: %0d entries held with the ERRLOG status %0d and interrupt %0d", g, held,
                            (st & st_bit) != 0, line));
  wr(st_addr, st_bit);
  for (int i = 0; i < 64; i++) begin
    log_head(g, r, head, 1);
    if (!head[0]) break;
    env.err_ref.seen_entry(g, r);
    wr(log_base(g) + 16'hC, 32'h1);
    n++;
  end
  pd_log::check(!head[0] && head[15:12] == 0, $sformatf("log %0d: head %h after every entry was popped", g, head));
endtask

longint drained_at;

task logs_read_all(output int n);
  longint from = env.now;
  n = 0;
  for (int g = 0; g <= LOG_FM; g++) begin
    int k;
    log_read_all(g, k);
    n += k;
  end
  drained_at = from;
endtask

// cycles spent reading the logs every few hundred cycles
task cycles_draining(int n, int every = 400);
  longint stop_at = env.now + longint'(n);
  while (env.now < stop_at) begin
    int k;
    cycles(every);
    logs_read_all(k);
  end
endtask

// everything routed and read, then every entry and event against the routing model
task route_verdict(string what, int min_events);
  string errs[$];
  int bad;
  int n;
  int amb = 0;
  int to_hosts = 0;
  cycles(env.err_ref.route_bound + 100);
  logs_read_all(n);
  bad = env.err_ref.route_check(errs, drained_at);
  foreach (errs[i]) if (i < 30) pd_log::err(errs[i]);
  foreach (env.err_ref.ev_list[i]) begin
    pd_err_event e = env.err_ref.ev_list[i];
    if (e.cand_hosts.size() > 1) amb++;
    if (e.got != 0) to_hosts++;
    if (!e.checked) pd_log::err($sformatf("%s: event %0d of cycle %0d left unchecked", what, e.seq, e.cycle));
  end
  pd_log::check(bad == 0, $sformatf("%s: %0d routing faults", what, bad));
  pd_log::check(env.err_ref.ev_list.size() >= min_events,
                $sformatf("%s: %0d error events, at least %0d expected", what, env.err_ref.ev_list.size(), min_events));
  $display("%s: %0d error events checked, %0d reached hosts, %0d with more than one allowed set of hosts", what,
           env.err_ref.ev_list.size(), to_hosts, amb);

  // nothing is left to report, so a cleared status stays clear
  for (int g = 0; g <= LOG_FM; g++) begin
    bit [31:0] d;
    if (g == LOG_FM) begin
      rd(R_FM_IRQ_STATUS, d);
      pd_log::check(!d[FM_ERRLOG], $sformatf("%s: FM ERRLOG set with no report left", what));
    end else begin
      rd(hreg(g, O_HOST_IRQ_STATUS), d);
      pd_log::check(!d[0] && !vif.irq_host[g], $sformatf("%s: host%0d ERRLOG set with no report left", what, g));
    end
  end
endtask

// events on pool block pb from cycle lo to hi, and how many reached exactly the hosts given
function void events_on(bit [10:0] pb, longint lo, longint hi, bit [3:0] hosts, output int n, output int hit);
  n = 0;
  hit = 0;
  foreach (env.err_ref.ev_list[i]) begin
    pd_err_event e = env.err_ref.ev_list[i];
    if (e.kind == EK_SNP_TIMEOUT || e.pline[31:21] != pb || e.cycle < lo || e.cycle > hi) continue;
    n++;
    if (e.got == hosts) hit++;
  end
endfunction

task expect_events(string what, bit [10:0] pb, longint lo, longint hi, bit [3:0] hosts, int min_n);
  int n, hit;
  events_on(pb, lo, hi, hosts, n, hit);
  $display("%s: %0d events on pool block %0d in cycles %0d to %0d, %0d to hosts %b", what, n, pb, lo, hi, hit, hosts);
  pd_log::check(n >= min_n && hit == n,
                $sformatf("%s: %0d of %0d events reached hosts %b, at least %0d expected and all", what, hit, n, hosts,
                          min_n));
endtask

// a fresh line of pool block pb marked poisoned, corrected or failing and accessed by host h
function pd_txn bad_read(int h, bit [10:0] pb, bit corrected = 0);
  bit [31:0] pl = {pb, 21'(rng.below(BLOCK_LINES))};
  if (corrected) mark_corr(pl);
  else mark_poison(pl);
  return req(h, OP_RD, haddr(h, key_of_pool_line(pl)));
endfunction

function pd_txn bad_write(int h, bit [10:0] pb);
  bit [31:0] pl = {pb, 21'(rng.below(BLOCK_LINES))};
  mark_fail(pl);
  return req(h, OP_WR, haddr(h, key_of_pool_line(pl)), rng.line());
endfunction

// hosts that reach pool block pb through a valid forward entry
function bit [3:0] mappers(bit [10:0] pb);
  bit [3:0] m = 0;
  for (int h = 0; h < HOSTS; h++)
    if (env.ref_model.may_access(h, pb) && env.ref_model.fwd_valid[h][hblk_of(h, pb)] &&
        env.ref_model.fwd_blk[h][hblk_of(h, pb)] == pb)
      m[h] = 1;
  return m;
endfunction

// up to two hosts that map pb read a poisoned line of it, and sometimes a corrected one or a write of
// a failing line; few enough that no log fills between two reads of the logs
function void errors_on(bit [10:0] pb, ref pd_txn ts[$], input int hosts = 2);
  bit [3:0] m = mappers(pb);
  int picked = 0;
  int first = int'(rng.below(HOSTS));
  for (int i = 0; i < HOSTS && picked < hosts; i++) begin
    int h = (first + i) % HOSTS;
    if (!m[h]) continue;
    picked++;
    ts.push_back(bad_read(h, pb));
    if (rng.chance(300)) ts.push_back(bad_read(h, pb, 1));
    if (rng.chance(250)) ts.push_back(bad_write(h, pb));
  end
endfunction

// scrub walks a block from a random line, with corrected and poisoned lines every 30 to 50 lines
task scrub_errors(bit [10:0] pb, int lines, int interval, output bit [31:0] from);
  bit [31:0] pl;
  from = {pb, 21'(rng.below(BLOCK_LINES / 2))};
  pl = from;
  while (pl < from + lines) begin
    pl += rng.range(30, 50);
    if (rng.chance(300)) mark_poison(pl);
    else mark_corr(pl);
  end
  scrub_start(from, interval);
endtask

// blocks added, shared, unshared and released under random traffic, with poisoned, corrected and
// failing lines read and written around every change and scrub walking a shared block
task t_rcfg_random_err();
  bit [31:0] from;
  pd_txn ts[$];
  int n;
  start();
  sf_setup(2, 2);
  bg_enable();
  backpressure(100, 10);
  irq_setup(32'h1 << FM_ERRLOG | 32'h1 << FM_RELEASE_DONE | 32'h1 << FM_UNSHARE_DONE | 32'h1 << FM_SHARE_DONE);
  env.err_ref.keep_events = 1;
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 300, 10, 300, 700);
    env.gen[h].shr_pm = 500;
    env.host[h].delay_max = 8;
    snoop_delay(h, 0, 60);
  end
  scrub_errors(sh_pool[rng.below(sh_pool.size())], 600, 48, from);
  for (int phase = 0; phase < 12; phase++) begin
    int h = int'(rng.below(HOSTS));
    bit [2:0] op;
    bit [10:0] pb;
    bit [10:0] cands[$];
    cycles_draining(800 + int'(rng.below(1200)));
    case (rng.below(4))
      0: op = MAP_ADD_OWNED;
      1: op = MAP_ADD_SHARER;
      2: op = MAP_REMOVE_SHARER;
      default: op = MAP_CLEAR_OMH;
    endcase
    for (int b = 0; b < 2048; b++) begin
      bit [2:0] st = env.ref_model.rev_state[b];
      bit hv = env.ref_model.rev_hvalid[b][h];
      int o = int'(env.ref_model.rev_owner[b]);
      if ((op == MAP_ADD_SHARER && st inside {BLK_OWNED, BLK_SHARED} && !hv) ||
          (op == MAP_REMOVE_SHARER && st == BLK_SHARED && hv && o != h) ||
          (op == MAP_CLEAR_OMH && st == BLK_SHARED && env.ref_model.fwd_omh[o][hblk_of(o, 11'(b))]))
        cands.push_back(11'(b));
    end
    if (cands.size() == 0) op = MAP_ADD_OWNED;

    // errors in flight across the commit, and more right after it
    if (op != MAP_ADD_OWNED) begin
      pb = cands[rng.below(cands.size())];
      errors_on(pb, ts);
      cycles(int'(rng.below(160)));
    end
    case (op)
      MAP_ADD_OWNED: add_owned(h, pb);
      MAP_ADD_SHARER: begin
        map_cmd(map_word(h, next_hblk(h), pb, MAP_ADD_SHARER));
        commit();
      end
      MAP_REMOVE_SHARER: remove_sharer(h, pb);
      default: clear_omh(pb);
    endcase
    $display("[%0d] phase %0d: op %0d host %0d pool block %0d", env.now, phase, op, h, pb);
    for (int k = 0; k < HOSTS; k++) std_traffic(k);
    logs_read_all(n);
    errors_on(pb, ts);
  end
  cycles_draining(1500);
  stop_traffic();
  scrub_stop();
  drain();
  scrub_check("scrub under reconfiguration", 100);

  // a release with errors of its block in flight
  begin
    bit [10:0] cands[$];
    bit [10:0] pb;
    for (int b = 0; b < 2048; b++) if (env.ref_model.rev_state[b] inside {BLK_OWNED, BLK_SHARED}) cands.push_back(11'(b));
    pb = cands[rng.below(cands.size())];
    for (int k = 0; k < HOSTS; k++) traffic(k, 600, 300, 10, 300, 700);
    cycles(500);
    errors_on(pb, ts);
    cycles(int'(rng.below(160)));
    $display("[%0d] release of pool block %0d (state %0d)", env.now, pb, env.ref_model.rev_state[pb]);
    release_block(pb, 0);
    cycles_draining(3000);
    wait_san_start(pb, 10000);
  end
  drain();
  route_verdict("random reconfiguration", 40);
  $display("requests cut off by a commit %0d, of which refused %0d", env.n_either_done, env.n_either_refused);
  sf_quiet_check();
endtask

// reads of poisoned lines and a failing write of pool block pb, each at memory before the task returns
task slow_errors(bit [10:0] pb, int latency, ref pd_txn ts[$], output longint last_ar);
  pd_txn mine[$];
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = latency;
  errors_on(pb, mine, 2);
  mine.push_back(bad_write(int'(env.ref_model.rev_owner[pb]), pb));
  last_ar = 0;
  foreach (mine[i]) begin
    int n = 0;
    while (!mine[i].axi_seen && n < 2000) begin
      cycles(1);
      n++;
    end
    pd_log::check(mine[i].axi_seen, $sformatf("host%0d tag %h never reached memory", mine[i].host, mine[i].tag));
    if (mine[i].ar_cycle > last_ar) last_ar = mine[i].ar_cycle;
    ts.push_back(mine[i]);
  end
  for (int c = 0; c < CHANS; c++) env.mem[c].latency = 120;
endtask

// a shared block is released while reads of poisoned lines, a failing write and scrub of the block are
// in flight, and its first zero write on each channel fails: once the block is releasing, every report
// goes to the fabric manager alone
task t_err_release();
  bit [10:0] pb;
  bit [31:0] from;
  bit [31:0] d;
  pd_txn ts[$];
  longint last_ar;
  longint t_commit;
  longint t_quiet;
  int n;
  start();
  std_setup(2);
  bg_enable();
  irq_setup(32'h1 << FM_ERRLOG | 32'h1 << FM_RELEASE_DONE);
  env.err_ref.keep_events = 1;
  share_block(1, 0, 4'b0111, 0, pb);
  for (int h = 0; h < HOSTS; h++) begin
    std_traffic(h);
    traffic(h, 600, 250, 0, 300, 300);
  end
  scrub_errors(pb, 1200, 32, from);

  // errors while the block is shared reach its three hosts
  cycles_draining(2000, 500);
  errors_on(pb, ts, 3);
  cycles_draining(2000, 500);

  // reads of poisoned lines and a failing write wait at a 1,500-cycle memory across the commit
  for (int c = 0; c < CHANS; c++) env.mem[c].fail_san = 1;
  slow_errors(pb, 1500, ts, last_ar);
  t_commit = env.now;
  release_block(pb, 0);
  $display("[%0d] release committed, slow accesses at memory since cycle %0d", env.now, last_ar);

  // reports routed before the change have landed 50 cycles after the commit
  cycles(50);
  logs_read_all(n);
  t_quiet = env.now;
  for (int h = 0; h < HOSTS; h++) env.irq_host_seen[h] = 0;
  cycles_draining(2500, 400);
  wait_san_start(pb, 0);
  cycles_draining(3000, 400);
  scrub_stop();
  drain();
  foreach (ts[i]) pd_log::check(ts[i].done_cycle >= 0, $sformatf("host%0d tag %h never completed", ts[i].host, ts[i].tag));
  rd(R_SAN_ERR, d);
  pd_log::check(d[15:0] == 2 && d[26:16] == pb, $sformatf("SAN_ERR %h, expected two errors in block %0d", d, pb));
  scrub_check("scrub of a released block", 100);

  // no host heard of the block once it was releasing
  for (int h = 0; h < HOSTS; h++) begin
    rd(hreg(h, O_HOST_IRQ_STATUS), d);
    pd_log::check(!d[0] && !env.irq_host_seen[h],
                  $sformatf("host%0d ERRLOG status %0d, irq_host seen %0d after the release took effect", h, d[0],
                            env.irq_host_seen[h]));
  end
  route_verdict("release", 20);
  expect_events("before the release", pb, 0, t_commit - env.err_ref.route_bound, 4'b0111, 4);
  expect_events("during the release", pb, t_quiet, env.now, 4'b0000, 8);
endtask

// host 1 leaves a block of host 0 shared with hosts 1 and 2, with reads of poisoned lines at memory
// that hold the drain open: until the drain has ended every report still reaches host 1, and once
// UNSHARE_DONE has risen only hosts 0 and 2 hear of the block
task t_err_unshare();
  bit [10:0] pb;
  bit [31:0] from;
  bit [31:0] d;
  pd_txn ts[$];
  pd_txn held[$];
  longint last_ar;
  longint last_r = 0;
  longint t_commit;
  longint t_done;
  int n;
  start();
  std_setup(2);
  irq_setup(32'h1 << FM_ERRLOG | 32'h1 << FM_UNSHARE_DONE);
  bg_enable();
  env.err_ref.keep_events = 1;
  share_block(0, 0, 4'b0111, 0, pb);
  for (int h = 0; h < HOSTS; h++) begin
    std_traffic(h);
    traffic(h, 600, 250, 0, 300, 300);
  end
  scrub_errors(pb, 1200, 32, from);
  cycles_draining(2000, 500);
  errors_on(pb, ts, 3);
  cycles_draining(1500, 500);

  // host 1's reads and writes of the block, and some of the others, are at memory at the commit
  slow_errors(pb, 1500, held, last_ar);
  for (int i = 0; i < 2; i++) begin
    held.push_back(bad_read(1, pb));
    cycles(4);
  end
  begin
    int k = 0;
    while (!(held[held.size()-1].axi_seen && held[held.size()-2].axi_seen) && k < 1000) begin
      cycles(1);
      k++;
    end
  end
  t_commit = env.now;
  remove_sharer(1, pb, 0);
  $display("[%0d] remove sharer committed", env.now);

  // requests of hosts 0 and 2 sent during the drain come back before it ends
  for (int i = 0; i < 4; i++) begin
    cycles(200);
    errors_on(pb, ts, 2);
    logs_read_all(n);
  end
  for (int k = 0; k < 10; k++) begin
    bit all_done = 1;
    foreach (held[i]) if (held[i].done_cycle < 0) all_done = 0;
    if (all_done) break;
    cycles_draining(400, 200);
  end
  foreach (held[i]) begin
    wait_done(held[i], 4000);
    if (held[i].r_cycle > last_r) last_r = held[i].r_cycle;
    if (held[i].b_cycle > last_r) last_r = held[i].b_cycle;
  end
  env.ref_model.change_not_before(pb, last_r);
  $display("[%0d] accesses mapped before the commit all answered by cycle %0d", env.now, last_r);
  wait_rcfg_done();
  t_done = env.now;
  check_irq(FM_UNSHARE_DONE);
  check_tables(pb);

  // after the change host 1 gets nothing
  cycles(50);
  logs_read_all(n);
  for (int h = 0; h < HOSTS; h++) env.irq_host_seen[h] = 0;
  for (int i = 0; i < 3; i++) begin
    errors_on(pb, ts, 2);
    cycles_draining(1200, 400);
  end
  scrub_stop();
  drain();
  scrub_check("scrub of a block losing a sharer", 100);
  rd(hreg(1, O_HOST_IRQ_STATUS), d);
  pd_log::check(!d[0] && !env.irq_host_seen[1],
                $sformatf("host1 ERRLOG status %0d, irq_host seen %0d after it left the block", d[0], env.irq_host_seen[1]));
  route_verdict("remove sharer", 20);
  expect_events("before the commit", pb, 0, t_commit - env.err_ref.route_bound, 4'b0111, 3);
  expect_events("during the drain", pb, env.ref_model.work_lo + 1, last_r - env.err_ref.route_bound, 4'b0111, 6);
  expect_events("after the removal", pb, t_done + env.err_ref.route_bound, env.now, 4'b0101, 4);
endtask

// host 3 is added as a sharer of host 0's private block while reads of poisoned lines return around
// the commit: a report routed after the commit reaches host 3 even before its forward entry is valid
task t_err_share();
  bit [10:0] pb;
  bit [31:0] from;
  pd_txn ts[$];
  longint t_commit;
  longint t_done;
  int n;
  start();
  std_setup(2);
  irq_setup(32'h1 << FM_ERRLOG | 32'h1 << FM_SHARE_DONE);
  bg_enable();
  env.err_ref.keep_events = 1;
  pb = pool_of(0, 1);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 0, 300, 300);
  scrub_errors(pb, 1200, 32, from);
  for (int i = 0; i < 2; i++) begin
    errors_on(pb, ts, 1);
    cycles_draining(1500, 500);
  end

  // six reads of poisoned lines 16 cycles apart, the commit 40 cycles in
  fork
    for (int i = 0; i < 6; i++) begin
      ts.push_back(bad_read(0, pb));
      cycles(16);
    end
    begin
      cycles(40);
      t_commit = env.now;
      map_cmd(map_word(3, sh_hblk(3, 0), pb, MAP_ADD_SHARER));
      commit(0);
      t_done = env.now;
      $display("[%0d] add sharer committed", env.now);
    end
  join
  cycles(100);
  logs_read_all(n);
  wait_rcfg_done();
  check_irq(FM_SHARE_DONE);
  check_tables(pb);
  clear_omh(pb);

  // the new sharer reads poisoned lines too
  for (int i = 0; i < 3; i++) begin
    ts.push_back(bad_read(3, pb));
    ts.push_back(bad_read(0, pb, 1));
    cycles_draining(1200, 400);
  end
  scrub_stop();
  drain();
  scrub_check("scrub of a block gaining a sharer", 100);
  route_verdict("add sharer", 16);
  expect_events("before the commit", pb, 0, t_commit - env.err_ref.route_bound, 4'b0001, 2);
  expect_events("right after the commit", pb, t_done, t_done + 400, 4'b1001, 3);
  expect_events("after the sharer's entry", pb, t_done + 400, env.now, 4'b1001, 4);
endtask

function void seen_as(int g, int kind, int info, bit [51:0] addr);
  pd_err_rec r = new();
  r.kind = kind;
  r.info = info;
  r.avalid = 1;
  r.addr = addr;
  env.err_ref.seen_entry(g, r);
endfunction

function int faults_like(string errs[$], string what);
  int n = 0;
  foreach (errs[i])
    for (int j = 0; j + what.len() <= errs[i].len(); j++)
      if (errs[i].substr(j, j + what.len() - 1) == what) begin
        n++;
        break;
      end
  return n;
endfunction

// the routing check alone: a report to a host that held the block at neither time, an event that
// reached part of a set, an event missing from the fabric manager's log and two entries of one
// source out of order must each be found, and reads that match the model must not
task t_err_route_selfcheck();
  bit [10:0] pb;
  bit hit;
  string errs[$];
  int bad;
  bit [51:0] a;
  start();
  std_setup(1);
  pb = pool_of(1, 0);
  env.err_ref.keep_events = 1;

  // host 1's block: its own entry and the fabric manager's
  env.err_ref.line_event(EK_READ_POISON, 1, 0, {pb, 21'h5});
  cycles(5);
  seen_as(1, EK_READ_POISON, 1, env.ref_model.host_addr_of_line(1, {pb, 21'h5}, hit));
  seen_as(LOG_FM, EK_READ_POISON, 1, {14'h0, pb, 21'h5, 6'h0});
  bad = env.err_ref.route_check(errs, env.now + 100000);
  pd_log::check(bad == 0 && errs.size() == 0, $sformatf("a matching read is reported: %p", errs));

  // host 2 joins 100 cycles after an event, which may reach host 1 or hosts 1 and 2, but not host 2 alone
  env.err_ref.line_event(EK_SCRUB_CORR, 4, 1, {pb, 21'h9});
  cycles(100);
  env.ref_model.note_change(pb, env.now - 10, env.now);
  env.ref_model.rev_state[pb] = BLK_SHARED;
  env.ref_model.rev_hvalid[pb][2] = 1;
  env.ref_model.rev_hblk[pb][2] = std_hblk(2, 1);
  a = env.ref_model.host_addr_of_line(2, {pb, 21'h9}, hit);
  pd_log::check(hit, "host 2 has no address for the test line");
  seen_as(2, EK_SCRUB_CORR, 4, a);
  seen_as(LOG_FM, EK_SCRUB_CORR, 4, {14'h0, pb, 21'h9, 6'h0});

  // host 3 never held the block, and the fabric manager misses an event
  env.err_ref.line_event(EK_READ_POISON, 2, 1, {pb, 21'h11});
  cycles(5);
  seen_as(3, EK_READ_POISON, 2, 52'h1234_5678_0040);

  // two events of channel 0 read in reverse order
  env.err_ref.line_event(EK_READ_POISON, 1, 0, {pb, 21'h21});
  cycles(1);
  env.err_ref.line_event(EK_READ_POISON, 1, 0, {pb, 21'h22});
  cycles(5);
  for (int i = 0; i < 2; i++) begin
    bit [20:0] l = i == 0 ? 21'h22 : 21'h21;
    seen_as(1, EK_READ_POISON, 1, env.ref_model.host_addr_of_line(1, {pb, l}, hit));
    seen_as(2, EK_READ_POISON, 1, env.ref_model.host_addr_of_line(2, {pb, l}, hit));
    seen_as(LOG_FM, EK_READ_POISON, 1, {14'h0, pb, l, 6'h0});
  end
  void'(env.err_ref.route_check(errs, env.now + 100000));
  foreach (errs[i]) $display("found: %s", errs[i]);
  pd_log::check(faults_like(errs, "reached hosts 0100") == 1, "a report to part of an allowed set not found");
  pd_log::check(faults_like(errs, "log 3:") == 1, "a report to a host that never held the block not found");
  pd_log::check(faults_like(errs, "fabric manager log: no entry") == 1 && faults_like(errs, "reached hosts 0000") == 1,
                "an event missing from the fabric manager's log and its hosts' logs not found");
  pd_log::check(faults_like(errs, "of the same source") == 3, "entries of one source out of order not found in each log");
  pd_log::check(errs.size() == 7, $sformatf("%0d faults found, expected 7", errs.size()));

  // the block as the design holds it again
  env.ref_model.rev_state[pb] = BLK_OWNED;
  env.ref_model.rev_hvalid[pb][2] = 0;
  env.ref_model.rev_hblk[pb][2] = 0;
  env.err_ref.keep_events = 0;
endtask

// Completion bounds of the reconfiguration commands

localparam longint RB_WORK = 128;
localparam longint RB_DRAIN = 16;
localparam longint RB_FILTER_SETS = SF_SETS;
localparam longint RB_SWEEP_STEP = 21;
localparam longint RB_FILTER_LINES = 2 * SF_SETS * SF_WAYS;
localparam longint RB_HELD_ENTRIES = SF_TRK_ENTRIES - 1;
localparam longint RB_HELD_SLACK = 42;

// The specification does not show the grant of a zero write at the ports, so L is taken as the
// longest W beat to write response seen plus the idle device-added latency limit.
localparam longint RB_GRANT_TO_W = 24;
localparam longint RB_OLD_WAIT = 200_000;

longint rb_rises[$];
bit rb_watching;
longint rb_p = -1;
int rb_n;
bit [31:0] rb_cmds[$];
bit [2:0] rb_state0[$];
bit [3:0] rb_sharers0[$];
pd_txn rb_old[$];
bit rb_port_reset;

// commit cycle of the last sweep seen to end, by pool block times 8 plus host (4 for the whole block)
longint rb_swept[int];

// irq_fm rises and port resets, watched from the first commit on
task rb_watch();
  bit last = 0;
  forever begin
    @(negedge vif.clk);
    #4;
    if (vif.irq_fm === 1'b1 && !last) rb_rises.push_back(env.now);
    last = vif.irq_fm === 1'b1;
    if (rb_p >= 0 && (vif.host_rst_n !== 4'hF || vif.host_ready !== 4'hF)) rb_port_reset = 1;
  end
endtask

function bit [31:0] rb_reg(bit [15:0] a, bit [31:0] reset_value);
  return env.reg_val.exists(a) ? env.reg_val[a] : reset_value;
endfunction

// a commit passed with PREADY in cycle p: its commands, the tables before it and the host requests
// accepted before it
function void rb_commit(longint p);
  if (!rb_watching) begin
    rb_watching = 1;
    fork
      rb_watch();
    join_none
  end
  rb_p = p;
  rb_cmds = env.ref_model.cmd_q;
  rb_n = rb_cmds.size();
  rb_state0.delete();
  rb_sharers0.delete();
  foreach (rb_cmds[i]) begin
    bit [10:0] pb = rb_cmds[i][10:0];
    bit [3:0] sharers = 0;
    for (int h = 0; h < HOSTS; h++) sharers[h] = env.ref_model.rev_hvalid[pb][h];
    sharers[env.ref_model.rev_owner[pb]] = 0;
    rb_state0.push_back(env.ref_model.rev_state[pb]);
    rb_sharers0.push_back(sharers);
  end
  rb_old.delete();
  for (int h = 0; h < HOSTS; h++) begin
    int tag;
    if (env.host[h].outst.first(tag))
      do if (env.host[h].outst[tag].send_cycle < p) rb_old.push_back(env.host[h].outst[tag]);
      while (env.host[h].outst.next(tag));
    foreach (env.host[h].dropped[i]) if (env.host[h].dropped[i].send_cycle < p) rb_old.push_back(env.host[h].dropped[i]);
  end
  rb_port_reset = vif.host_rst_n !== 4'hF || vif.host_ready !== 4'hF;
endfunction

// The last AXI response to a request accepted before the commit, -1 when none went to AXI, or -2
// when one is not known. A shared read may be matched to another read of its line, so its
// completion, which follows its data, stands for its response.
function longint rb_old_last();
  longint last = -1;
  foreach (rb_old[i]) begin
    pd_txn t = rb_old[i];
    longint c;
    if (t.refused) continue;
    if (t.op == OP_RD && t.shared) begin
      if (!t.exp_dc) continue;
      c = t.done_cycle;
    end else begin
      if (!t.axi_seen) continue;
      c = t.op == OP_RD ? t.r_cycle : t.b_cycle;
    end
    // A request whose port went down after it was sent had its completion dropped. The port came up
    // only after the request retired, which is after its AXI response.
    if (c < 0 && env.host[t.host].up && env.host[t.host].up_cycle > t.send_cycle) c = env.host[t.host].up_cycle;
    if (c < 0) return -2;
    if (c > last) last = c;
  end
  return last;
endfunction

// A request accepted before the commit can wait at the decoder input until after it and be mapped in
// the new epoch, so its AXI response can come after the done source. The drain bound counts that
// response all the same, so it is awaited before the bound is taken.
task rb_await_old();
  longint limit = env.now + RB_OLD_WAIT;
  while (rb_old_last() == -2 && env.now < limit) cycles(1);
endtask

// a sweep of the lines recorded for the hosts in mask, or -1 with the reason
function longint rb_sweep(bit [10:0] pb, bit [3:0] mask, ref string why);
  longint tick = longint'(rb_reg(R_SF_CTRL, SF_TICK_RESET) & 32'hFFFF);
  longint m = 0;
  longint e, k;
  bit [34:0] key;
  if (tick == 0) begin
    why = "the time-out is off, so the hosts set the sweep time";
    return -1;
  end

  // Every filter line of the block was allocated by a read of it. A sweep that has ended leaves only
  // lines read after its commit, because older reads had drained before it began.
  if (env.rec_keys.exists(pb) && env.rec_keys[pb].first(key))
    do
      if ((env.rec_keys[pb][key] & mask) != 0 && env.rec_when[pb][key] >= rb_swept_since(pb, mask)) m++;
    while (env.rec_keys[pb].next(key));
  if (m > RB_FILTER_LINES) m = RB_FILTER_LINES;
  e = 4 * tick + 96;
  k = rb_port_reset ? RB_SWEEP_STEP * RB_FILTER_SETS : 0;
  return k + RB_SWEEP_STEP * (RB_FILTER_SETS + m) +
      ((m + RB_HELD_ENTRIES - 1) / RB_HELD_ENTRIES + 2) * (e + RB_HELD_SLACK);
endfunction

function longint rb_swept_since(bit [10:0] pb, bit [3:0] mask);
  longint since = rb_swept.exists(int'(pb) * 8 + 4) ? rb_swept[int'(pb) * 8 + 4] : 0;
  for (int h = 0; h < HOSTS; h++)
    if (mask == 4'(1 << h) && rb_swept.exists(int'(pb) * 8 + h) && rb_swept[int'(pb) * 8 + h] > since)
      since = rb_swept[int'(pb) * 8 + h];
  return since;
endfunction

// the sweep of the first command of the last commit that raises src has ended
function void rb_sweep_ended(int src);
  foreach (rb_cmds[i]) begin
    bit [2:0] op = rb_cmds[i][30:28];
    int pb = int'(rb_cmds[i][10:0]);
    int h = int'(rb_cmds[i][25:24]);
    if (rb_source(op, rb_state0[i]) != src || !(op inside {MAP_REMOVE_SHARER, MAP_RELEASE})) continue;
    if (op == MAP_RELEASE || rb_sharers0[i] == 4'(1 << h)) rb_swept[pb * 8 + 4] = rb_p;
    else rb_swept[pb * 8 + h] = rb_p;
    return;
  end
endfunction

// the interval I that the background requester can count on between its grants, and the grant to
// response time l, or -1 with the reason
function real rb_interval(ref string why, output real l);
  bit [15:0] bg = R_BG_BASE;
  bit [31:0] cap = rb_reg(bg + O_QOS_CAP, 32'h0040_0040);
  bit [31:0] park = rb_reg(bg + O_QOS_PARK, 32'h0008_0008);
  real w_sum = 0.0;
  real w_bg = real'(rb_reg(bg + O_QOS_WEIGHT, 1) & 32'hFF);
  real guar = real'(rb_reg(bg + O_QOS_GUAR_INT, 0) & 32'hFFFF) / 256.0;
  real g = 0.0;
  real b = 0.0;
  real i, t;
  int cap_min = int'(cap[8:0]) < int'(cap[24:16]) ? int'(cap[8:0]) : int'(cap[24:16]);
  l = 0.0;
  for (int h = 0; h < HOSTS; h++) begin
    w_sum += real'(req_weight(h));
    g += guar_rate(h);
    b += guar_late(h);
  end
  if (cap_min == 0 || park[6:0] == 0 || park[22:16] == 0) begin
    why = "a background cap or park quota is zero";
    return -1.0;
  end
  if (env.san_lat_max == 0) begin
    why = "no zero write answered";
    return -1.0;
  end
  w_sum += w_bg;
  l = real'(env.san_lat_max + RB_GRANT_TO_W);

  // host guarantees of a grant a cycle or more leave one grant in 16 to the deficit rounds
  i = 16.0 * w_sum / w_bg;
  if (g < 1.0) begin
    t = (w_sum + b) / ((1.0 - g) * w_bg);
    if (t < i) i = t;
  end
  if (g == 0.0 && guar != 0.0 && guar < i) i = guar;
  t = real'(rb_reg(bg + O_QOS_PEAK_INT, 0) & 32'hFFFF) / 256.0;
  if (t > i) i = t;
  t = real'(rb_reg(bg + O_QOS_SUST_INT, 0) & 32'hFFFF) / 256.0;
  if (t > i) i = t;
  t = l / real'(cap_min);
  if (t > i) i = t;
  if (rb_reg(R_SCRUB_CTRL, 32'h0040_0000) & 32'h1) i = 2.0 * i;
  return i;
endfunction

// a sanitize at the share programmed for the background requester, or -1 with the reason
function longint rb_sanitize(ref string why);
  real l, i;
  i = rb_interval(why, l);
  if (i < 0.0) return -1;
  return longint'($ceil(real'(BLOCK_LINES) * i + l + 16.0));
endfunction

function int rb_source(bit [2:0] op, bit [2:0] state0);
  case (op)
    MAP_ADD_SHARER: return FM_SHARE_DONE;
    MAP_REMOVE_SHARER: return FM_UNSHARE_DONE;
    MAP_RELEASE: return FM_RELEASE_DONE;
    MAP_ADD_OWNED: return state0 == BLK_DIRTY ? FM_DIRTY_ADD_DONE : FM_COMMIT_DONE;
    default: return FM_COMMIT_DONE;
  endcase
endfunction

// The latest end of the cycle in which source src is first raised after the last commit (the last
// add sharer for SHARE_DONE), or -1 with the reason when the specification gives no figure.
function longint rb_bound(int src, ref string why, input bit to_sanitize = 0);
  longint x = rb_p + longint'(rb_n) + 1;
  longint work_start, found = -1;
  bit flip = 0;
  if (src == FM_COMMIT_DONE) return x;
  foreach (rb_cmds[i]) if (rb_cmds[i][30:28] inside {MAP_ADD_SHARER, MAP_REMOVE_SHARER, MAP_RELEASE}) flip = 1;
  if (flip) begin
    longint last = rb_old_last();
    if (last == -2) begin
      why = "the AXI response of a request of the old epoch is not known";
      return -1;
    end
    work_start = (last > x ? last : x) + RB_DRAIN + 1;
  end else work_start = x + 1;

  // the work of each command after the one before it
  foreach (rb_cmds[i]) begin
    bit [2:0] op = rb_cmds[i][30:28];
    bit [10:0] pb = rb_cmds[i][10:0];
    int h = int'(rb_cmds[i][25:24]);
    longint work, s, z;
    int s_src = rb_source(op, rb_state0[i]);
    if (s_src == FM_COMMIT_DONE) continue;
    case (op)
      MAP_ADD_SHARER: work = RB_WORK;
      MAP_REMOVE_SHARER: begin
        s = rb_sweep(pb, rb_sharers0[i] == 4'(1 << h) ? 4'hF : 4'(1 << h), why);
        work = s < 0 ? -1 : s + RB_WORK;
      end
      MAP_RELEASE: begin
        s = rb_sweep(pb, 4'hF, why);
        if (to_sanitize && s_src == src) return s < 0 ? -1 : work_start + s + RB_WORK;
        z = rb_sanitize(why);
        work = s < 0 || z < 0 ? -1 : s + z + RB_WORK;
      end
      default: begin
        z = rb_sanitize(why);
        work = z < 0 ? -1 : z + RB_WORK;
      end
    endcase
    if (work < 0) return -1;
    if (s_src == src) begin
      found = work_start + work;
      if (src != FM_SHARE_DONE) return found;
    end
    work_start += work + 1;
  end
  if (found < 0) why = "no command of the commit raises it";
  return found;
endfunction

// the cycle before the first rise of irq_fm after the last commit, or -1
function longint rb_seen();
  foreach (rb_rises[i]) if (rb_rises[i] > rb_p) return rb_rises[i] - 1;
  return -1;
endfunction

// Source src is raised after the last commit, and the first rise of irq_fm after the commit comes
// from it. Its cycle must lie inside the bound; the rise is awaited until two cycles past the bound.
task rb_done(int src, string what);
  string why = "";
  longint bound, limit, seen;
  rb_await_old();
  bound = rb_bound(src, why);
  limit = bound >= 0 ? bound + 2 : env.now + 1000;
  while (rb_seen() < 0 && env.now <= limit) cycles(1);
  seen = rb_seen();
  if (seen >= 0) rb_sweep_ended(src);
  if (bound < 0) begin
    rb_no_figure++;
    $display("%s: done %0d cycles after the commit, the specification gives no bound (%s)", what, seen - rb_p, why);
    pd_log::check(seen >= 0, $sformatf("%s: irq_fm did not rise after the commit", what));
    return;
  end
  rb_checked++;
  if (seen < 0) begin
    pd_log::err($sformatf("%s: irq_fm did not rise within the bound of %0d cycles", what, bound - rb_p));
    return;
  end
  $display("%s: done %0d cycles after the commit, bound %0d (%0.4f of it)", what, seen - rb_p, bound - rb_p,
           real'(seen - rb_p) / real'(bound - rb_p));
  pd_log::check(seen <= bound, $sformatf("%s: done source raised %0d cycles after the commit, bound %0d", what,
                                         seen - rb_p, bound - rb_p));
endtask

// The sanitize of a release of pb by the last commit has started, and SAN_STATUS read in cycle
// idle_at showed none, so the start must not lie past its bound. A read is sent every 40 cycles or
// so, which is the resolution of the check.
function void rb_san_start(bit [10:0] pb, longint idle_at);
  string why = "";
  longint bound;
  bit released = 0;
  foreach (rb_cmds[i]) if (rb_cmds[i][30:28] == MAP_RELEASE && rb_cmds[i][10:0] == pb) released = 1;
  if (!released || rb_p < 0) return;
  bound = rb_bound(FM_RELEASE_DONE, why, 1);
  if (bound < 0) begin
    rb_no_figure++;
    $display("release sanitize start: the specification gives no bound (%s)", why);
    return;
  end
  rb_checked++;
  $display("release sanitize start: last SAN_STATUS without it %0d cycles after the commit, bound %0d (%0.4f of it)",
           idle_at - rb_p, bound - rb_p, real'(idle_at - rb_p) / real'(bound - rb_p));
  pd_log::check(idle_at <= bound, $sformatf("release of pool block %0d: no sanitize %0d cycles after the commit, bound %0d",
                                            pb, idle_at - rb_p, bound - rb_p));
endfunction

// With +to_done a release that the test otherwise leaves in its sanitize runs on to RELEASE_DONE
// under thinned traffic and is checked against its bound. Host h then takes the block back at host
// block hb and reads zeros.
task release_to_done(bit [10:0] pb, int h, bit [10:0] hb, string what);
  bit [51:0] none[$];
  string why = "";
  longint bound;
  if (!$test$plusargs("to_done")) return;
  thin_traffic();
  wait_rcfg_done();

  // the bound as rb_done takes it, before the end of the sweep is noted
  rb_await_old();
  bound = rb_bound(FM_RELEASE_DONE, why);
  rb_done(FM_RELEASE_DONE, what);
  perf($sformatf("%s_release_cycles_over_bound", name), bound > rb_p ? real'(rb_seen() - rb_p) / real'(bound - rb_p) : 0.0,
       1.0, bound > rb_p && rb_seen() > rb_p && rb_seen() <= bound);
  check_irq(FM_RELEASE_DONE);
  check_tables(pb);
  map_cmd(map_word(h, hb, pb));
  commit();
  std_traffic(h);
  read_zeros(h, pb, none);
endtask

// irq_fm low before a commit whose done source is measured
task rb_quiet();
  wr(R_FM_IRQ_STATUS, 32'h3FF);
  cycles(3);
  pd_log::check(vif.irq_fm == 0, "irq_fm high before a measured commit");
endtask
