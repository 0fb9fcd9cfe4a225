// Inbound credits used in the cycle they are returned

// A request driven straight onto port h for this cycle, past the host agent, whose
// accounting is updated as if it had sent it. Without hdr the request holds no header
// credit, and a write without wd holds no write-data credit.
function pd_txn cdt_send(int h, bit [1:0] op, bit [51:0] addr, bit hdr, bit wd);
  pd_host hp = env.host[h];
  pd_txn t = new();
  bit write = op == OP_WR || op == OP_PWR;
  t.host = h;
  t.op = op;
  t.addr = addr;
  t.data = rng.line();
  t.mask = op == OP_PWR ? rng.next() | 64'h1 : '1;
  t.no_hdr_cdt = !hdr;
  t.no_wd_cdt = hdr && write && !wd;
  t.tag = hp.alloc_tag();
  vif.host_req_vld[h] = 1;
  vif.host_req_op[h*2+:2] = op;
  vif.host_req_tag[h*16+:16] = t.tag;
  vif.host_req_addr[h*52+:52] = addr;
  vif.host_req_data[h*512+:512] = t.data;
  vif.host_req_mask[h*64+:64] = t.mask;
  if (hdr) hp.req_cdt--;
  if (hdr && wd && write) hp.wd_cdt--;
  hp.n_sent++;
  env.on_send(t, env.now);
  if (hdr) hp.outst[int'(t.tag)] = t;
  return t;
endfunction

// a snoop response straight onto port h, answering no snoop
function void cdt_send_srsp(int h, bit [5:0] id, bit with_credit);
  vif.host_snp_rsp_vld[h] = 1;
  vif.host_snp_rsp_id[h*6+:6] = id;
  if (with_credit) env.host[h].srsp_cdt--;
endfunction

// the agent stops sending, and whatever it had not sent is forgotten
function void agent_quiet(int h);
  env.gen[h].enable = 0;
  env.host[h].q.delete();
  env.host[h].pending = null;
endfunction

// After a port reset both sides start from zero. The first credit of each kind is used in the
// cycle it arrives, and a request or snoop response presented before it is a protocol error.
task cdt_port_up(int h, ref int data_at_up);
  pd_host hp = env.host[h];
  pd_txn used[$];
  bit hdr_done = 0;
  bit wd_done = 0;
  bit srsp_done = 0;
  int probes = 0;
  int n = 0;
  agent_quiet(h);
  hp.reset_req = 1;
  cycles(20);
  hp.release_req = 1;

  while (!(hdr_done && wd_done && srsp_done) && n < 200) begin
    int c_req;
    int c_wd;
    int c_srsp;
    cycles(1);
    n++;
    if (vif.host_ready[h] !== 1'b1) continue;
    c_req = int'(vif.pd_cdt_req[h*2+:2]);
    c_wd = int'(vif.pd_cdt_wd[h*2+:2]);
    c_srsp = int'(vif.pd_cdt_snp_rsp[h*2+:2]);

    // snoop responses
    if (!srsp_done) begin
      if (c_srsp != 0 && hp.srsp_cdt == c_srsp) begin
        cdt_send_srsp(h, 6'(n), 1);
        srsp_done = 1;
      end else if (hp.srsp_cdt == 0) begin
        cdt_send_srsp(h, 6'(n), 0);
        probes++;
      end
    end

    // requests, one a cycle
    if (!wd_done && c_wd != 0 && hp.wd_cdt == c_wd && hp.req_cdt > 0) begin
      if (c_req != 0 && hp.req_cdt == c_req) hdr_done = 1;
      used.push_back(cdt_send(h, OP_WR, env.gen[h].lines[0], 1, 1));
      wd_done = 1;
      data_at_up++;
    end else if (!hdr_done && c_req != 0 && hp.req_cdt == c_req) begin
      used.push_back(cdt_send(h, OP_RD, env.gen[h].lines[1], 1, 1));
      hdr_done = 1;
    end else if (!hdr_done && hp.req_cdt == 0) begin
      void'(cdt_send(h, OP_RD, env.gen[h].lines[2], 0, 0));
      probes++;
    end else if (hdr_done && !wd_done && hp.wd_cdt != c_wd) begin
      // write-data credits came before any header credit
      wd_done = 1;
    end
  end
  $display("port %0d up in cycle %0d: %0d requests and snoop responses sent before their credit", h, hp.up_cycle,
           probes);
  pd_log::check(hdr_done && srsp_done, $sformatf("port %0d: no first header or snoop-response credit within %0d cycles",
                                                 h, n));
  foreach (used[i]) wait_done(used[i], 3000);

  // the response sent with a credit used it, and the block returned it the next cycle
  cycles(40);
  pd_log::check(hp.srsp_cdt == SRSP_CDT_TOTAL, $sformatf("port %0d holds %0d snoop-response credits, expected %0d", h,
                                                         hp.srsp_cdt, SRSP_CDT_TOTAL));
  pd_log::check(hp.req_cdt == REQ_CDT_TOTAL && hp.wd_cdt == WD_CDT_TOTAL, $sformatf(
                "port %0d holds %0d header and %0d write-data credits, expected %0d and %0d", h, hp.req_cdt, hp.wd_cdt,
                REQ_CDT_TOTAL, WD_CDT_TOTAL));
endtask

// Header credits run out with the tracker full of reads whose no-data completions are
// withheld. One completion credit at a time frees an entry, and the header credit that
// follows is used in its own cycle by a read, while a read without a credit is presented in
// every cycle in which the host holds none.
task cdt_header_rounds(int h, int rounds);
  pd_host hp = env.host[h];
  int uses = 0;
  int probes = 0;
  int idle = 0;
  int n = 0;
  pd_txn used[$];

  agent_quiet(h);
  hp.hold_ndc = 1;
  for (int i = 0; i < 400; i++) void'(req(h, OP_RD, env.gen[h].err_lines[0]));
  while (n < 5000) begin
    longint s = hp.n_sent;
    cycles(100);
    n += 100;
    if (hp.n_sent == s && hp.req_cdt == 0) break;
  end
  pd_log::check(hp.req_cdt == 0, $sformatf("host%0d header credits not exhausted", h));
  agent_quiet(h);

  n = 0;
  while (uses < rounds && n < 20000) begin
    int c_req;
    cycles(1);
    n++;
    c_req = int'(vif.pd_cdt_req[h*2+:2]);
    if (c_req != 0 && hp.req_cdt == c_req) begin
      used.push_back(cdt_send(h, OP_RD, env.gen[h].lines[uses%64], 1, 1));
      uses++;
      idle = 0;
    end else if (hp.req_cdt == 0) begin
      void'(cdt_send(h, OP_RD, env.gen[h].lines[(uses+7)%64], 0, 0));
      probes++;
      idle++;
    end else begin
      // two credits in one cycle, the second used at once to get back to none
      void'(cdt_send(h, OP_RD, env.gen[h].lines[(uses+3)%64], 1, 1));
    end
    if (idle == 30) begin
      hp.give_ndc++;
      idle = 0;
    end
  end
  $display("host%0d: %0d header credits used in the cycle they arrived, %0d reads sent without one", h, uses, probes);
  pd_log::check(uses == rounds, $sformatf("host%0d: %0d of %0d header credits used", h, uses, rounds));
  hp.hold_ndc = 0;
  foreach (used[i]) wait_done(used[i], 3000);
endtask

// Write-data credits run out while the memory holds every W beat. Once the beats go, the
// first write-data credit is used in its own cycle, and before it each cycle carries a
// write with a header credit and no write-data credit.
task cdt_data_rounds(int h, int rounds);
  pd_host hp = env.host[h];
  int uses = 0;
  int probes = 0;
  pd_txn used[$];

  for (int r = 0; r < rounds; r++) begin
    int n = 0;
    agent_quiet(h);
    for (int c = 0; c < CHANS; c++) env.mem[c].hold_w = 1;
    for (int i = 0; i < WD_CDT_TOTAL + 8; i++) void'(req(h, OP_WR, env.gen[h].lines[i%64], rng.line()));
    while (n < 3000) begin
      longint s = hp.n_sent;
      cycles(50);
      n += 50;
      if (hp.n_sent == s && hp.wd_cdt == 0) break;
    end
    pd_log::check(hp.wd_cdt == 0, $sformatf("host%0d write-data credits not exhausted", h));
    agent_quiet(h);
    cycles(1);
    for (int c = 0; c < CHANS; c++) env.mem[c].hold_w = 0;

    n = 0;
    while (n < 400) begin
      int c_wd;
      cycles(1);
      n++;
      c_wd = int'(vif.pd_cdt_wd[h*2+:2]);
      if (c_wd != 0 && hp.wd_cdt == c_wd && hp.req_cdt > 0) begin
        used.push_back(cdt_send(h, r % 2 != 0 ? OP_PWR : OP_WR, env.gen[h].lines[r%64], 1, 1));
        uses++;
        break;
      end
      if (hp.wd_cdt == 0 && hp.req_cdt >= 2) begin
        void'(cdt_send(h, OP_WR, env.gen[h].lines[(r+9)%64], 1, 0));
        probes++;
      end
      if (hp.wd_cdt != 0) break;
    end
    drain();
  end
  $display("host%0d: %0d write-data credits used in the cycle they arrived, %0d writes sent without one", h, uses,
           probes);
  pd_log::check(uses == rounds, $sformatf("host%0d: %0d of %0d write-data credits used", h, uses, rounds));
  foreach (used[i]) wait_done(used[i], 3000);
endtask

task t_cdt_same_cycle();
  int data_at_up = 0;
  start();
  std_setup(2);
  for (int h = 0; h < HOSTS; h++) cdt_port_up(h, data_at_up);
  $display("write-data credit used at port up on %0d ports", data_at_up);
  cdt_header_rounds(1, 12);
  cdt_data_rounds(2, 6);
  cdt_port_up(3, data_at_up);
  cdt_header_rounds(3, 6);
endtask

// host_ready after a port reset

// Port h held in reset for hold cycles and released at a falling edge, or with late set 1 ns
// after a rising edge. An idle port must be ready exactly with the third rising edge after
// the release, a busy one no earlier.
task ready_edge_case(int h, int hold, bit late, bit busy);
  pd_host hp = env.host[h];
  pd_txn ts[$];
  longint rise;
  longint expect_cycle;
  longint first = -1;
  int n = 0;
  string what = $sformatf("port %0d, %0d cycles in reset, released ", h, hold);

  if (late) what = {what, "after a rising edge"};
  else what = {what, "at a falling edge"};
  if (busy) what = {what, ", requests in flight"};
  agent_quiet(h);
  if (busy) begin
    for (int i = 0; i < 8; i++) ts.push_back(req(h, i % 3 == 0 ? OP_WR : OP_RD, env.gen[h].lines[i], rng.line()));
    while (!ts[7].axi_seen && n < 2000) begin
      cycles(1);
      n++;
    end
  end else begin
    while (hp.outstanding() != 0 && n < 5000) begin
      cycles(1);
      n++;
    end
    cycles(4);
  end

  hp.reset_req = 1;
  cycles(hold);
  if (late) begin
    #5;
    hp.in_reset = 0;
    vif.host_rst_n[h] = 1;
    rise = env.now;
    expect_cycle = rise + 4;
  end else begin
    hp.release_req = 1;
    cycles(1);
    rise = env.now;
    expect_cycle = rise + 3;
  end
  pd_log::check(vif.host_rst_n[h] === 1'b1, $sformatf("%s: host_rst_n not released", what));

  n = 0;
  while (first < 0 && n < (busy ? 3000 : 12)) begin
    if (late || n != 0) cycles(1);
    n++;
    if (vif.host_ready[h] === 1'b1) first = env.now;
  end
  if (busy) pd_log::check(first >= expect_cycle, $sformatf("%s: host_ready high %0d cycles after the release", what,
                                                           first - rise));
  else pd_log::check(first == expect_cycle, $sformatf("%s: host_ready high %0d cycles after the release, expected %0d",
                                                      what, first - rise, expect_cycle - rise));

  // the port works afterwards
  wait_port_up(h);
  wait_done(req(h, OP_RD, env.gen[h].lines[3]), 3000);
endtask

task t_port_ready_edge();
  int holds[5] = '{1, 2, 4, 9, 33};
  start();
  std_setup(2);
  for (int h = 0; h < HOSTS; h++) begin
    for (int k = 0; k < HOSTS; k++) if (k != h) traffic(k, 600, 250, 0, 500, 300);
    foreach (holds[i]) begin
      ready_edge_case(h, holds[i], 0, 0);
      ready_edge_case(h, holds[i], 1, 0);
    end
    ready_edge_case(h, 2, 0, 1);
    ready_edge_case(h, 2, 1, 1);
  end
endtask

// Read data of refused APB reads

// reads that the register tables give a value, with bits [1:0] zero
function bit read_mapped(bit [15:0] a);
  bit [7:0] o;
  if (a[1:0] != 0) return 0;

  // global, reconfiguration and snoop filter
  if (a <= 16'h0028) return 1;
  if (a inside {16'h0108, 16'h0110, 16'h0114, 16'h0118, 16'h0200, 16'h0204}) return 1;
  if (a >= 16'h0210 && a <= 16'h021C) return 1;

  // background unit
  if (a >= 16'h0300 && a <= 16'h030C) return 1;
  if (a >= 16'h0320 && a <= 16'h0334) return 1;
  if (a >= 16'h0340 && a <= 16'h038C) return a[3:0] != 4'hC;

  // telemetry
  if (a >= 16'h0404 && a <= 16'h0414) return 1;
  if (a >= 16'h0500 && a <= 16'h05FC) return a[5:0] <= 6'h28;
  if (a >= 16'h0600 && a <= 16'h063C) return 1;

  // per host, and the background requester's QoS registers
  o = a[7:0];
  if (a >= 16'h1000 && a <= 16'h13FC) return o <= 8'h3C || (o >= 8'h80 && o <= 8'hA4) || o inside {8'hC0, 8'hC4, 8'hC8};
  if (a >= 16'h1480 && a <= 16'h14A0) return 1;
  return 0;
endfunction

// a register with a nonzero value in the region of a, read just before it
function bit [15:0] read_primer(bit [15:0] a);
  if (a >= 16'h0300 && a < 16'h0400) return R_SCRUB_CTRL;
  if (a >= 16'h0400 && a < 16'h0800) return R_CM_QUERY;
  if (a >= 16'h1000 && a < 16'h1400) return {a[15:8], O_QOS_CAP[7:0]};
  if (a >= 16'h1400 && a < 16'h1500) return R_BG_BASE + O_QOS_CAP;
  return R_ID;
endfunction

int refused_reads;
int refused_wrong;

task refused_read(bit [15:0] a);
  bit [31:0] d;
  bit e;
  rd(read_primer(a), d);
  pd_log::check(d != 0, $sformatf("register %h reads zero, so the read after it proves nothing", read_primer(a)));
  env.apb.read(a, d, e);
  refused_reads++;
  if (e && d == 0) pd_log::ok();
  else begin
    refused_wrong++;
    pd_log::err($sformatf("read of %h: pslverr %0d data %h, expected pslverr 1 and zero data", a, e, d));
  end
endtask

task t_apb_err_zero();
  bit [31:0] d;
  bit e;
  bit [15:0] mapped[$];
  bit [15:0] aliased[$] = '{R_ID, R_SF_CTRL, R_SCRUB_CTRL, R_CM_QUERY, 16'h119C, 16'h149C};

  // a table read during the initialization sweep
  cycles(10);
  env.rst_release_req = 1;
  cycles(6);
  wr(R_TBL_ADDR, 32'h0001_0007);
  env.apb.read(R_TBL_DATA0, d, e);
  pd_log::check(e && d == 0, $sformatf("TBL_DATA0 read in the sweep: pslverr %0d data %h", e, d));
  rd(R_STATUS, d);
  pd_log::check(!d[0], "the initialization sweep ended before the table read");
  wait_init();
  std_setup(2);

  // registers and counters that read nonzero
  wr(R_TBL_ADDR, 32'h0001_0155);
  wr(R_CM_THRESH, 32'h0000_7E57);
  wr(R_CM_QUERY, 32'h1155_AA33);
  wr(R_SCRUB_POS, 32'h1234_5678);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 100, 500, 500);
  cycles(2000);
  drain();
  wr(R_TEL_CMD, 32'h1);

  // every word address of the register space below 0x2000 that no table gives
  for (int a = 0; a < 32'h2000; a += 4) begin
    if (read_mapped(16'(a))) mapped.push_back(16'(a));
    else refused_read(16'(a));
  end

  // every mapped register at a byte offset
  foreach (mapped[i]) for (int b = 1; b < 4; b++) refused_read(mapped[i] + 16'(b));

  // registers seen through each upper address bit
  foreach (aliased[i]) for (int b = 13; b < 16; b++) refused_read(aliased[i] | (16'h1 << b));
  for (int a = 32'h2000; a < 32'h10000; a += 32'h0400) refused_read(16'(a) + 16'h0008);

  $display("%0d refused reads, %0d with pslverr low or nonzero data", refused_reads, refused_wrong);
endtask

// PORT_ERR and PROTO_ERR of an event dropped at its port

// Every port in ports makes the source src the last one passed with a lone event in cycle
// base - 4, then presents a request and a credit error in cycle base and a second event of
// src in cycle base + 1. That event is dropped (T = base + 1), because src still holds the
// first and the other source is passed in T. The event src holds is passed in T + 1. A W1C
// write of PORT_ERR, or of FM_IRQ_STATUS, completes in cycle T + off, and the port's bit must
// survive it exactly when some event sets it after the write, that is when off <= 0.
task drop_round(bit [3:0] ports, int src, int off, bit fm_reg);
  longint base = env.now + 8;
  longint drop = base + 1;
  longint clear = drop + longint'(off);
  perr_plan_t plan[$];
  pd_txn lone[HOSTS];
  pd_txn first[HOSTS];
  pd_txn second[HOSTS];
  pd_txn ts[$];
  longint ts_cycle[$];
  bit [31:0] rdata;
  bit slverr;
  longint done;
  bit kept = off <= 0;
  bit [31:0] d;
  bit [31:0] exp;
  bit [31:0] log[$];
  string what = $sformatf("ports %b, ", ports);

  if (src == SRC_REQ) what = {what, "request source drops, "};
  else what = {what, "credit source drops, "};
  if (fm_reg) what = {what, $sformatf("FM_IRQ_STATUS cleared %0d cycles from the drop", off)};
  else what = {what, $sformatf("PORT_ERR cleared %0d cycles from the drop", off)};

  perr_plan_ports(plan, ports, src, -4);
  perr_plan_ports(plan, ports, SRC_REQ, 0);
  perr_plan_ports(plan, ports, SRC_CDT, 0);
  perr_plan_ports(plan, ports, src, 1);

  fork
    begin
      spec_apb(clear - 1, 1, fm_reg ? R_FM_IRQ_STATUS : R_PORT_ERR, fm_reg ? 32'h3FF : 32'hF, rdata, slverr, done);
      pd_log::check(!slverr && done == clear, $sformatf("%s: W1C write planned for cycle %0d ended in %0d", what,
                                                        clear, done));
    end
    while (env.now < drop) begin
      foreach (plan[i])
        if (base + longint'(plan[i].off) == env.now + 1) begin
          if (plan[i].source == SRC_REQ) begin
            pd_txn t = req(plan[i].port, OP_RSVD, 52'h0);
            ts.push_back(t);
            ts_cycle.push_back(env.now + 1);
            if (plan[i].off == -4) lone[plan[i].port] = t;
            else if (plan[i].off == 0) first[plan[i].port] = t;
          end else env.host[plan[i].port].give_dc++;
        end
      cycles(1);
      foreach (plan[i])
        if (base + longint'(plan[i].off) == env.now && plan[i].source == SRC_CDT)
          pd_log::check(env.host[plan[i].port].give_cycle == env.now && env.host[plan[i].port].give_dc == 0,
                        $sformatf("%s: host%0d credit planned for cycle %0d not sent", what, plan[i].port, env.now));
    end
  join
  foreach (ts[i]) begin
    wait_done(ts[i]);
    pd_log::check(ts[i].send_cycle == ts_cycle[i], $sformatf("%s: host%0d error sent in cycle %0d, planned %0d", what,
                                                             ts[i].host, ts[i].send_cycle, ts_cycle[i]));
  end
  cycles(6);

  // status after the clear
  if (fm_reg) begin
    rd_check(R_FM_IRQ_STATUS, 32'(kept) << FM_PROTO_ERR, 32'h3FF);
    pd_log::check(vif.irq_fm == kept, $sformatf("%s: irq_fm %0d, expected %0d", what, vif.irq_fm, kept));
  end else rd_check(R_PORT_ERR, kept ? 32'(ports) : 32'h0, 32'hF);

  // the log: the lone events, then the events passed in T and T + 1, in port order each
  // cycle, and LOST from the drop at the first read
  for (int h = 0; h < HOSTS; h++)
    if (ports[h]) log.push_back(src == SRC_REQ ? {lone[h].tag, 9'h0, 1'b0, 2'(h), 3'd3, 1'b1} :
                                                 {16'h0, 9'h0, 1'b0, 2'(h), 3'd5, 1'b1});
  for (int pass = 0; pass < 2; pass++)
    for (int h = 0; h < HOSTS; h++)
      if (ports[h]) log.push_back((src == SRC_REQ) == (pass == 1) ? {first[h].tag, 9'h0, 1'b0, 2'(h), 3'd3, 1'b1} :
                                                                     {16'h0, 9'h0, 1'b0, 2'(h), 3'd5, 1'b1});
  log.push_back(32'h0);
  log[0][6] = 1;
  foreach (log[i]) begin
    rd(R_PERR_LOG, d);
    exp = log[i];
    pd_log::check((d & (exp[0] ? PERR_FIELDS : 32'h41)) == exp, $sformatf("%s: PERR_LOG read %0d returned %h, expected %h",
                                                                       what, i, d, exp));
  end
  wr(R_PORT_ERR, 32'hF);
  wr(R_FM_IRQ_STATUS, 32'h3FF);
endtask

task t_perr_drop_status();
  bit [3:0] sets[6] = '{4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0101, 4'b1010};
  bit [31:0] d;
  start();
  for (int h = 0; h < HOSTS; h++) cdt_top(h);
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_PROTO_ERR);
  do rd(R_PERR_LOG, d); while (d[0]);
  wr(R_PORT_ERR, 32'hF);
  wr(R_FM_IRQ_STATUS, 32'h3FF);

  foreach (sets[s])
    for (int src = 0; src < 2; src++)
      for (int off = -1; off <= 2; off++)
        for (int fm_reg = 0; fm_reg < 2; fm_reg++) drop_round(sets[s], src == 0 ? SRC_REQ : SRC_CDT, off, fm_reg[0]);
endtask
