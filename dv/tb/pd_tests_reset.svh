localparam int RST_DC = 0;
localparam int RST_NDC = 1;
localparam int RST_SNP = 2;

// cycles over which the other hosts' lines are counted from each credit handed out
localparam int RST_WINDOW = 2000;

int rst_edges;
longint rst_lines_cal;
longint rst_cycles_cal;
longint rst_lines_trial;
longint rst_cycles_trial;

function string rst_kind_name(int kind);
  case (kind)
    RST_DC:  return "data completion";
    RST_NDC: return "no-data completion";
    default: return "snoop";
  endcase
endfunction

// At every rising edge, where the host samples the port, a port whose host_rst_n or
// host_ready is low presents no completion, snoop or credit, and host_ready is low
// while host_rst_n is.
task rst_watch();
  forever begin
    @(negedge vif.clk);
    #4;
    if (vif.rst_n === 1'b1)
      for (int h = 0; h < HOSTS; h++) begin
        string what = "";
        if (vif.host_rst_n[h] === 1'b1 && vif.host_ready[h] === 1'b1) continue;
        rst_edges++;
        if (vif.host_rst_n[h] !== 1'b1 && vif.host_ready[h] !== 1'b0) what = {what, " host_ready"};
        if (vif.host_ndc_vld[h] !== 1'b0) what = {what, " no-data completion"};
        if (vif.host_dc_vld[h] !== 1'b0) what = {what, " data completion"};
        if (vif.host_snp_vld[h] !== 1'b0) what = {what, " snoop"};
        if (vif.pd_cdt_req[h*2+:2] !== 2'b0 || vif.pd_cdt_wd[h*2+:2] !== 2'b0 || vif.pd_cdt_snp_rsp[h*2+:2] !== 2'b0)
          what = {what, " credit"};
        if (what != "")
          pd_log::err($sformatf(
                      "host%0d:%s at the rising edge after cycle %0d, host_rst_n %b host_ready %b",
                      h,
                      what,
                      env.now,
                      vif.host_rst_n[h],
                      vif.host_ready[h]
                      ));
      end
  end
endtask

function longint rst_others_lines(int u);
  longint n = 0;
  for (int h = 0; h < HOSTS; h++) if (h != u) n += env.lines_by_host[h];
  return n;
endfunction

function void rst_hold(int u, int kind, bit on);
  pd_host hp = env.host[u];
  case (kind)
    RST_DC: begin
      hp.hold_dc = on;
      hp.buf_dc  = on ? 0 : 64;
    end
    RST_NDC: begin
      hp.hold_ndc = on;
      hp.buf_ndc  = on ? 0 : 64;
    end
    default: begin
      hp.hold_snp = on;
      hp.buf_snp  = on ? 0 : 16;
    end
  endcase
endfunction

// a port reset and the access in the first cycle the port can take one afterwards
task rst_cycle(int u, bit [1:0] op, bit [51:0] addr, string what, input bit assert_now = 1);
  pd_txn first;
  if (assert_now) begin
    env.host[u].reset_req = 1;
    cycles(1);
  end
  cycles(20);
  first = first_request(u, op, addr);
  env.host[u].release_req = 1;
  wait_port_up(u);
  cycles(10);
  check_first_access(u, what);
  wait_done(first);
endtask

// The item of a kind that waits at the block for host u's credit alone: a read whose
// data has returned, a write whose response has returned, or a snoop of a line u read
// that blocks host w's write.
task rst_item(int kind, int u, int w, int c, bit [34:0] key, output pd_txn t);
  int n = 0;
  if (kind == RST_SNP) begin
    pd_txn r = req(u, OP_RD, haddr(u, key));
    wait_done(r);
    t = req(w, OP_WR, haddr(w, key), rng.line());
    cycles(400);
    pd_log::check(!t.axi_seen, $sformatf(
                  "host%0d write to line %h reached AXI before host%0d answered its snoop", w, key, u));
    return;
  end
  t = req(u, kind == RST_DC ? OP_RD : OP_WR, line_on_chan(u, c), rng.line());
  while (!t.resp_seen && n < 5000) begin
    cycles(1);
    n++;
  end
  pd_log::check(t.resp_seen, $sformatf("host%0d tag %h never had its AXI response", u, t.tag));
  cycles(40);
endtask

// hands one credit of the kind to host u, and returns the cycle in which it is driven
task rst_give(int u, int kind, output longint g);
  case (kind)
    RST_DC:  env.host[u].give_dc = 1;
    RST_NDC: env.host[u].give_ndc = 1;
    default: env.host[u].give_snp = 1;
  endcase
  cycles(1);
  g = env.host[u].give_cycle;
  pd_log::check(g == env.now, "the test credit was not driven in the next cycle");
endtask

// a credit driven straight onto the port for this cycle, past the host agent
function void rst_present_credit(int u, int kind);
  case (kind)
    RST_DC:  vif.host_cdt_dc[u*2+:2] = 2'd1;
    RST_NDC: vif.host_cdt_ndc[u*2+:2] = 2'd1;
    default: vif.host_cdt_snp[u*2+:2] = 2'd1;
  endcase
endfunction

// cycle in which host u saw the item after credit cycle g, or -1
function longint rst_seen(int kind, int u, pd_txn t, longint g);
  if (kind != RST_SNP) return t.done_cycle;
  foreach (env.host[u].snp_cycle_log[i]) if (env.host[u].snp_cycle_log[i] >= g) return env.host[u].snp_cycle_log[i];
  return -1;
endfunction

function bit [34:0] rst_next_key(int kind, ref bit [34:0] keys[$]);
  if (kind != RST_SNP) return '0;
  if (keys.size() == 0) begin
    pd_log::err("out of shared lines for snoop trials");
    return '0;
  end
  return keys.pop_front();
endfunction

// One item let out by a credit with no reset, which must reach the port the same
// number of cycles after its credit as on every other try. Its window is the
// other hosts' throughput without a reset.
task rst_control(int kind, int u, int w, int c, ref bit [34:0] keys[$], inout int lat);
  pd_txn t;
  longint g, seen, l0;
  rst_item(kind, u, w, c, rst_next_key(kind, keys), t);
  l0 = rst_others_lines(u);
  rst_give(u, kind, g);
  cycles(60);
  seen = rst_seen(kind, u, t, g);
  pd_log::check(seen > g, $sformatf("host%0d: no %s within 60 cycles of a credit", u, rst_kind_name(kind)));
  if (seen > g) begin
    if (lat < 0) lat = int'(seen - g);
    pd_log::check(
        int'(seen - g) == lat, $sformatf(
        "host%0d: %s %0d cycles after its credit, %0d on an earlier try", u, rst_kind_name(kind), seen - g, lat));
  end
  if (kind == RST_SNP) wait_done(t);
  while (env.now < g + RST_WINDOW) cycles(1);
  rst_lines_cal += rst_others_lines(u) - l0;
  rst_cycles_cal += env.now - g;
  $display("other hosts without a reset: %0.4f lines a cycle", real'(rst_others_lines(u) - l0) / real'(env.now - g));
endtask

// port reset of host u asserted at each offset from -2 to +2 cycles of the cycle in which
// the item would be taken at the port
task rst_offsets(int kind, int u, int w, int c, ref bit [34:0] keys[$]);
  int  lat;
  real ratio;
  rst_lines_cal = 0;
  rst_cycles_cal = 0;
  rst_lines_trial = 0;
  rst_cycles_trial = 0;
  rst_hold(u, kind, 1);
  rst_cycle(u, kind == RST_DC ? OP_WR : OP_RD, line_on_chan(u, c), "port reset that holds back credits");
  lat = -1;
  for (int i = 0; i < 2; i++) rst_control(kind, u, w, c, keys, lat);
  $display("host%0d %s leaves %0d cycles after its credit", u, rst_kind_name(kind), lat);
  if (lat < 1) return;

  // each reset follows a try without one, so a drift of the traffic falls on both alike
  for (int k = -2; k <= 2; k++) begin
    pd_txn t;
    longint g, seen, l0;
    rst_control(kind, u, w, c, keys, lat);
    rst_item(kind, u, w, c, rst_next_key(kind, keys), t);
    l0 = rst_others_lines(u);
    if (lat + k > 0) begin
      rst_give(u, kind, g);
      if (lat + k - 1 > 0) cycles(lat + k - 1);
      env.host[u].reset_req = 1;
      cycles(1);
    end else begin
      // The item leaves so soon after its credit that the reset comes first. The
      // credit is then presented in a cycle of the reset, where it must be ignored.
      env.host[u].reset_req = 1;
      cycles(1);
      if (lat + k < 0) cycles(-(lat + k));
      g = env.now;
      rst_present_credit(u, kind);
    end
    pd_log::check(env.host[u].rst_assert_cycle == g + lat + k, $sformatf(
                  "port reset asserted in cycle %0d, %0d intended", env.host[u].rst_assert_cycle, g + lat + k));
    rst_cycle(u, kind == RST_DC ? OP_WR : OP_RD, line_on_chan(u, c), $sformatf(
              "port reset %0d cycles from a %s", k, rst_kind_name(kind)), 0);
    if (kind == RST_SNP) wait_done(t);
    seen = rst_seen(kind, u, t, g);
    $display("reset at offset %0d of a %s due in cycle %0d: seen in cycle %0d", k, rst_kind_name(kind), g + lat, seen);
    if (k > 0)
      pd_log::check(
          seen == g + lat, $sformatf(
          "host%0d: %s due in cycle %0d before the reset was seen in cycle %0d", u, rst_kind_name(kind), g + lat, seen
          ));
    else
      pd_log::check(seen < 0, $sformatf(
                    "host%0d: %s due in cycle %0d was taken in cycle %0d with the port in reset from cycle %0d",
                    u,
                    rst_kind_name(
                        kind
                    ),
                    g + lat,
                    seen,
                    g + lat + k
                    ));
    while (env.now < g + RST_WINDOW) cycles(1);
    rst_lines_trial += rst_others_lines(u) - l0;
    rst_cycles_trial += env.now - g;
    $display("other hosts through the reset: %0.4f lines a cycle", real'(rst_others_lines(u
             ) - l0) / real'(env.now - g));
  end
  rst_hold(u, kind, 0);

  // the other hosts' throughput through the resets against the same windows without one
  ratio = (real'(rst_lines_trial) / real'(rst_cycles_trial)) / (real'(rst_lines_cal) / real'(rst_cycles_cal));
  $display("other hosts around a %s: %0.4f lines a cycle through the resets, %0.4f without, ratio %0.4f",
           rst_kind_name(kind), real'(rst_lines_trial) / real'(rst_cycles_trial),
           real'(rst_lines_cal) / real'(rst_cycles_cal), ratio);
  pd_log::check(ratio >= 0.97, $sformatf("other hosts kept %0.4f of their throughput through the port resets", ratio));
endtask

// every accepted tag of the other hosts completed once
task rst_others_check(int u);
  drain();
  for (int h = 0; h < HOSTS; h++)
    if (h != u)
      pd_log::check(
          env.host[h].outst.num() == 0 && env.host[h].n_done == env.host[h].n_sent && env.host[h].n_dropped == 0,
          $sformatf(
          "host%0d sent %0d, completed %0d, dropped %0d, %0d open",
          h,
          env.host[h].n_sent,
          env.host[h].n_done,
          env.host[h].n_dropped,
          env.host[h].outst.num()
          ));
  $display("%0d rising edges checked with a port in reset", rst_edges);
  pd_log::check(rst_edges > 100, "too few rising edges seen with a port in reset");
endtask

// A data completion and a no-data completion of host u wait only for u's credit; the port
// reset is asserted at each offset around the cycle the credit makes them leave. The other
// hosts flood, their reads kept off the channel of u's reads while the data completion
// is timed, so that read-return buffer serves u alone.
task t_port_reset_cpl_offset();
  int u, c;
  bit [34:0] none[$];
  start();
  std_setup(4);
  fork
    rst_watch();
  join_none
  backpressure(0, 0);
  u = int'(rng.below(HOSTS));
  c = int'(rng.below(CHANS));
  env.gen[u].enable = 0;
  for (int h = 0; h < HOSTS; h++)
    if (h != u) begin
      flood(h);
      env.gen[h].rd_avoid_chan = c;
    end
  cycles(2000);
  rst_offsets(RST_DC, u, u, c, none);
  for (int h = 0; h < HOSTS; h++) env.gen[h].rd_avoid_chan = -1;
  rst_offsets(RST_NDC, u, u, c, none);
  rst_others_check(u);
endtask

// A write of host w to a line of a shared block that host u has read waits for u's snoop,
// which waits for u's snoop credit; the port reset of u is asserted at each offset around
// the cycle the credit makes the snoop leave. The write must finish either way, and the
// two other hosts flood.
task t_port_reset_snp_offset();
  int u, w;
  bit [10:0] pb;
  bit [34:0] keys[$];
  start();
  std_setup(4);
  fork
    rst_watch();
  join_none
  backpressure(0, 0);
  u = int'(rng.below(HOSTS));
  w = (u + 1 + int'(rng.below(HOSTS - 1))) % HOSTS;
  share_block(w, 0, 4'(1 << u) | 4'(1 << w), 0, pb);
  while (keys.size() < 12) begin
    bit [34:0] k = key_of_pool_line({pb, 21'(rng.below(1 << 21))});
    bit fresh = 1;
    foreach (keys[i]) if (keys[i] == k) fresh = 0;
    if (fresh) keys.push_back(k);
  end
  env.gen[u].enable = 0;
  for (int h = 0; h < HOSTS; h++) if (h != u) traffic(h, 667, 0, 0, 0, h == w ? 300 : 1000);
  cycles(2000);
  rst_offsets(RST_SNP, u, w, 0, keys);
  rst_others_check(u);
  sf_quiet_check();
endtask

// Snoop time-out against a port reset

localparam int SPTO_TICK = 64;

longint spto_send0;
longint spto_tick0;
longint spto_lag;

// irq_fm rises spto_lag cycles after the cycle of a status event. A reserved opcode seen at the
// port in cycle T is a PROTO_ERR event of cycle T + 1.
task spto_lag_measure();
  pd_txn t;
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_PROTO_ERR);
  wr(R_FM_IRQ_STATUS, 32'h3FF);
  t = req(3, OP_RSVD, 52'h0);
  irq_watch(env.now + 30);
  wait_done(t);
  pd_log::check(irq_rise >= 0, "no PROTO_ERR interrupt for a reserved opcode");
  spto_lag = irq_rise - (t.send_cycle + 1);
  $display("irq_fm rises %0d cycles after the cycle of its event", spto_lag);
  wr(R_FM_IRQ_STATUS, 32'h3FF);
  wr(R_PORT_ERR, 32'hF);
  spec_perr_empty(1);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SNP_TIMEOUT);
endtask

// Host 3 writes a line that the hosts in silent have read and never answer for. With trial set,
// host u's port reset is asserted off cycles from the tick at which the time-out is due; a
// round without a trial finds that tick. Writes are sent a whole number of ticks after the first,
// so every round has the same phase against the tick.
task spto_round(bit [3:0] silent, bit trial, int u, int off, string what);
  bit [34:0] k = shared_line(int'(rng.below(2)));
  pd_txn reads[$];
  pd_txn w;
  longint send, due, rst_at, seen, acked;
  bit [3:0] counted;
  bit [31:0] d;
  int n;
  for (int h = 0; h < HOSTS; h++) if (silent[h]) reads.push_back(rd_line(h, k));
  wait_all(reads);
  for (int h = 0; h < HOSTS; h++) env.host[h].silent = silent[h];
  wr(R_FM_IRQ_STATUS, 32'h3FF);
  for (int h = 0; h < HOSTS; h++) wr(R_SF_TO_CNT + 16'(4 * h), 0);

  send = env.now + 4;
  if (spto_send0 >= 0)
    send += (longint'(SPTO_TICK) - (send - spto_send0) % longint'(SPTO_TICK)) % longint'(SPTO_TICK);
  due = spto_send0 >= 0 ? spto_tick0 + (send - spto_send0) : -1;
  rst_at = due + longint'(off);
  if (trial && due < 0) pd_log::err("a trial round before the tick is known");
  while (env.now < send - 1) cycles(1);
  w = wr_line(3, k);
  fork
    irq_watch(send + longint'(8 * SPTO_TICK));
    if (trial) begin
      while (env.now < rst_at - 1) cycles(1);
      env.host[u].reset_req = 1;
      cycles(1);
      pd_log::check(env.host[u].rst_assert_cycle == rst_at, $sformatf(
                    "%s: port reset asserted in cycle %0d, planned %0d", what, env.host[u].rst_assert_cycle, rst_at));
    end
  join
  wait_done(w, 5000);
  pd_log::check(w.send_cycle == send, $sformatf("%s: write sent in cycle %0d, planned %0d", what, w.send_cycle, send));
  seen = irq_rise >= 0 ? irq_rise - spto_lag : -1;

  // the port is in reset at the tick from its first cycle on
  counted = env.err_ref.timeout_tick(silent, trial && rst_at <= due ? 4'(1 << u) : 4'h0);
  if (spto_send0 < 0) begin
    spto_send0 = send;
    spto_tick0 = seen;
    due = seen;
    pd_log::check(seen >= 0, "no time-out in the first round");
  end
  $display("%s: write sent %0d, time-out due %0d, port reset %0d, SNP_TIMEOUT seen %0d, write at memory %0d", what,
           send, due, trial ? rst_at : -1, seen, w.w_cycle);
  if (counted != 0) pd_log::check(seen == due, $sformatf("%s: time-out in cycle %0d, due in %0d", what, seen, due));
  else pd_log::check(seen < 0, $sformatf("%s: SNP_TIMEOUT raised in cycle %0d with every missing host in reset", what, seen));
  for (int h = 0; h < HOSTS; h++) begin
    sf_to_cnt(h, n);
    pd_log::check(n == int'(counted[h]), $sformatf("%s: SF_TO_CNT[%0d] is %0d, expected %0d", what, h, n, counted[h]));
  end
  rd(R_FM_IRQ_STATUS, d);
  pd_log::check(d[FM_SNP_TIMEOUT] == (counted != 0), $sformatf("%s: FM_IRQ_STATUS.SNP_TIMEOUT %0d, expected %0d", what,
                                                               d[FM_SNP_TIMEOUT], counted != 0));

  // the write waits for every snoop until the time-out or the reset answers it
  acked = -1;
  for (int h = 0; h < HOSTS; h++)
    if (silent[h]) begin
      longint a = trial && h == u && rst_at <= due ? rst_at : due;
      if (a > acked) acked = a;
    end
  pd_log::check(w.w_cycle >= acked, $sformatf("%s: write at memory in cycle %0d, before its last snoop was answered in %0d",
                                              what, w.w_cycle, acked));

  // the failed hosts are reset
  for (int h = 0; h < HOSTS; h++) if (silent[h] && !env.host[h].in_reset) env.host[h].reset_req = 1;
  cycles(20);
  for (int h = 0; h < HOSTS; h++)
    if (silent[h]) begin
      env.host[h].silent = 0;
      env.host[h].release_req = 1;
    end
  for (int h = 0; h < HOSTS; h++) if (silent[h]) wait_port_up(h);
  logs_expect_some(int'(counted != 0), what);
endtask

// every log against the model, with n entries in all, and the model emptied with the logs so a
// mismatch is reported in its own round only
task logs_expect_some(int want, string what);
  int n;
  cycles(400);
  logs_check(1, n);
  pd_log::check(n == want, $sformatf("%s: %0d log entries read, expected %0d", what, n, want));
  for (int g = 0; g <= LOG_FM; g++) env.err_ref.sync(g);
endtask

task t_sf_timeout_port_reset();
  int offs[9] = '{-8, -3, -2, -1, 0, 1, 2, 3, 8};
  start();
  sf_setup(2);
  spto_lag_measure();
  sf_tick(SPTO_TICK);
  spto_send0 = -1;
  spto_round(4'b0010, 0, 0, 0, "first time-out");

  // host 1 alone silent; a round without a reset before each keeps the tick checked
  foreach (offs[i]) begin
    spto_round(4'b0010, 0, 0, 0, $sformatf("control before offset %0d", offs[i]));
    spto_round(4'b0010, 1, 1, offs[i], $sformatf("host 1 reset %0d cycles from the tick", offs[i]));
  end

  // hosts 1 and 2 silent and one of them reset, so the tick still times out the other
  for (int off = -1; off <= 1; off++)
    for (int u = 1; u <= 2; u++) begin
      spto_round(4'b0110, 0, 0, 0, $sformatf("control before host %0d at offset %0d", u, off));
      spto_round(4'b0110, 1, u, off, $sformatf("hosts 1 and 2 silent, host %0d reset %0d cycles from the tick", u, off));
    end
  drain();
  sf_quiet_check(4'b0110);
endtask
