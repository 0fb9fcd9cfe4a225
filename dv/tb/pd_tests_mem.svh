// Outstanding IDs are followed on the wires as the specification defines them, so that every beat
// the memory model calls stray is one and no other beat is. A request handshaken in a cycle opens
// its ID from the next cycle.
bit [255:0] watch_rd_open[CHANS];
bit [255:0] watch_wr_open[CHANS];
int watch_info[CHANS][$];

task proto_watch();
  forever begin
    @(negedge vif.clk);
    #2;
    if (vif.rst_n !== 1'b1) begin
      for (int c = 0; c < CHANS; c++) begin
        watch_rd_open[c] = 0;
        watch_wr_open[c] = 0;
      end
      continue;
    end
    for (int c = 0; c < CHANS; c++) begin
      if (vif.axi_rvalid[c] && vif.axi_rready[c]) begin
        bit [7:0] id = vif.axi_rid[c*8+:8];
        bit known = watch_rd_open[c][id];
        if (known && vif.axi_rlast[c]) watch_rd_open[c][id] = 0;
        else watch_info[c].push_back(c | (known ? 0 : 4) | (vif.axi_rlast[c] ? 0 : 8));
      end
      if (vif.axi_bvalid[c] && vif.axi_bready[c]) begin
        bit [7:0] id = vif.axi_bid[c*8+:8];
        if (watch_wr_open[c][id]) watch_wr_open[c][id] = 0;
        else watch_info[c].push_back(c | 2 | 4);
      end
      if (vif.axi_arvalid[c] && vif.axi_arready[c]) watch_rd_open[c][vif.axi_arid[c*8+:8]] = 1;
      if (vif.axi_awvalid[c] && vif.axi_awready[c]) watch_wr_open[c][vif.axi_awid[c*8+:8]] = 1;
    end
  end
endtask

int watch_checked[CHANS];

// the stray beats since the last call, as sent against as seen
task proto_watch_check(string what);
  $display("%s: stray beats sent %0d and %0d, seen on the wires %0d and %0d", what, env.mem[0].strays.size(),
           env.mem[1].strays.size(), watch_info[0].size(), watch_info[1].size());
  for (int c = 0; c < CHANS; c++) begin
    int n = env.mem[c].strays.size();
    int bad = 0;
    pd_log::check(watch_info[c].size() == n,
                  $sformatf("%s: %0d stray beats seen on the wires of axi%0d, the memory model sent %0d", what,
                            watch_info[c].size(), c, n));
    for (int i = watch_checked[c]; i < n && i < watch_info[c].size(); i++)
      if (watch_info[c][i] != env.mem[c].strays[i].info) begin
        bad++;
        if (bad < 5)
          pd_log::err($sformatf("%s: stray beat %0d of axi%0d in cycle %0d has INFO %h on the wires, the model sent %h",
                                what, i, c, env.mem[c].strays[i].cycle, watch_info[c][i], env.mem[c].strays[i].info));
      end
    if (bad == 0) pd_log::ok();
    else $display("%s: %0d stray beats of axi%0d differ in INFO", what, bad, c);
    watch_checked[c] = n;
  end
endtask

// the fabric manager's log read live as software does: each head is the oldest report of its source
// the model holds, a stray beat has no address, and OVERFLOW keeps the model's count
task proto_pop(output int n);
  pd_err_rec r;
  bit [31:0] head;
  n = 0;
  forever begin
    string e;
    log_head(LOG_FM, r, head, 1);
    if (!head[0]) break;
    pd_log::check(int'(head[15:12]) <= env.err_ref.held[LOG_FM].size() &&
                  int'(head[31:16]) == env.err_ref.overflow[LOG_FM],
                  $sformatf("fabric manager log: COUNT %0d OVERFLOW %0d, the model holds %0d and counts %0d",
                            head[15:12], head[31:16], env.err_ref.held[LOG_FM].size(),
                            env.err_ref.overflow[LOG_FM]));
    pd_log::check(r.avalid || r.addr == 0,
                  $sformatf("fabric manager log: address registers read %h with AVALID 0", r.addr));
    e = env.err_ref.take(LOG_FM, r);
    if (e != "") pd_log::err(e);
    else pd_log::ok();
    wr(log_base(LOG_FM) + 16'hC, 32'h1);
    n++;
  end
endtask

task host_logs_empty(string what);
  for (int h = 0; h < HOSTS; h++) begin
    bit [31:0] d;
    rd(log_base(h), d);
    pd_log::check(d == 0, $sformatf("%s: host%0d log head reads %h, expected an empty log", what, h, d));
  end
endtask

function int strays_sent();
  int n = 0;
  for (int c = 0; c < CHANS; c++) n += env.mem[c].strays.size();
  return n;
endfunction

task strays_wait(int limit = 20000);
  int k = 0;
  while (k < limit) begin
    bit left = 0;
    for (int c = 0; c < CHANS; c++) if (env.mem[c].stray_q.size() != 0 || env.mem[c].stray_left > 0) left = 1;
    if (!left) break;
    cycles(10);
    k += 10;
  end
  pd_log::check(k < limit, "stray beats still waiting to be sent");
  cycles(4);
endtask

// R and B beats the block did not ask for, mixed into traffic on private and shared blocks: each is
// logged once for the fabric manager alone and changes nothing else
task t_mem_proto();
  longint kinds0[CHANS][4];
  longint got[HOSTS][TC_N];
  int sent0, popped, n;
  int early_checked = 0;
  fork
    proto_watch();
  join_none
  tel_start();
  sf_setup(1, 2);
  irq_setup();
  backpressure(100, 30);
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 250, 0, 500, 900);
    env.gen[h].shr_pm = 300;
  end
  cycles(500);

  // spaced stray beats of every kind, popped as they land
  for (int c = 0; c < CHANS; c++) begin
    kinds0[c] = env.mem[c].n_stray;
    env.mem[c].stray_pm = 30;
  end
  sent0 = strays_sent();
  popped = 0;
  for (int i = 0; i < 40; i++) begin
    cycles(150 + int'(rng.below(100)));
    proto_pop(n);
    popped += n;
    if (i % 10 == 9) host_logs_empty("spaced stray beats");
  end
  for (int c = 0; c < CHANS; c++) env.mem[c].stray_pm = 0;
  cycles(400);
  proto_pop(n);
  popped += n;
  pd_log::check(popped == strays_sent() - sent0 && env.err_ref.held[LOG_FM].size() == 0,
                $sformatf("spaced stray beats: %0d sent, %0d log entries read, %0d left in the model",
                          strays_sent() - sent0, popped, env.err_ref.held[LOG_FM].size()));
  log_drain(LOG_FM, 1, n);
  for (int c = 0; c < CHANS; c++)
    for (int k = 0; k < 4; k++)
      pd_log::check(env.mem[c].n_stray[k] > kinds0[c][k],
                    $sformatf("no stray beat of kind %0d was sent on channel %0d", k, c));
  proto_watch_check("spaced stray beats");
  $display("spaced stray beats: %0d sent and logged", popped);
  irq_check("spaced stray beats");

  // twelve on the read returns of channel 1 with no pop: the log fills, OVERFLOW counts the rest
  for (int i = 0; i < 12; i++)
    env.mem[1].stray_q.push_back(i % 3 == 0 ? STRAY_R_UNKNOWN : i % 3 == 1 ? STRAY_R_EARLY : STRAY_R_BOTH);
  strays_wait();
  proto_watch_check("twelve stray beats");
  cycles(300);
  log_drain(LOG_FM, 1, n);
  pd_log::check(n == ERRLOG_DEPTH, $sformatf("twelve stray beats: %0d entries read, expected %0d", n, ERRLOG_DEPTH));
  wr(log_base(LOG_FM) + 16'hC, 32'h2);
  env.err_ref.overflow[LOG_FM] = 0;
  rd_check(log_base(LOG_FM), 0);
  irq_check("twelve stray beats");

  // a burst on all four sources may lose events at capture, and the log's OVERFLOW counts those too
  env.err_ref.sync(LOG_FM);
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].stray_gap = 0;
    env.mem[c].stray_left = 30;
    env.mem[c].stray_pm = 400;
  end
  strays_wait();
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].stray_pm = 0;
    env.mem[c].stray_left = -1;
    env.mem[c].stray_gap = 64;
  end
  proto_watch_check("burst of stray beats");
  cycles(600);
  log_drain(LOG_FM, 0, n);
  pd_log::check(n == ERRLOG_DEPTH, $sformatf("burst of stray beats: %0d entries read, expected %0d", n, ERRLOG_DEPTH));
  for (int h = 0; h < HOSTS; h++) begin
    log_drain(h, 1, n);
    pd_log::check(n == 0, $sformatf("host%0d log held %0d entries", h, n));
  end
  irq_check("burst of stray beats");

  // the traffic around them completes, a read named by an early beat completes only after its proper
  // beat, and telemetry counts none of them
  drain();
  tel_check_all();
  tel_snapshot(0, got, 1);
  for (int c = 0; c < CHANS; c++)
    foreach (env.mem[c].strays[i]) begin
      pd_axi_stray s = env.mem[c].strays[i];
      pd_txn t;
      if (s.kind != STRAY_R_EARLY) continue;
      pd_log::check(s.ent.last > s.cycle,
                    $sformatf("axi%0d: read ID %h sent no proper beat after its early one", c, s.id));
      t = s.ent.txn;
      if (t == null || t.shared || t.refused) continue;
      pd_log::check(t.done_cycle > s.ent.last,
                    $sformatf("host%0d: read tag %h completed in cycle %0d, its proper beat came in cycle %0d",
                              t.host, t.tag, t.done_cycle, s.ent.last));
      early_checked++;
    end
  pd_log::check(early_checked > 5, $sformatf("only %0d private reads were named by an early beat", early_checked));
  $display("stray beats sent %0d, private reads named by an early beat %0d", strays_sent(), early_checked);
  sf_quiet_check();
endtask
