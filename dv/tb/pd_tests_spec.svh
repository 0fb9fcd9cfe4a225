localparam int PERR_DEPTH = 8;
localparam bit [31:0] PERR_FIELDS = 32'hFFFF_007F;
localparam bit [31:0] STATUS_PORTS = 32'hFF1;

// error responses taken on either channel, by cycle
longint spec_berr[$];

// An APB transfer whose setup phase is driven in cycle setup and whose access phase is held
// until PREADY, whatever rst_n does. done is the cycle in which PREADY was high.
task spec_apb(longint setup, bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
              output bit slverr, output longint done, input bit [3:0] strb = 4'hF);
  int waits = 0;
  while (env.now < setup) cycles(1);
  if (env.now != setup) pd_log::err($sformatf("apb setup planned for cycle %0d, driven in %0d", setup, env.now));
  vif.apb_psel = 1;
  vif.apb_penable = 0;
  vif.apb_pwrite = write;
  vif.apb_paddr = addr;
  vif.apb_pwdata = wdata;
  vif.apb_pstrb = write ? strb : 4'h0;
  vif.apb_pprot = 3'h0;
  cycles(1);
  vif.apb_penable = 1;
  forever begin
    #3;
    if (vif.apb_pready === 1'b1) break;
    waits++;
    if (waits > 500) begin
      pd_log::err($sformatf("apb: no pready at %h", addr));
      break;
    end
    cycles(1);
  end
  done = env.now;
  rdata = vif.apb_prdata;
  slverr = vif.apb_pslverr;
  cycles(1);
  vif.apb_psel = 0;
  vif.apb_penable = 0;
  vif.apb_pwrite = 0;
endtask

// reserved opcodes on the ports named, all presented in the cycle after the call
task spec_rsvd(bit [3:0] ports, output pd_txn ts[HOSTS]);
  for (int h = 0; h < HOSTS; h++)
    if (ports[h]) begin
      if (env.host[h].pending != null || env.host[h].q.size() != 0 || env.host[h].req_cdt == 0)
        pd_log::err($sformatf("host%0d cannot send in the next cycle", h));
      ts[h] = req(h, OP_RSVD, 52'h0);
    end
  cycles(1);
  for (int h = 0; h < HOSTS; h++)
    if (ports[h]) pd_log::check(ts[h].send_cycle == env.now, $sformatf("host%0d sent in cycle %0d, expected %0d", h, ts[h].send_cycle, env.now));
endtask

task spec_perr_empty(int n);
  bit [31:0] d;
  int k = 0;
  do begin
    rd(R_PERR_LOG, d);
    if (d[0]) k++;
  end while (d[0] && k <= PERR_DEPTH);
  pd_log::check(k == n, $sformatf("PERR_LOG held %0d entries, expected %0d", k, n));
endtask

// APB at the first edges after rst_n

// The reset falls 12 cycles from now and rises 8 cycles later, in cycle rise. The setup phase
// of the transfer is driven in cycle rise + setup_off, so an offset of -9 opens it before the
// fall. Offsets below 2 must end in PSLVERR in cycle rise + 3.
task apb_rst_case(int setup_off, bit write, bit [15:0] addr, bit [31:0] wdata, bit [31:0] exp_rdata = 0,
                  bit [31:0] mask = '1);
  longint fall = env.now + 12;
  longint rise = fall + 8;
  bit exp_err = setup_off < 2;
  bit [31:0] rdata;
  bit slverr;
  longint done;
  string what = $sformatf("%s %h set up %0d cycles from the rise", write ? "write" : "read", addr, setup_off);

  fork
    spec_apb(rise + longint'(setup_off), write, addr, wdata, rdata, slverr, done);
    begin
      while (env.now < fall - 1) cycles(1);
      env.rst_assert_req = 1;
      while (env.now < rise - 1) cycles(1);
      env.rst_release_req = 1;
      cycles(1);
      pd_log::check(env.rst_release_cycle == rise, "rst_n did not rise in the planned cycle");
    end
  join

  pd_log::check(done == rise + 3, $sformatf("%s: pready %0d cycles from the rise, expected 3", what, done - rise));
  pd_log::check(slverr == exp_err, $sformatf("%s: pslverr %0d, expected %0d", what, slverr, exp_err));
  if (!write) begin
    if (exp_err) pd_log::check(rdata == 0, $sformatf("%s: refused read returned %h", what, rdata));
    else pd_log::check((rdata & mask) == (exp_rdata & mask), $sformatf("%s: read %h, expected %h (mask %h)", what, rdata, exp_rdata, mask));
  end else rd_check(addr, exp_err ? 32'h0 : wdata, 32'h3FF);
endtask

task t_apb_rst();
  cycles(10);
  env.rst_release_req = 1;
  cycles(5);

  // open when rst_n falls, and set up while it is low
  apb_rst_case(-9, 0, R_ID, 0);
  apb_rst_case(-9, 1, R_FM_IRQ_MASK, 32'h155);
  apb_rst_case(-3, 0, R_ID, 0);
  apb_rst_case(-3, 1, R_FM_IRQ_MASK, 32'h0AA);

  // set up at the first and second edges
  apb_rst_case(0, 0, R_ID, 0);
  apb_rst_case(0, 1, R_FM_IRQ_MASK, 32'h2AA);
  apb_rst_case(1, 0, R_ID, 0);
  apb_rst_case(1, 1, R_FM_IRQ_MASK, 32'h0F0);

  // the third edge takes the setup phase
  apb_rst_case(2, 0, R_ID, 0, 32'h5044_0001);
  apb_rst_case(2, 0, R_STATUS, 0, 32'h0000_0F00, STATUS_PORTS);
  apb_rst_case(2, 1, R_FM_IRQ_MASK, 32'h30F);
  wr(R_FM_IRQ_MASK, 0);
  wait_init();
endtask

// PERR_LOG nearly full

// fill errors of port 0, then one error on each port named in one cycle
task perr_round(int fill, bit [3:0] ports);
  pd_txn t;
  pd_txn ts[HOSTS];
  pd_txn logged[$];
  bit [31:0] d;
  bit [31:0] exp;
  bit lost = 0;

  for (int i = 0; i < fill; i++) begin
    t = req(0, OP_RSVD, 52'h0);
    wait_done(t);
    logged.push_back(t);
  end
  cycles(4);
  wr(R_PORT_ERR, 32'hF);

  spec_rsvd(ports, ts);
  for (int h = 0; h < HOSTS; h++)
    if (ports[h]) begin
      wait_done(ts[h]);
      if (logged.size() < PERR_DEPTH) logged.push_back(ts[h]);
      else lost = 1;
    end
  cycles(4);
  rd_check(R_PORT_ERR, 32'(ports), 32'hF);

  // entries in order, LOST only at the first read after the drop
  foreach (logged[i]) begin
    exp = {logged[i].tag, 9'h0, lost && i == 0, 2'(logged[i].host), 3'd3, 1'b1};
    rd(R_PERR_LOG, d);
    pd_log::check((d & PERR_FIELDS) == exp, $sformatf("fill %0d ports %b: PERR_LOG entry %0d reads %h, expected %h",
                                                      fill, ports, i, d & PERR_FIELDS, exp));
  end
  rd(R_PERR_LOG, d);
  pd_log::check(d[0] == 0 && d[6] == 0, $sformatf("fill %0d ports %b: PERR_LOG reads %h after %0d entries", fill,
                                                  ports, d, logged.size()));
endtask

task t_perr_full();
  start();
  perr_round(4, 4'hF);
  perr_round(5, 4'hF);
  perr_round(6, 4'hF);
  perr_round(7, 4'hF);
  perr_round(8, 4'hF);
  perr_round(7, 4'b1010);
  perr_round(6, 4'b1110);
endtask

// W1C clear against an event

// A W1C write of value to addr that must complete in cycle done, and errors of the ports named,
// each presented in cycle done + offs[h]. The write is checked to take no wait state.
task w1c_round(bit [15:0] addr, bit [31:0] value, bit [3:0] ports, int offs[HOSTS], output longint done,
               output longint sent[HOSTS]);
  longint setup = env.now + 6;
  longint plan = setup + 1;
  pd_txn ts[HOSTS];
  bit [31:0] rdata;
  bit slverr;

  fork
    spec_apb(setup, 1, addr, value, rdata, slverr, done);
    while (env.now <= plan + 3) begin
      for (int h = 0; h < HOSTS; h++) if (ports[h] && plan + longint'(offs[h]) == env.now + 1) ts[h] = req(h, OP_RSVD, 52'h0);
      cycles(1);
    end
  join
  pd_log::check(!slverr, $sformatf("W1C write to %h refused", addr));
  pd_log::check(done == plan, $sformatf("W1C write to %h took %0d wait states", addr, done - plan));
  for (int h = 0; h < HOSTS; h++)
    if (ports[h]) begin
      wait_done(ts[h]);
      sent[h] = ts[h].send_cycle;
      pd_log::check(sent[h] == plan + longint'(offs[h]), $sformatf("host%0d error sent at write %0d, planned %0d", h,
                                                                   sent[h] - done, offs[h]));
    end
  cycles(4);
endtask

task t_w1c_event();
  longint done;
  longint sent[HOSTS];
  int offs[HOSTS];
  bit [31:0] exp;
  pd_txn ts[HOSTS];
  int port;
  start();

  // PORT_ERR: each port at a different distance from the clear
  for (int r = 0; r < HOSTS; r++) begin
    for (int h = 0; h < HOSTS; h++) offs[h] = (h + r) % HOSTS - 2;
    rd_check(R_PORT_ERR, 0, 32'hF);
    w1c_round(R_PORT_ERR, 32'hF, 4'hF, offs, done, sent);
    exp = 0;
    for (int h = 0; h < HOSTS; h++) if (sent[h] >= done) exp[h] = 1;
    rd_check(R_PORT_ERR, exp, 32'hF);
    wr(R_PORT_ERR, 32'hF);
    spec_perr_empty(HOSTS);
  end

  // PROTO_ERR in FM_IRQ_STATUS, one port at a time
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_PROTO_ERR);
  for (int off = -3; off <= 2; off++) begin
    port = (off + 3) % HOSTS;
    offs[port] = off;
    rd_check(R_FM_IRQ_STATUS, 0, 32'h3FF);
    w1c_round(R_FM_IRQ_STATUS, 32'h3FF, 4'(1 << port), offs, done, sent);
    exp = sent[port] >= done ? 32'h1 << FM_PROTO_ERR : 32'h0;
    rd_check(R_FM_IRQ_STATUS, exp, 32'h3FF);
    pd_log::check(vif.irq_fm == exp[FM_PROTO_ERR], $sformatf("irq_fm %0d with FM_IRQ_STATUS %h", vif.irq_fm, exp));
    wr(R_FM_IRQ_STATUS, 32'h3FF);
    wr(R_PORT_ERR, 32'hF);
    spec_perr_empty(1);
  end

  // strobes select the bytes cleared
  spec_rsvd(4'b0010, ts);
  wait_done(ts[1]);
  cycles(4);
  wr(R_PORT_ERR, 32'hFFFF_FFFF, 0, 4'hE);
  rd_check(R_PORT_ERR, 32'h2, 32'hF);
  wr(R_FM_IRQ_STATUS, 32'hFFFF_FFFF, 0, 4'hE);
  rd_check(R_FM_IRQ_STATUS, 32'h1 << FM_PROTO_ERR, 32'h3FF);
  wr(R_PORT_ERR, 32'h2, 0, 4'h1);
  wr(R_FM_IRQ_STATUS, 32'h1, 0, 4'h1);
  rd_check(R_PORT_ERR, 0, 32'hF);
  rd_check(R_FM_IRQ_STATUS, 0, 32'h3FF);
  spec_perr_empty(1);
endtask

// SAN_ERR clear against error responses

task spec_b_watch();
  forever begin
    @(posedge vif.clk);
    for (int c = 0; c < CHANS; c++)
      if (vif.axi_bvalid[c] === 1'b1 && vif.axi_bready[c] === 1'b1 && vif.axi_bresp[c*2+:2] != 2'b00)
        spec_berr.push_back(env.now);
  end
endtask

task t_san_err_clear();
  bit [10:0] pb;
  bit [31:0] d;
  bit [31:0] rdata;
  bit slverr;
  longint done;
  int exp;
  int n;
  int edge_before = 0;
  int edge_at = 0;
  keep_clean = 0;
  start();
  pb = alloc_pool();
  backdoor_free(~(2048'(1) << pb));
  std_setup(1);
  fork
    spec_b_watch();
  join_none

  // a sanitize of the dirty block, running before any write fails
  map_cmd(map_word(0, next_hblk(0), pb));
  commit(0);
  n = 0;
  while (env.n_san_w < 200 && n < 20000) begin
    cycles(10);
    n += 10;
  end
  pd_log::check(env.n_san_w >= 200, "sanitize not under way");

  // 32 failed zero writes a round, and the clear after 6 to 16 of them are answered
  for (int r = 0; r < 6; r++) begin
    spec_berr.delete();
    for (int c = 0; c < CHANS; c++) env.mem[c].fail_san = 16;
    n = 0;
    while (spec_berr.size() < 6 + 2 * r && n < 5000) begin
      cycles(1);
      n++;
    end
    spec_apb(env.now + 1, 1, R_SAN_ERR, 32'(rng.next()), rdata, slverr, done);
    pd_log::check(!slverr, "SAN_ERR write refused");
    n = 0;
    while (spec_berr.size() < 2 * 16 && n < 5000) begin
      cycles(1);
      n++;
    end
    pd_log::check(spec_berr.size() == 2 * 16, $sformatf("%0d of 32 failed zero writes answered", spec_berr.size()));
    cycles(20);

    exp = 0;
    foreach (spec_berr[i]) begin
      if (spec_berr[i] >= done - 4) exp++;
      if (spec_berr[i] == done - 5) edge_before++;
      if (spec_berr[i] == done - 4) edge_at++;
    end
    $display("round %0d: %0d error responses before the clear, %0d from cycle D - 4", r, spec_berr.size() - exp, exp);
    rd(R_SAN_ERR, d);
    pd_log::check(int'(d[15:0]) == exp && d[26:16] == pb, $sformatf(
                  "round %0d: SAN_ERR %h, expected COUNT %0d BLOCK %0d", r, d, exp, pb));
  end
  pd_log::check(edge_before != 0 && edge_at != 0, $sformatf(
                "error responses in cycles D - 5 and D - 4: %0d and %0d, the boundary was not tested", edge_before, edge_at));

  // rst_n ends the sanitize
  global_reset(12);
  wait_init(0);
endtask

// STATUS in the first cycle of a port reset

task t_port_rst_status();
  bit [31:0] d;
  bit slverr;
  longint done;
  longint first;
  bit ready;
  bit [31:0] exp;
  start();
  for (int h = 0; h < HOSTS; h++)
    for (int off = -1; off <= 2; off++) begin
      first = env.now + 6;
      fork
        spec_apb(first + longint'(off) - 1, 0, R_STATUS, 0, d, slverr, done);
        begin
          while (env.now < first - 1) cycles(1);
          env.host[h].reset_req = 1;
          cycles(1);
          pd_log::check(env.host[h].rst_assert_cycle == first, "port reset not asserted in the planned cycle");
          #3;
          ready = vif.host_ready[h];
        end
      join
      pd_log::check(!slverr && done == first + longint'(off), $sformatf(
                    "STATUS read planned for port reset %0d ended at %0d, pslverr %0d", off, done - first, slverr));
      exp = 32'h0F1;
      if (done >= first) exp[4+h] = 0;
      if (done > first) exp[8+h] = 1;
      pd_log::check((d & STATUS_PORTS) == exp, $sformatf("port %0d: STATUS at port reset %0d reads %h, expected %h", h,
                                                         done - first, d & STATUS_PORTS, exp));
      pd_log::check(!ready, $sformatf("port %0d: host_ready high in the first cycle of its reset", h));

      cycles(5);
      rd_check(R_STATUS, (32'h0F1 & ~(32'h10 << h)) | (32'h100 << h), STATUS_PORTS);
      env.host[h].release_req = 1;
      wait_port_up(h);
      rd_check(R_STATUS, 32'h0F1, STATUS_PORTS);
    end
endtask

// PERR_LOG model

localparam int SRC_REQ = 0;
localparam int SRC_CDT = 2;

typedef struct {
  longint cycle;
  int port;
  int source;
  bit [15:0] tag;
} perr_event_t;

// one planned step of a round: an event of a port, or a read when port is -1
typedef struct {
  int port;
  int source;
  int off;
} perr_plan_t;

perr_event_t perr_events[$];
longint perr_read_cycle[$];
bit [31:0] perr_read_data[$];

bit [31:0] perr_model_log[$];
bit perr_model_lost;
bit perr_model_drop_late;
bit [3:0] perr_model_port_err;
perr_event_t perr_model_held[HOSTS][3];
bit perr_model_held_vld[HOSTS][3];
int perr_model_last[HOSTS] = '{default: -1};

int cov_read_take;
int cov_read_empty_take;
int cov_full_at_pop;
int cov_source_drop;
int cov_late_pass;
int cov_lost_read;
int cov_pop_room;

function bit [31:0] perr_entry(perr_event_t e);
  return {e.tag, 9'h0, 1'b0, 2'(e.port), e.source == SRC_REQ ? 3'd3 : 3'd5, 1'b1};
endfunction

// One cycle of the log: the ports pass, the log takes, the read that completes in the cycle
// returns and pops, and the events seen at the ports in the cycle enter their sources.
function bit [31:0] perr_step(longint c, bit read);
  bit [31:0] head = 0;
  bit [31:0] taken[$];
  int room = PERR_DEPTH - perr_model_log.size();
  bit lost = perr_model_drop_late;
  bit drop = 0;

  // a read that pops the head frees its place for this cycle's events
  if (read && perr_model_log.size() != 0) room++;

  for (int p = 0; p < HOSTS; p++) begin
    int held = 0;
    int pass = -1;
    for (int s = 0; s < 3; s++) held += int'(perr_model_held_vld[p][s]);
    if (held > 1 && perr_model_last[p] < 0)
      pd_log::err($sformatf("port %0d holds %0d events before its last source is known", p, held));
    for (int i = 1; i <= 3 && pass < 0; i++) begin
      int s = perr_model_last[p] < 0 ? i - 1 : (perr_model_last[p] + i) % 3;
      if (perr_model_held_vld[p][s]) pass = s;
    end
    if (pass >= 0) begin
      perr_event_t e = perr_model_held[p][pass];
      perr_model_held_vld[p][pass] = 0;
      perr_model_last[p] = pass;
      perr_model_port_err[p] = 1;
      if (c > e.cycle + 1) cov_late_pass++;
      if (room > 0) begin
        if (read && perr_model_log.size() == PERR_DEPTH) cov_pop_room++;
        taken.push_back(perr_entry(e));
        room--;
      end else begin
        lost = 1;
        if (read) cov_full_at_pop++;
      end
    end
  end

  if (read) begin
    if (perr_model_log.size() != 0) head = perr_model_log.pop_front();
    else if (taken.size() != 0) cov_read_empty_take++;
    if (taken.size() != 0) cov_read_take++;
    head[6] = perr_model_lost;
    if (perr_model_lost) cov_lost_read++;
    perr_model_lost = 0;
  end
  foreach (taken[i]) perr_model_log.push_back(taken[i]);
  perr_model_lost |= lost;

  foreach (perr_events[i])
    if (perr_events[i].cycle == c) begin
      perr_event_t e = perr_events[i];
      if (perr_model_held_vld[e.port][e.source]) begin
        drop = 1;
        cov_source_drop++;
      end else begin
        perr_model_held[e.port][e.source] = e;
        perr_model_held_vld[e.port][e.source] = 1;
      end
    end
  perr_model_drop_late = drop;
  return head;
endfunction

function bit perr_read_match(bit [31:0] d, bit [31:0] exp);
  bit [31:0] mask = exp[0] ? PERR_FIELDS : 32'h41;
  return (d & mask) == (exp & mask);
endfunction

// the cycles of a round through the model, every read of the round against it
task perr_check(longint from, longint to, string what);
  int r = 0;
  bit [31:0] exp;
  for (longint c = from; c <= to; c++) begin
    bit read = r < perr_read_cycle.size() && perr_read_cycle[r] == c;
    exp = perr_step(c, read);
    if (read) begin
      pd_log::check(perr_read_match(perr_read_data[r], exp), $sformatf(
                    "%s: PERR_LOG read in cycle %0d returned %h, expected %h", what, c, perr_read_data[r], exp));
      r++;
    end
  end
  pd_log::check(r == perr_read_cycle.size(), $sformatf("%s: %0d reads outside the round", what,
                                                      perr_read_cycle.size() - r));
  perr_events.delete();
  perr_read_cycle.delete();
  perr_read_data.delete();
endtask

// the log read out to empty once every event has passed, and PORT_ERR checked and cleared
task perr_drain(string what);
  bit [31:0] d;
  bit [31:0] exp;
  int n = 0;
  do begin
    exp = perr_model_log.size() != 0 ? perr_model_log.pop_front() : 32'h0;
    exp[6] = perr_model_lost;
    perr_model_lost = 0;
    rd(R_PERR_LOG, d);
    pd_log::check(perr_read_match(d, exp), $sformatf("%s: PERR_LOG entry %0d read out as %h, expected %h", what, n, d,
                                                     exp));
    n++;
  end while (exp[0]);
  rd_check(R_PORT_ERR, 32'(perr_model_port_err), 32'hF);
  wr(R_PORT_ERR, 32'hF);
  perr_model_port_err = 0;
endtask

// port 0 errors one at a time
task perr_fill(int n);
  pd_txn t;
  repeat (n) begin
    t = req(0, OP_RSVD, 52'h0);
    wait_done(t);
    perr_events.push_back('{t.send_cycle, 0, SRC_REQ, t.tag});
  end
endtask

// The plan of a round from cycle base on: reserved opcodes and credit returns past 255 in the
// cycles planned, and PERR_LOG reads whose PREADY falls in the cycles planned, at least two apart.
task perr_play(longint base, perr_plan_t plan[$]);
  longint last = base;
  perr_plan_t reads[$];
  pd_txn ts[$];
  int ts_plan[$];

  foreach (plan[i]) begin
    if (base + longint'(plan[i].off) > last) last = base + longint'(plan[i].off);
    if (plan[i].port < 0) reads.push_back(plan[i]);
  end
  for (int h = 0; h < HOSTS; h++)
    if (env.host[h].pending != null || env.host[h].q.size() != 0 || env.host[h].give_dc != 0)
      pd_log::err($sformatf("host%0d busy at the start of a round", h));

  fork
    foreach (reads[k]) begin
      bit [31:0] d;
      bit slverr;
      longint done;
      spec_apb(base + longint'(reads[k].off) - 1, 0, R_PERR_LOG, 0, d, slverr, done);
      pd_log::check(!slverr && done == base + longint'(reads[k].off), $sformatf(
                    "PERR_LOG read planned for cycle %0d ended in %0d, pslverr %0d", base + reads[k].off, done,
                    slverr));
      perr_read_cycle.push_back(done);
      perr_read_data.push_back(d);
    end
    while (env.now < last) begin
      foreach (plan[i])
        if (plan[i].port >= 0 && base + longint'(plan[i].off) == env.now + 1) begin
          if (plan[i].source == SRC_REQ) begin
            ts.push_back(req(plan[i].port, OP_RSVD, 52'h0));
            ts_plan.push_back(i);
          end else env.host[plan[i].port].give_dc++;
        end
      cycles(1);
      foreach (plan[i])
        if (plan[i].port >= 0 && plan[i].source == SRC_CDT && base + longint'(plan[i].off) == env.now) begin
          pd_log::check(env.host[plan[i].port].give_cycle == env.now && env.host[plan[i].port].give_dc == 0, $sformatf(
                        "host%0d credit return planned for cycle %0d not sent", plan[i].port, env.now));
          perr_events.push_back('{env.now, plan[i].port, SRC_CDT, 16'h0});
        end
    end
  join

  foreach (ts[i]) begin
    longint planned = base + longint'(plan[ts_plan[i]].off);
    wait_done(ts[i]);
    pd_log::check(ts[i].send_cycle == planned, $sformatf("host%0d error sent in cycle %0d, planned %0d", ts[i].host,
                                                         ts[i].send_cycle, planned));
    perr_events.push_back('{ts[i].send_cycle, ts[i].host, SRC_REQ, ts[i].tag});
  end
  cycles(4);
endtask

// A round: port 0 fills the log, then the plan runs from a few cycles later.
task perr_round_plan(int fill, perr_plan_t plan[$], string what);
  longint from = env.now + 1;
  perr_fill(fill);
  perr_play(env.now + 4, plan);
  perr_check(from, env.now, what);
  perr_drain(what);
endtask

// events of the ports in ports, seen in cycle off
function void perr_plan_ports(ref perr_plan_t plan[$], input bit [3:0] ports, input int source, input int off);
  for (int h = 0; h < HOSTS; h++) if (ports[h]) plan.push_back('{h, source, off});
endfunction

// A PERR_LOG read meeting the log's events

task t_perr_pop();
  perr_plan_t plan[$];
  int fills[4] = '{0, 7, 8, 6};
  bit [3:0] ports;
  int next;
  start();
  perr_drain("reset");

  // a read completing in cycle 4, errors taken from cycle 3 to 6, and a second read in cycle 6
  foreach (fills[f])
    for (int take = -1; take <= 2; take++) begin
      ports = 4'hF >> ((f + take + 1) % 3);
      plan.delete();
      plan.push_back('{-1, 0, 4});
      plan.push_back('{-1, 0, 6});
      perr_plan_ports(plan, ports, SRC_REQ, 3 + take);
      perr_round_plan(fills[f], plan, $sformatf("fill %0d ports %b taken at read %0d", fills[f], ports, take));
    end

  // back-to-back reads against errors in every cycle
  for (int f = 5; f <= 8; f++) begin
    plan.delete();
    for (int r = 2; r <= 8; r += 2) plan.push_back('{-1, 0, r});
    for (int off = 0; off < 8; off++) perr_plan_ports(plan, 4'(1 << (off % HOSTS)), SRC_REQ, off);
    perr_round_plan(f, plan, $sformatf("fill %0d, reads every other cycle", f));
  end

  // random rounds
  for (int round = 0; round < 24; round++) begin
    plan.delete();
    next = 1 + int'(rng.below(3));
    while (next < 10) begin
      plan.push_back('{-1, 0, next});
      next += 2 + int'(rng.below(3));
    end
    for (int off = 0; off < 6; off++) perr_plan_ports(plan, 4'(rng.next()) & 4'(rng.next()), SRC_REQ, off);
    perr_round_plan(int'(rng.below(PERR_DEPTH + 1)), plan, $sformatf("random round %0d", round));
  end

  $display("reads in a cycle the log took events %0d, of them on an empty log %0d, drops on a full log at a pop %0d",
           cov_read_take, cov_read_empty_take, cov_full_at_pop);
  pd_log::check(cov_read_take != 0 && cov_read_empty_take != 0 && cov_full_at_pop != 0,
                "a read never met the log taking events, on an empty log and on a full one");
endtask

// A full PERR_LOG popped by a read in the cycle its events arrive

task t_perr_pop_full();
  perr_plan_t plan[$];
  int kept0, drops0, next;
  start();
  perr_drain("reset");
  kept0 = cov_pop_room;
  drops0 = cov_full_at_pop;

  // every set of ports passing an event in the cycle of the pop, on a full log and on one place free
  for (int fill = PERR_DEPTH; fill >= PERR_DEPTH - 1; fill--)
    for (int ports = 1; ports < 16; ports++) begin
      plan.delete();
      plan.push_back('{-1, 0, 4});
      perr_plan_ports(plan, 4'(ports), SRC_REQ, 3);
      perr_round_plan(fill, plan, $sformatf("fill %0d, ports %b passed at the pop", fill, 4'(ports)));
    end

  // the cycle before and after the pop, and events on both sides of it
  for (int off = 2; off <= 4; off++) begin
    plan.delete();
    plan.push_back('{-1, 0, 4});
    perr_plan_ports(plan, 4'b0101, SRC_REQ, off);
    if (off == 3) perr_plan_ports(plan, 4'b1010, SRC_REQ, off + 1);
    perr_round_plan(PERR_DEPTH, plan, $sformatf("full log, events passed %0d cycles after the pop", off - 3));
  end

  // a pop every other cycle against an event of every port each cycle
  plan.delete();
  for (int r = 2; r <= 10; r += 2) plan.push_back('{-1, 0, r});
  for (int off = 0; off < 10; off++) perr_plan_ports(plan, 4'hF, SRC_REQ, off);
  perr_round_plan(PERR_DEPTH, plan, "full log, four events a cycle, reads every other cycle");

  // random rounds from a full log
  for (int round = 0; round < 16; round++) begin
    plan.delete();
    next = 2 + int'(rng.below(2));
    while (next < 10) begin
      plan.push_back('{-1, 0, next});
      next += 2 + int'(rng.below(3));
    end
    for (int off = 0; off < 8; off++) perr_plan_ports(plan, 4'(rng.next()), SRC_REQ, off);
    perr_round_plan(PERR_DEPTH, plan, $sformatf("full log, random round %0d", round));
  end

  $display("events kept in the place a pop freed %0d, dropped beyond it %0d", cov_pop_room - kept0,
           cov_full_at_pop - drops0);
  pd_log::check(cov_pop_room - kept0 >= 30 && cov_full_at_pop - drops0 >= 30,
                "too few events met a pop of a full log");
endtask

// An event dropped because its port passes another source's

// the block's data-completion credit count of a port brought to 255, so every further credit
// is a kind-5 error
task cdt_top(int h);
  int n = 0;
  env.host[h].owe_dc += OUT_CDT_MAX - env.host[h].blk_dc - env.host[h].owe_dc;
  while (env.host[h].owe_dc != 0 && n < 1000) begin
    cycles(1);
    n++;
  end
  env.host[h].hold_dc = 1;
  cycles(4);
  pd_log::check(env.host[h].blk_dc == OUT_CDT_MAX, $sformatf("host%0d gave %0d data-completion credits, expected %0d",
                                                             h, env.host[h].blk_dc, OUT_CDT_MAX));
endtask

task t_perr_pass();
  perr_plan_t plan[$];
  int next;
  start();
  for (int h = 0; h < HOSTS; h++) cdt_top(h);
  perr_drain("credits at 255");

  // a lone request of each port makes the request source the last one passed
  plan.delete();
  for (int h = 0; h < HOSTS; h++) plan.push_back('{h, SRC_REQ, 2 * h});
  perr_round_plan(0, plan, "request source first");

  // both sources in cycle 0, then the request source again (port 0), the credit source again
  // (port 2), both for three cycles (port 1), and port 3 as port 0 two cycles later
  plan.delete();
  perr_plan_ports(plan, 4'hF, SRC_REQ, 0);
  perr_plan_ports(plan, 4'hF, SRC_CDT, 0);
  perr_plan_ports(plan, 4'b0011, SRC_REQ, 1);
  perr_plan_ports(plan, 4'b0110, SRC_CDT, 1);
  perr_plan_ports(plan, 4'b0010, SRC_REQ, 2);
  perr_plan_ports(plan, 4'b0010, SRC_CDT, 2);
  perr_round_plan(0, plan, "two sources");

  // a request error dropped in cycle 3, and reads from one or two cycles later
  for (int first = 4; first <= 5; first++) begin
    plan.delete();
    perr_plan_ports(plan, 4'b1000, SRC_REQ, 2);
    perr_plan_ports(plan, 4'b1000, SRC_CDT, 2);
    perr_plan_ports(plan, 4'b1000, SRC_REQ, 3);
    for (int r = first; r <= first + 4; r += 2) plan.push_back('{-1, 0, r});
    perr_round_plan(1, plan, $sformatf("a dropped event against reads from cycle %0d", first));
  end

  // both sources every cycle on one port while the log fills
  for (int h = 0; h < HOSTS; h++) begin
    plan.delete();
    for (int off = 0; off < 6; off++) begin
      perr_plan_ports(plan, 4'(1 << h), SRC_REQ, off);
      perr_plan_ports(plan, 4'(1 << h), SRC_CDT, off);
    end
    plan.push_back('{-1, 0, 2 + h});
    perr_round_plan(h, plan, $sformatf("port %0d flooding", h));
  end

  // random rounds
  for (int round = 0; round < 24; round++) begin
    bit [3:0] ports = 4'(1 << rng.below(HOSTS)) | 4'(1 << rng.below(HOSTS));
    plan.delete();
    next = 1 + int'(rng.below(4));
    while (next < 10) begin
      plan.push_back('{-1, 0, next});
      next += 2 + int'(rng.below(4));
    end
    for (int off = 0; off < 5; off++) begin
      perr_plan_ports(plan, ports & 4'(rng.next()), SRC_REQ, off);
      perr_plan_ports(plan, ports & 4'(rng.next()), SRC_CDT, off);
    end
    perr_round_plan(int'(rng.below(5)), plan, $sformatf("random round %0d", round));
  end

  $display("events dropped at their port %0d, passed late %0d, reads returning LOST %0d", cov_source_drop,
           cov_late_pass, cov_lost_read);
  pd_log::check(cov_source_drop != 0 && cov_late_pass != 0, "no event was dropped at its port or passed late");
endtask

// SF_TO_CNT and enable writes against an event

// the first cycle up to last in which irq_fm is high, or -1
task irq_watch(longint last);
  irq_rise = -1;
  while (env.now < last) begin
    cycles(1);
    #3;
    if (irq_rise < 0 && vif.irq_fm === 1'b1) irq_rise = env.now;
  end
endtask

task t_write_event();
  int tick = 16;
  int offs[HOSTS];
  longint done;
  longint sent[HOSTS];
  longint irq_lag = -1;
  longint lag;
  bit set;
  int port;
  longint first_send;
  longint first_timeout;
  longint send;
  longint timeout;
  longint plan;
  int n;
  int edge_before = 0;
  int edge_at = 0;
  bit [31:0] rdata;
  bit slverr;
  pd_txn w;
  bit [34:0] k;
  start();
  sf_setup(2);

  // FM_IRQ_ENABLE.PROTO_ERR set and cleared with an error two cycles before D to two after
  for (int off = -2; off <= 2; off++)
    for (int on = 1; on >= 0; on--) begin
      port = (off + 2 + on) % HOSTS;
      offs[port] = off;
      wr(R_FM_IRQ_ENABLE, on != 0 ? 32'h0 : 32'h1 << FM_PROTO_ERR);
      rd_check(R_FM_IRQ_STATUS, 0, 32'h3FF);
      fork
        irq_watch(env.now + 20);
        w1c_round(R_FM_IRQ_ENABLE, on != 0 ? 32'h1 << FM_PROTO_ERR : 32'h0, 4'(1 << port), offs, done, sent);
      join
      set = on != 0 ? sent[port] >= done + 1 : sent[port] <= done;
      rd_check(R_FM_IRQ_STATUS, 32'(set) << FM_PROTO_ERR, 32'h3FF);
      pd_log::check(vif.irq_fm == set, $sformatf("irq_fm %0d with PROTO_ERR %0d", vif.irq_fm, set));
      pd_log::check(set == (irq_rise >= 0), $sformatf("irq_fm rose in cycle %0d with PROTO_ERR %0d", irq_rise, set));

      // the status bit of an error seen in cycle T is set at the end of T + 1
      if (irq_rise >= 0) begin
        lag = irq_rise - (sent[port] + 1);
        if (irq_lag < 0) irq_lag = lag;
        pd_log::check(lag == irq_lag, $sformatf("irq_fm rose %0d cycles after the status event, %0d before", lag,
                                                irq_lag));
      end
      wr(R_FM_IRQ_STATUS, 32'h3FF);
      wr(R_PORT_ERR, 32'hF);
      spec_perr_empty(1);
    end
  $display("irq_fm rises %0d cycles after the event that sets its status bit", irq_lag);

  // SF_TO_CNT cleared around a snoop time-out of host 1, placed by the interrupt. Every write of
  // host 3 is sent a whole number of ticks after the first, so the time-out keeps its phase.
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_SNP_TIMEOUT);
  sf_tick(tick);
  env.host[1].silent = 1;
  for (int round = 0; round <= 10; round++) begin
    int off = round == 0 ? 0 : (round - 1) % 5 - 2;
    k = shared_line(round % 2);
    wait_done(rd_line(1, k));
    wr(R_FM_IRQ_STATUS, 32'h3FF);
    wr(R_SF_TO_CNT + 16'(4 * 1), 0);

    send = env.now + 4;
    if (round != 0) send += (longint'(tick) - (send - first_send) % longint'(tick)) % longint'(tick);
    while (env.now < send - 1) cycles(1);
    w = wr_line(3, k);
    plan = round == 0 ? -1 : first_timeout + (send - first_send) + longint'(off);
    fork
      irq_watch(send + longint'(8 * tick));
      if (round != 0) begin
        spec_apb(plan - 1, 1, R_SF_TO_CNT + 16'(4 * 1), 32'(rng.next()), rdata, slverr, done);
        pd_log::check(!slverr && done == plan, $sformatf("SF_TO_CNT write planned for %0d ended in %0d", plan, done));
      end
    join
    wait_done(w, 5000);
    pd_log::check(w.send_cycle == send, $sformatf("write sent in cycle %0d, planned %0d", w.send_cycle, send));
    pd_log::check(irq_rise >= 0, "no SNP_TIMEOUT interrupt");
    if (irq_rise < 0) continue;
    timeout = irq_rise - irq_lag;
    if (round == 0) begin
      first_send = send;
      first_timeout = timeout;
      sf_to_cnt(1, n);
      pd_log::check(n == 1, $sformatf("SF_TO_CNT[1] is %0d after one time-out", n));
      continue;
    end

    // events of cycle D + 1 and later are kept
    sf_to_cnt(1, n);
    $display("round %0d: time-out in cycle %0d, SF_TO_CNT write in %0d, count %0d", round, timeout, done, n);
    pd_log::check(n == int'(timeout >= done + 1), $sformatf(
                  "round %0d: SF_TO_CNT[1] %0d for a time-out %0d cycles after the write", round, n, timeout - done));
    if (timeout == done) edge_before++;
    if (timeout == done + 1) edge_at++;
    sf_to_cnt(2, n);
    pd_log::check(n == 0, $sformatf("SF_TO_CNT[2] is %0d", n));
  end
  pd_log::check(edge_before != 0 && edge_at != 0, $sformatf(
                "time-outs in cycles D and D + 1: %0d and %0d, the boundary was not tested", edge_before, edge_at));

  // the fabric manager resets the failed host
  env.host[1].silent = 0;
  env.host[1].reset_req = 1;
  cycles(20);
  env.host[1].release_req = 1;
  wait_port_up(1);
endtask
