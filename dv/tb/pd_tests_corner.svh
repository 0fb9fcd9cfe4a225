// the first request after a reset leaves in the first cycle the host holds every credit it needs
function void check_first_access(int h, string what);
  pd_host hp = env.host[h];
  longint ready = hp.first_req_cdt_cycle;
  if ((hp.first_send_op == OP_WR || hp.first_send_op == OP_PWR) && hp.first_wd_cdt_cycle > ready)
    ready = hp.first_wd_cdt_cycle;
  $display("%s: port %0d ready at %0d, header credit at %0d, write-data credit at %0d, op %0d sent at %0d", what, h,
           hp.up_cycle, hp.first_req_cdt_cycle, hp.first_wd_cdt_cycle, hp.first_send_op, hp.first_send_cycle);
  pd_log::check(hp.first_req_cdt_cycle >= 0 && hp.first_send_cycle == ready + 1,
                $sformatf("%s: port %0d first access not sent in the first cycle it held a credit", what, h));
endfunction

function pd_txn first_request(int h, bit [1:0] op, bit [51:0] addr);
  pd_txn t = new();
  t.host = h;
  t.op = op;
  t.addr = addr;
  t.data = rng.line();
  t.mask = rng.next();
  if (env.host[h].pending != null) env.host[h].q.push_front(env.host[h].pending);
  env.host[h].pending = t;
  return t;
endfunction

task wait_port_up(int h, int limit = 30000);
  int n = 0;
  while (!env.host[h].up && n < limit) begin
    cycles(1);
    n++;
  end
  pd_log::check(env.host[h].up, $sformatf("port %0d never left reset", h));
endtask

// writes answered with SLVERR or DECERR and reads returned poisoned, at random under traffic
task t_write_err();
  bit [51:0] a[$];
  start();
  std_setup(4);
  backpressure(150, 20);
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].wr_err_pm = 60;
    env.mem[c].rd_poison_pm = 40;
    env.mem[c].poison_pm = 5;
    env.mem[c].corr_pm = 30;
  end
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 500, 300, 20, 600, 800);
    env.host[h].delay_max = 10;
  end
  cycles(12000);
  drain();

  // one failed write between good ones on the same line
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].wr_err_pm = 0;
    env.mem[c].rd_poison_pm = 0;
  end
  for (int h = 0; h < HOSTS; h++)
    for (int i = 0; i < 8; i++) begin
      bit [51:0] x = line_on_chan(h, i % 2);
      int chan;
      bit [39:0] axi;
      bit [10:0] pb;
      void'(env.ref_model.route(h, x, chan, axi, pb));
      void'(req(h, OP_WR, x, rng.line()));
      drain();
      env.mem[chan].fail_write[axi[39:6]] = 1;
      void'(req(h, i % 3 == 0 ? OP_PWR : OP_WR, x, rng.line(), rng.next() | 64'h1));
      void'(req(h, OP_RD, x));
      void'(req(h, OP_PWR, x, rng.line(), rng.next()));
      void'(req(h, OP_RD, x));
    end
  drain();
  $display("write errors completed %0d, AXI error responses %0d; poisoned completions %0d, poisoned AXI reads %0d",
           env.n_werr_done, env.mem[0].n_bresp_err + env.mem[1].n_bresp_err, env.n_poison_done,
           env.mem[0].n_poison + env.mem[1].n_poison);
  pd_log::check(env.n_werr_done >= 100 + 32, "too few write errors reached the hosts");
  pd_log::check(env.n_werr_done == env.mem[0].n_bresp_err + env.mem[1].n_bresp_err,
                "write error completions differ from AXI error responses");
  pd_log::check(env.n_poison_done >= 100, "too few poisoned reads reached the hosts");
endtask

// host 0 holds n reads at the block, all returned from memory, with no completion credit left there
task hold_reads(int n);
  pd_host hp = env.host[0];
  int wait_n = 0;
  bit all_back;

  // use up the data-completion credits the block holds
  hp.hold_dc = 1;
  for (int i = 0; i < hp.blk_dc; i++) void'(req(0, OP_RD, line_on_chan(0, i % 2)));
  while ((hp.outst.num() != 0 || hp.q.size() != 0 || hp.pending != null) && wait_n < 5000) begin
    cycles(10);
    wait_n += 10;
  end
  pd_log::check(hp.blk_dc == 0 && hp.outst.num() == 0, "host 0 could not empty the block's completion credits");

  // half on each channel
  for (int i = 0; i < n; i++) void'(req(0, OP_RD, line_on_chan(0, i % 2)));
  wait_n = 0;
  do begin
    int t;
    cycles(10);
    wait_n += 10;
    all_back = hp.outst.num() == n;
    if (all_back && hp.outst.first(t))
      do if (!hp.outst[t].resp_seen) all_back = 0; while (hp.outst.next(t));
  end while (!all_back && wait_n < 5000);
  pd_log::check(all_back && env.count_lower[0] == n && env.count_upper[0] == n,
                $sformatf("host 0: %0d of %0d reads held at the block", env.count_lower[0], n));
  cycles(20);
endtask

// the n reads that host 0 holds at the block complete one at a time, and each completion sees the
// count before it leaves, n down to 1
task release_in_steps(int n, string shown, string where, bit every_level = 0);
  pd_host hp = env.host[0];
  int checks, exact, wait_n;
  int expect_seen[4] = '{0, 0, 0, 0};
  int prior[4];
  for (int k = n; k >= 1; k--) expect_seen[env.load_level(0, k)]++;
  if (every_level)
    for (int v = 0; v < 4; v++)
      pd_log::check(expect_seen[v] != 0, $sformatf("the model's reset thresholds give no completion at load %0d", v));

  prior = env.load_seen[0];
  checks = env.load_checks[0];
  exact = env.load_exact[0];
  hp.dc_period = 12;
  hp.hold_dc = 0;
  wait_n = 0;
  while (hp.outst.num() != 0 && wait_n < 20 * n + 2000) begin
    cycles(10);
    wait_n += 10;
  end
  hp.dc_period = 0;

  $display("%s: loads %0d %0d %0d %0d, expected %0d %0d %0d %0d", shown,
           env.load_seen[0][0] - prior[0], env.load_seen[0][1] - prior[1], env.load_seen[0][2] - prior[2],
           env.load_seen[0][3] - prior[3], expect_seen[0], expect_seen[1], expect_seen[2], expect_seen[3]);
  for (int v = 0; v < 4; v++)
    pd_log::check(env.load_seen[0][v] - prior[v] == expect_seen[v],
                  $sformatf("%s%0d completions with load %0d, expected %0d", where, env.load_seen[0][v] - prior[v], v,
                            expect_seen[v]));
  pd_log::check(env.load_checks[0] - checks == n && env.load_exact[0] - exact == n,
                "load indicator checks were not exact for every completion");
endtask

// host 0 holds n reads at the block and takes their completions one at a time
task load_steps(bit [8:0] t1, bit [8:0] t2, bit [8:0] t3, int n);
  wr(hreg(0, O_QOS_LOAD_THR), {3'h0, t3, 1'b0, t2, 1'b0, t1});
  hold_reads(n);
  release_in_steps(n, $sformatf("thresholds %0d %0d %0d, %0d reads", t1, t2, t3, n),
                   $sformatf("thresholds %0d %0d %0d: ", t1, t2, t3));
endtask

// completions back to back while the count falls; each must see the count three cycles before it
task load_burst(int n);
  pd_host hp = env.host[0];
  int wait_n;
  wr(hreg(0, O_QOS_LOAD_THR), {3'h0, 9'(n), 1'b0, 9'(n - 1), 1'b0, 9'(n - 2)});
  hold_reads(n);
  hp.hold_dc = 0;
  wait_n = 0;
  while (hp.outst.num() != 0 && wait_n < 2000) begin
    cycles(1);
    wait_n++;
  end
endtask

task t_load_late();
  start();
  std_setup(8);
  env.gen[0].set_pm = 0;
  env.load_late_min = 3;
  env.load_late_max = 3;
  env.trace_load = 1;
  for (int i = 0; i < 6; i++) load_burst(4 + 3 * i);
endtask

// each threshold on its own, equal and unordered thresholds, then the regulator rule
task t_load_thr();
  int before2, total;
  start();
  std_setup(8);
  set_caps(128, 32, 32, 32);
  env.gen[0].set_pm = 0;
  for (int h = 1; h < HOSTS; h++) traffic(h, 600, 250, 0, 500, 150);

  load_steps(9'd64, 9'd128, 9'd192, 200);
  load_steps(9'd1, 9'd2, 9'd3, 5);
  load_steps(9'd10, 9'd511, 9'd511, 20);
  load_steps(9'd511, 9'd12, 9'd511, 20);
  load_steps(9'd20, 9'd20, 9'd40, 50);
  load_steps(9'd100, 9'd30, 9'd511, 120);
  load_steps(9'd0, 9'd511, 9'd511, 10);

  // a sustained regulator at one line every 32 cycles holds the backlog back, except in the
  // cycles it conforms and in the last completions, when nothing waits
  wr(hreg(0, O_QOS_LOAD_THR), {3'h0, 9'd511, 1'b0, 9'd511, 1'b0, 9'd511});
  wr(hreg(0, O_QOS_SUST_INT), 32'h2000);
  cycles(20);
  before2 = env.load_seen[0][2];
  for (int i = 0; i < 40; i++) void'(req(0, OP_RD, line_on_chan(0, i % 2)));
  drain();
  total = env.load_seen[0][2] - before2;
  $display("regulated backlog of 40 reads: %0d completions with load 2", total);
  pd_log::check(total >= 30, "load indicator not 2 while the regulator holds requests back");
  wr(hreg(0, O_QOS_SUST_INT), 0);
  for (int h = 1; h < HOSTS; h++) traffic(h, 600, 250, 0, 500, 150);
  cycles(1000);
endtask

// a port reset lands inside a commit that maps new blocks for that host and the next
task t_port_reset_commit();
  bit [31:0] d;
  start();
  std_setup(2);
  wr(R_FM_IRQ_ENABLE, 32'h8);
  backpressure(100, 10);
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 250, 10, 500, 800);
    env.host[h].delay_max = 8;
  end
  for (int round = 0; round < 8; round++) begin
    int h = round % HOSTS;
    int offset = int'(rng.below(24));
    bit [10:0] hb = std_hblk(h, 2 + round / HOSTS);
    pd_txn first;
    cycles(800 + int'(rng.below(800)));
    map_cmd(map_word(h, hb, alloc_pool()));
    map_cmd(map_word((h + 1) % HOSTS, std_hblk((h + 1) % HOSTS, 4 + round / HOSTS), alloc_pool()));
    $display("[%0d] port %0d reset %0d cycles into a commit", env.now, h, offset);
    fork
      begin
        longint t0 = env.now;
        commit();
        $display("[%0d] commit ended %0d cycles after it started", env.now, env.now - t0);
      end
      begin
        cycles(offset);
        env.host[h].reset_req = 1;
      end
    join
    std_traffic(h);
    std_traffic((h + 1) % HOSTS);
    rd(R_STATUS, d);
    pd_log::check(d[8+h] && !d[4+h], $sformatf("STATUS during port %0d reset is %h", h, d));

    // first access goes to the block the commit added
    cycles(int'(rng.below(100)));
    first = first_request(h, round[0] ? OP_WR : OP_RD,
                          env.ref_model.hpa_of(h, 0, {hb, 27'(64 * rng.below(1 << 21))}));
    env.host[h].release_req = 1;
    wait_port_up(h);
    cycles(10);
    check_first_access(h, "port reset in a commit");
    rd(R_STATUS, d);
    pd_log::check(d[4+h] && !d[8+h], $sformatf("STATUS after port %0d reset is %h", h, d));
    rd_check(R_FM_IRQ_STATUS, 32'h8, 32'h8);
    wr(R_FM_IRQ_STATUS, 32'h8);
    traffic(h, 600, 250, 10, 500, 800);
  end
  cycles(2000);
endtask

// rst_n lands inside a commit; afterwards neither the old nor the new mappings exist
task t_rst_commit();
  bit [51:0] old[HOSTS][$];
  bit [31:0] fresh[$];
  bit [31:0] d;
  bit [51:0] unmapped;
  int offset;
  start();
  std_setup(4);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 700);
  cycles(2000 + int'(rng.below(1000)));
  for (int h = 0; h < HOSTS; h++) old[h] = env.gen[h].lines;
  for (int i = 0; i < 8; i++) begin
    bit [31:0] v = map_word(i % HOSTS, std_hblk(i % HOSTS, 4 + i / HOSTS), alloc_pool());
    fresh.push_back(v);
    map_cmd(v);
  end
  begin
    pd_dec_t c = env.ref_model.shadow[1][0];
    c.base = c.base + 24'h10;
    set_dec(1, 0, c);
  end

  unmapped = env.ref_model.hpa_of(3, 0, {fresh[3][22:12], 27'h40});

  // the commit write may end before, in or after the reset
  offset = int'(rng.below(20));
  $display("[%0d] rst_n %0d cycles into a commit", env.now, offset);
  fork
    begin
      bit e;
      env.apb.write(R_COMMIT, 32'h1, e);
      $display("[%0d] commit write ended, aborted %0d, pslverr %0d", env.now, env.apb.aborted, e);
    end
    begin
      cycles(offset);
      stop_traffic();
      global_reset(12);
    end
  join
  rd(R_STATUS, d);
  pd_log::check(!d[0], "STATUS.INIT_DONE set right after rst_n");

  // first accesses after the sweep, none mapped
  void'(first_request(0, OP_RD, old[0][0]));
  void'(first_request(1, OP_WR, old[1][0]));
  void'(first_request(2, OP_PWR, old[2][0]));
  void'(first_request(3, OP_RD, unmapped));
  wait_init(0);
  cycles(20);
  for (int h = 0; h < HOSTS; h++) check_first_access(h, "rst_n in a commit");

  // the tables hold nothing of the interrupted commit
  foreach (fresh[i]) begin
    wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, fresh[i][10:0]});
    rd_check(R_TBL_DATA0, {23'h0, 4'h0, 2'h0, BLK_DIRTY}, 32'h1FF);
    wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, fresh[i][25:24], 1'b0, fresh[i][22:12]});
    rd_check(R_TBL_DATA0, 0, 32'h3FFF);
  end
  rd_check(hreg(1, O_DEC_CTRL), 0, 32'hF_0771);
  clean_pool();

  // old layout and the interrupted commands again; old data still there
  std_setup(4, 0, 1);
  foreach (fresh[i]) map_cmd(fresh[i]);
  commit();
  for (int h = 0; h < HOSTS; h++) begin
    std_traffic(h);
    env.gen[h].lines = old[h];
    foreach (old[h][i]) void'(req(h, OP_RD, old[h][i]));
  end
  drain();
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 700);
  cycles(3000);
endtask
