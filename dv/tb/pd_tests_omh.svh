bit omh_holding;

// hosts withhold snoop or completion credits in turns while omh_holding is set
task omh_credit_holds();
  while (omh_holding) begin
    int h = int'(rng.below(HOSTS));
    int kind = int'(rng.below(3));
    case (kind)
      0: env.host[h].hold_snp = 1;
      1: env.host[h].hold_dc = 1;
      default: env.host[h].hold_ndc = 1;
    endcase
    cycles(rng.range(50, 600));
    env.host[h].hold_snp = 0;
    env.host[h].hold_dc = 0;
    env.host[h].hold_ndc = 0;
    cycles(rng.range(200, 2000));
  end
endtask

// Host 0 takes a dirty block and reads lines of it while it owns it, keeping every copy. After a
// long stretch of its private traffic the other three hosts are added as sharers in one commit with
// owner-may-hold left set. All four hosts then run on the block, half of it on six hot lines, and
// the sharers write the lines host 0 read, queued behind their regulators and that traffic.
task t_sf_omh_owned_lines();
  int owner_lines = 512;
  int private_cycles = 52000;
  bit [10:0] pb;
  bit [10:0] hb[HOSTS];
  bit [34:0] owned[$];
  bit [34:0] hot[$];
  pd_txn reads[$];
  pd_txn writes[$];
  int from[$];
  longint checked;
  longint wait_sum = 0;
  int wait_max = 0;
  int missed = 0;
  keep_clean = 0;
  start();

  // Decoder 1 of each host maps 4 GB of DPA high in the pool, with ways, granularity and
  // position drawn from the seed, and the shared block sits at a host block index inside it.
  for (int h = 0; h < HOSTS; h++) begin
    pd_dec_t c = '0;
    c.en = 1;
    c.ways = 3'(rng.below(7));
    c.gran = 3'(rng.below(7));
    c.pos = 4'(rng.below(int'(pd_ref::ways_n(c.ways))));
    c.base = 24'hE74000 + 24'(h) * 24'h1000;
    c.size = 16;
    c.dbase = 10'(rng.range(512, 1008));
    set_dec(h, 1, c);
    hb[h] = 11'(int'(c.dbase) * 2 + int'(rng.below(32)));
  end

  // every block but one is freed, so only the add of host 0's block sanitizes
  pb = alloc_pool();
  if ($test$plusargs("clean_add")) clean_pool();
  else backdoor_free(~(2048'(1) << pb));
  std_setup(2, 3'd4);

  // add owned, with the owner's reads right after DIRTY_ADD_DONE
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_DIRTY_ADD_DONE);
  map_cmd(map_word(0, hb[0], pb));
  if ($test$plusargs("clean_add")) commit();
  else begin
    commit(0);
    check_rev_state(pb, BLK_SANITIZING);
    for (int n = 0; n < 3_000_000 && !vif.irq_fm; n++) cycles(1);
    wait_rcfg_done();
    rb_done(FM_DIRTY_ADD_DONE, "dirty add");
    check_irq(FM_DIRTY_ADD_DONE);
  end

  // The owner reads lines of the upper half of the block, half of them among the last 4,096
  // lines, and keeps every copy. The lower half is left for the traffic once the block is shared.
  env.host[0].cache_blocks[pb] = 1;
  env.host[0].cache_max = 1 << 24;
  env.host[0].drop_pm = 0;
  while (owned.size() < owner_lines) begin
    bit [20:0] line = {1'b1, 20'(rng.below(BLOCK_LINES / 2))};
    bit [34:0] k;
    if (rng.chance(500)) line = 21'(BLOCK_LINES - 1 - int'(rng.below(4096)));
    k = key_of_pool_line({pb, line});
    if (k inside {owned}) continue;
    owned.push_back(k);
    reads.push_back(rd_line(0, k));
  end
  wait_all(reads);
  foreach (owned[i])
    pd_log::check(env.host[0].holds(owned[i]), $sformatf("the owner took no copy of line %h while it owned the block", owned[i]));

  // private traffic of the owner on its other blocks and the lower half of this one
  env.gen[0].add_region(1, {hb[0], 27'h0}, longint'(BLOCK_LINES / 2));
  traffic(0, 600, 250, 0, 300, 1000);
  cycles(private_cycles);
  drain();

  // hosts 1 to 3 as sharers in one commit, owner-may-hold left set
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SHARE_DONE);
  for (int h = 1; h < HOSTS; h++) map_cmd(map_word(h, hb[h], pb, MAP_ADD_SHARER));
  commit();
  rb_done(FM_SHARE_DONE, "add sharer");
  check_irq(FM_SHARE_DONE);
  check_tables(pb);
  for (int h = 0; h < HOSTS; h++)
    pd_log::check(env.ref_model.fwd_omh[h][hb[h]], $sformatf("the model leaves owner-may-hold clear for host %0d", h));

  // traffic on the lower half of the block, half of it to six hot lines
  for (int i = 0; i < 6; i++) hot.push_back(key_of_pool_line({pb, 1'b0, 20'(rng.below(BLOCK_LINES / 2))}));
  backpressure(150, 0);
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].latency = 2;
    env.mem[c].jitter = 78;
  end
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].clear();
    env.gen[h].add_region(1, {hb[h], 27'h0}, longint'(BLOCK_LINES / 2), 1);
    foreach (hot[i]) env.gen[h].hot_lines.push_back(haddr(h, hot[i]));
    env.gen[h].hot_pm = 500;
    traffic(h, 550, 250, 0, 0, 1000);
    snoop_delay(h, 1, 60);
    env.host[h].delay_min = int'(rng.below(4));
    env.host[h].delay_max = env.host[h].delay_min + int'(rng.below(40));
    env.host[h].dc_period = rng.chance(250) ? rng.range(1, 3) : 0;
  end

  // most sharers held back by their sustained regulators, so their requests queue in the block
  for (int h = 1; h < HOSTS; h++) if (rng.chance(700)) wr(hreg(h, O_QOS_SUST_INT), rng.range(2, 24) << 8);
  omh_holding = 1;
  fork
    omh_credit_holds();
  join_none
  cycles(5000);

  // the sharers write the owner's lines behind their queued traffic
  foreach (owned[i])
    pd_log::check(env.host[0].holds(owned[i]), $sformatf("the owner lost its copy of line %h before any write of it", owned[i]));
  checked = env.n_sh_wr_checked;
  foreach (owned[i]) begin
    int h = 1 + int'(rng.below(HOSTS - 1));
    from.push_back(env.host[0].snp_key_log.size());
    writes.push_back(wr_line(h, owned[i], rng.chance(300)));
    cycles(rng.range(2, 30));
  end
  omh_holding = 0;
  wait_all(writes, 60000);

  // each write snooped the owner, and had its answer, before it reached memory and completed
  foreach (writes[i]) begin
    pd_txn w = writes[i];
    int n = snoop_index(0, owned[i], from[i]);
    longint s = n < 0 ? -1 : env.host[0].snp_cycle_log[n];
    longint a = s < 0 ? -1 : ack_after(0, owned[i], s);
    pd_log::check(w.ver >= 0, $sformatf("host%0d write tag %h of line %h reached no host-rule check", w.host, w.tag, w.key));
    if (w.axi_cycle >= 0) begin
      wait_sum += w.axi_cycle - w.send_cycle;
      if (w.axi_cycle - w.send_cycle > wait_max) wait_max = int'(w.axi_cycle - w.send_cycle);
    end
    if (s < 0 || a < 0 || a >= w.done_cycle || a >= w.axi_cycle) begin
      missed++;
      pd_log::err($sformatf("host%0d write tag %h of address %h (line %h) sent at %0d, at memory at %0d, completed at %0d, owner snooped at %0d and answered at %0d",
                            w.host, w.tag, w.addr, w.key, w.send_cycle, w.axi_cycle, w.done_cycle, s, a));
    end else pd_log::ok();
  end
  $display("%0d of %0d writes of the owner's lines went without a snoop of the owner, %0d cycles on average and %0d at most from send to memory",
           missed, writes.size(), wait_sum / writes.size(), wait_max);
  pd_log::check(env.n_sh_wr_checked - checked >= longint'(writes.size()),
                $sformatf("only %0d shared write completions were checked", env.n_sh_wr_checked - checked));
  for (int h = 1; h < HOSTS; h++) wr(hreg(h, O_QOS_SUST_INT), 0);
  drain();
  sf_quiet_check();
endtask
