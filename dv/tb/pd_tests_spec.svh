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
