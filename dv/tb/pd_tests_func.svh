task t_smoke();
  bit [51:0] a[$];
  start();
  std_setup(2);

  // host 0 to channel 0 only
  for (int i = 0; i < 48; i++) a.push_back(line_on_chan(0, 0) & ~52'h3F);
  foreach (a[i]) void'(req(0, OP_WR, a[i], rng.line()));
  drain();
  foreach (a[i]) void'(req(0, OP_RD, a[i]));
  drain();
  foreach (a[i]) void'(req(0, OP_PWR, a[i], rng.line(), rng.next()));
  void'(req(0, OP_PWR, a[0], rng.line(), 64'h0));
  foreach (a[i]) void'(req(0, OP_RD, a[i]));
  drain();

  // random mix on the same lines
  env.gen[0].clear();
  env.gen[0].lines = a;
  traffic(0, 500, 300, 0, 1000);
  cycles(4000);
  drain();
  pd_log::check(env.mem[1].n_ar == 0 && env.mem[1].n_w == 0, "channel 1 saw traffic for channel-0 lines");
  pd_log::check(env.mem[0].n_ar > 100 && env.mem[0].n_w > 100, "channel 0 carried too little traffic");
endtask

task t_all_hosts();
  bit [2:0] gran = 3'(seed % 5);
  start();
  $display("channel granularity code %0d", gran);
  std_setup(4, gran);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 500);
  cycles(40000);
  drain();
  for (int c = 0; c < CHANS; c++)
    pd_log::check(env.mem[c].n_ar > 2000 && env.mem[c].n_w > 1000, $sformatf("channel %0d carried too little traffic", c));
endtask

task t_random_bp();
  start();
  std_setup(4);
  backpressure(300, 40);
  for (int c = 0; c < CHANS; c++) begin
    env.mem[c].poison_pm = 20;
    env.mem[c].corr_pm = 50;
  end
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 300, 40, 600, 800);
    env.gen[h].rsvd_pm = 5;
    env.host[h].delay_min = 0;
    env.host[h].delay_max = 20;
  end
  for (int phase = 0; phase < 16; phase++) begin
    int h = int'(rng.below(HOSTS));
    int c = int'(rng.below(CHANS));
    cycles(2000);
    env.host[h].hold_dc = 1;
    env.host[(h + 1) % HOSTS].hold_ndc = 1;
    env.mem[c].hold_w = phase[0];
    env.mem[c].hold_ar = !phase[0];
    cycles(300);
    env.host[h].hold_dc = 0;
    env.host[(h + 1) % HOSTS].hold_ndc = 0;
    env.mem[c].hold_w = 0;
    env.mem[c].hold_ar = 0;
  end
  drain();
endtask

function int free_dec(int h);
  for (int d = 0; d < 4; d++) if (!env.ref_model.shadow[h][d].en) return d;
  pd_log::err($sformatf("host%0d has no free decoder", h));
  return 3;
endfunction

// decode of one decoder configuration with addresses at chunk edges
task decode_case(int h, bit [23:0] base, bit [10:0] size, bit [2:0] ways, bit [2:0] gran, bit [3:0] pos,
                 int slot);
  pd_dec_t c = '0;
  longint unsigned g, w, lo, hi, nmax;
  longint unsigned ns[$];
  bit [51:0] a;
  c.en = 1;
  c.base = base;
  c.size = size;
  c.ways = ways;
  c.gran = gran;
  c.pos = pos;
  c.dbase = 10'(slot * 8);

  // a decoder that holds mapped blocks cannot move, so each case takes a free decoder of its host
  set_dec(h, free_dec(h), c);
  for (int i = 0; i < 2 * int'(size); i++) begin
    bit [10:0] hb = 11'(slot * 16 + i);
    if (!env.ref_model.fwd_valid[h][hb]) map_cmd(map_word(h, hb, alloc_pool()));
    if (env.ref_model.cmd_q.size() == 8) commit();
  end
  commit();

  g = pd_ref::gran_bytes(gran);
  w = pd_ref::ways_n(ways);
  lo = pd_ref::hpa_lo(c);
  hi = pd_ref::hpa_hi(c);
  nmax = (hi - lo) / g;
  ns = '{0, 1, 2, w - 1, w, w + 1, 2 * w + pos, 3 * w + pos, nmax - 1, nmax - w + pos};
  repeat (6) ns.push_back(rng.next() % nmax);
  foreach (ns[i]) begin
    if (ns[i] >= nmax) continue;
    a = 52'(lo + ns[i] * g);
    void'(req(h, OP_WR, a, rng.line()));
    void'(req(h, OP_WR, a + 52'(g - 64), rng.line()));
    void'(req(h, OP_RD, a));
    void'(req(h, OP_RD, a + 52'(g - 64)));
    void'(req(h, OP_RD, a + 52'(64 * rng.below(int'(g / 64)))));
  end
  if (lo >= 64) void'(req(h, OP_RD, 52'(lo - 64)));
  void'(req(h, OP_RD, 52'(hi)));
  void'(req(h, OP_WR, 52'(hi + g), rng.line()));
  drain();
endtask

task t_decode();
  bit [31:0] d;
  start();

  // 3-way at 256 B, then every ways setting
  decode_case(1, 24'h0, 1, 3'd4, 3'd0, 4'd1, 0);
  for (int wc = 0; wc < 7; wc++) begin
    int w = int'(pd_ref::ways_n(3'(wc)));
    decode_case(wc % HOSTS, 24'(16 + 8 * wc), 11'(1 + rng.below(2)), 3'(wc), 3'(rng.below(7)), 4'(rng.below(w)), 1 + wc);
  end

  // 3-way and 12-way at the largest granularity
  decode_case(2, 24'h100, 2, 3'd4, 3'd6, 4'd2, 9);
  decode_case(3, 24'h200, 1, 3'd6, 3'd6, 4'd11, 10);

  // two decoders of one host
  begin
    pd_dec_t c2 = env.ref_model.shadow[3][0];
    c2.base = 24'h300;
    c2.ways = 3'd5;
    c2.gran = 3'd3;
    c2.pos = 4'd4;
    c2.size = 1;
    c2.dbase = 10'(11 * 8);
    c2.en = 1;
    set_dec(3, free_dec(3), c2);
    for (int i = 0; i < 2; i++) map_cmd(map_word(3, 11'(11 * 16 + i), alloc_pool()));
    commit();
    for (int i = 0; i < 40; i++) begin
      bit [51:0] a = (52'h300 << 28) + 52'(64 * rng.below(1 << 20));
      void'(req(3, OP_WR, a, rng.line()));
      void'(req(3, OP_RD, a));
    end
    drain();
  end

  // shadow registers do not act before commit
  begin
    pd_dec_t keep = env.ref_model.active[1][0];
    pd_dec_t moved = keep;
    moved.base = keep.base + 24'h40;
    set_dec(1, 0, moved);
    rd(hreg(1, O_DEC_BASE), d);
    pd_log::check(d[23:0] == moved.base, "decoder shadow does not read back");
    env.ref_model.shadow[1][0] = moved;
    for (int i = 0; i < 16; i++) begin
      bit [51:0] a = (52'(keep.base) << 28) + 52'(64 * rng.below(1 << 16));
      void'(req(1, OP_RD, a));
    end
    drain();
    set_dec(1, 0, keep);
  end

  // commit refusals, one fault at a time on host 0 decoder 3
  begin
    pd_dec_t base_ok = env.ref_model.shadow[0][0];
    pd_dec_t f;
    f = '0; f.en = 1; f.size = 0; f.base = 24'h900;
    set_dec(0, 3, f); commit();
    f.size = 1; f.ways = 3'd7;
    set_dec(0, 3, f); commit();
    f.ways = 3'd0; f.gran = 3'd7;
    set_dec(0, 3, f); commit();
    f.gran = 0; f.ways = 3'd4; f.pos = 4'd3;
    set_dec(0, 3, f); commit();
    f.ways = 0; f.pos = 0; f.base = 24'hFF_FFFF; f.size = 2;
    set_dec(0, 3, f); commit();
    f.base = 24'h900; f.dbase = 10'h3FF;
    set_dec(0, 3, f); commit();
    f.dbase = 10'h200; f.base = base_ok.base;
    set_dec(0, 3, f); commit();
    f.base = 24'h900; f.dbase = base_ok.dbase;
    set_dec(0, 3, f); commit();
    set_dec(0, 3, '0);
    commit();
  end
endtask

task t_access_err();
  bit [51:0] ok_lines[$];
  start();
  std_setup(3);

  // decode misses and unmapped blocks
  for (int h = 0; h < HOSTS; h++)
    foreach (env.gen[h].err_lines[i]) begin
      void'(req(h, OP_RD, env.gen[h].err_lines[i]));
      void'(req(h, OP_WR, env.gen[h].err_lines[i], rng.line()));
      void'(req(h, OP_PWR, env.gen[h].err_lines[i], rng.line(), rng.next()));
    end
  drain();
  for (int h = 0; h < HOSTS; h++) traffic(h, 500, 300, 300, 500);
  cycles(5000);
  drain();

  // wrong interleave position on a 2-way decoder, at host block 512 of a release build
  begin
    pd_dec_t c = '0;
    c.en = 1; c.base = 24'h800; c.size = 1; c.ways = 3'd1; c.gran = 3'd2; c.pos = 4'd1; c.dbase = 10'(POOL_BLOCKS / 8);
    set_dec(1, 1, c);
    map_cmd(map_word(1, 11'(POOL_BLOCKS / 4), alloc_pool()));
    map_cmd(map_word(1, 11'(POOL_BLOCKS / 4 + 1), alloc_pool()));
    commit();
    for (int i = 0; i < 64; i++) begin
      bit [51:0] a = (52'h800 << 28) + 52'(1024 * rng.below(1 << 18)) + 52'(64 * rng.below(32));
      void'(req(1, OP_WR, a, rng.line()));
      void'(req(1, OP_RD, a));
    end
    drain();
  end

  // a decoder with mapped blocks cannot be disabled or moved, and its lines stay reachable
  for (int i = 0; i < 32; i++) ok_lines.push_back(env.gen[2].lines[i]);
  begin
    pd_dec_t keep = env.ref_model.shadow[2][0];
    pd_dec_t moved = keep;
    moved.base = keep.base + 24'h4;
    set_dec(2, 0, '0);
    commit();
    set_dec(2, 0, moved);
    commit();
    set_dec(2, 0, keep);
  end
  foreach (ok_lines[i]) begin
    void'(req(2, OP_RD, ok_lines[i]));
    void'(req(2, OP_WR, ok_lines[i], rng.line()));
  end
  drain();

  // revoked by rst_n
  for (int i = 0; i < 32; i++) ok_lines[i] = env.gen[3].lines[i];
  global_reset();
  wait_init();
  foreach (ok_lines[i]) begin
    void'(req(3, OP_RD, ok_lines[i]));
    void'(req(3, OP_WR, ok_lines[i], rng.line()));
  end
  drain();
endtask

task expect_perr(int kind, int h, int tag);
  bit [31:0] d;
  rd(R_PERR_LOG, d);
  if (!d[0] || int'(d[3:1]) != kind || int'(d[5:4]) != h || (tag >= 0 && int'(d[31:16]) != tag))
    pd_log::err($sformatf("PERR_LOG %h, expected kind %0d host %0d tag %0h", d, kind, h, tag));
  else pd_log::ok();
  for (int i = 0; i < 8; i++) begin
    rd(R_PERR_LOG, d);
    if (!d[0]) break;
    if (int'(d[3:1]) != kind || int'(d[5:4]) != h)
      pd_log::err($sformatf("PERR_LOG holds an extra entry %h", d));
  end
  pd_log::check(!d[0], "PERR_LOG does not empty");
endtask

task t_proto_err();
  pd_txn t;
  bit [31:0] d;
  int n;
  start();
  std_setup(2);
  wr_fm_irq_enable();
  rd_check(R_PORT_ERR, 0);
  pd_log::check(vif.irq_fm == 0, "irq_fm raised before any error");

  // reserved opcode
  t = req(0, OP_RSVD, env.gen[0].lines[0]);
  drain();
  expect_perr(3, 0, int'(t.tag));

  // snoop response with nothing pending
  env.host[1].respond(6'd5, env.now);
  cycles(30);
  expect_perr(4, 1, -1);

  // write without a write-data credit
  for (int c = 0; c < CHANS; c++) env.mem[c].hold_w = 1;
  for (int i = 0; i < WD_CDT_TOTAL; i++) void'(req(2, OP_WR, env.gen[2].lines[i % 64], rng.line()));
  n = 0;
  while ((env.host[2].wd_cdt != 0 || env.host[2].q.size() != 0 || env.host[2].pending != null) && n < 3000) begin
    cycles(10);
    n += 10;
  end
  pd_log::check(env.host[2].wd_cdt == 0, "host 2 write-data credits not exhausted");
  t = req(2, OP_WR, env.gen[2].lines[0], rng.line());
  t.no_wd_cdt = 1;
  cycles(300);
  for (int c = 0; c < CHANS; c++) env.mem[c].hold_w = 0;
  drain();
  expect_perr(2, 2, int'(t.tag));

  // request without a header credit: fill the tracker with error reads whose completions are withheld
  env.host[3].hold_ndc = 1;
  for (int i = 0; i < 400; i++) void'(req(3, OP_RD, env.gen[3].err_lines[0]));
  n = 0;
  while (n < 5000) begin
    longint s = env.host[3].n_sent;
    cycles(100);
    n += 100;
    if (env.host[3].n_sent == s && env.host[3].req_cdt == 0) break;
  end
  pd_log::check(env.host[3].req_cdt == 0, "host 3 header credits not exhausted");
  t = new();
  t.op = OP_RD;
  t.addr = env.gen[3].err_lines[0];
  t.no_hdr_cdt = 1;
  if (env.host[3].pending != null) env.host[3].q.push_front(env.host[3].pending);
  env.host[3].pending = t;
  cycles(20);
  env.host[3].hold_ndc = 0;
  drain();
  expect_perr(1, 3, int'(t.tag));

  // outbound credit count pushed above 255
  env.host[0].owe_dc += 300;
  cycles(200);
  expect_perr(5, 0, -1);

  // error status and interrupt
  rd_check(R_PORT_ERR, 32'hF, 32'hF);
  rd_check(R_FM_IRQ_STATUS, 32'h1, 32'h1);
  pd_log::check(vif.irq_fm == 1, "irq_fm low with PROTO_ERR pending");
  wr(R_FM_IRQ_MASK, 32'h1);
  cycles(2);
  pd_log::check(vif.irq_fm == 0, "irq_fm high with PROTO_ERR masked");
  wr(R_FM_IRQ_MASK, 32'h0);
  wr(R_FM_IRQ_STATUS, 32'h1);
  wr(R_PORT_ERR, 32'hF);
  rd_check(R_FM_IRQ_STATUS, 32'h0, 32'h1);
  rd_check(R_PORT_ERR, 32'h0, 32'hF);
  cycles(2);
  pd_log::check(vif.irq_fm == 0, "irq_fm high after clearing PROTO_ERR");
endtask

task t_csr();
  bit [31:0] d;
  bit [15:0] ro[$];
  bit [15:0] unmapped[$];
  bit [10:0] pb;
  start();

  // identity and status
  rd_check(R_ID, 32'h5044_0001);
  pd_log::check(env.apb.waits == 0, "ID read inserted wait states");
  rd_check(R_INSTANCE, seed & 3, 32'h3);
  rd_check(R_STATUS, 32'h0F1, 32'hFF7);

  // reset values
  rd_check(R_CTRL, 0, 32'h7);
  rd_check(R_FM_IRQ_STATUS, 0, 32'h1FF);
  rd_check(R_FM_IRQ_ENABLE, 0, 32'h1FF);
  rd_check(R_FM_IRQ_MASK, 0, 32'h1FF);
  rd_check(R_SAN_STATUS, 0, 32'h07FF_0001);
  rd_check(R_SAN_SENT, 0, 32'h3F_FFFF);
  rd_check(R_SAN_ACKED, 0, 32'h3F_FFFF);
  rd_check(R_SAN_ERR, 0, 32'h07FF_FFFF);
  rd_check(R_PORT_ERR, 0, 32'hF);
  rd_check(R_EPOCH_CNT0, 0, 32'hFFFF);
  rd_check(R_EPOCH_CNT1, 0, 32'hFFFF);
  rd_check(R_RCFG_STATUS, 0, 32'h3F);
  rd_check(R_TBL_ADDR, 0, 32'h13FFF);
  rd_check(R_PERR_LOG, 0, 32'h1);
  rd_check(R_SF_CTRL, SF_TICK_RESET, 32'hFFFF);
  rd_check(R_SF_STATUS, 0, 32'h7F);
  for (int h = 0; h < HOSTS; h++) rd_check(R_SF_TO_CNT + 16'(4 * h), 0, 32'hFFFF);
  for (int h = 0; h < HOSTS; h++) begin
    for (int dd = 0; dd < 4; dd++) begin
      rd_check(hreg(h, 16'(dd * 16) + O_DEC_BASE), 0, 32'hFF_FFFF);
      rd_check(hreg(h, 16'(dd * 16) + O_DEC_SIZE), 0, 32'h7FF);
      rd_check(hreg(h, 16'(dd * 16) + O_DEC_CTRL), 0, 32'hF_0771);
      rd_check(hreg(h, 16'(dd * 16) + O_DEC_DPA), 0, 32'h3FF);
    end
    rd_check(hreg(h, O_QOS_WEIGHT), 1, 32'hFF);
    rd_check(hreg(h, O_QOS_PEAK_INT), 0, 32'hFFFF);
    rd_check(hreg(h, O_QOS_PEAK_TOL), 0, 32'hFF_FFFF);
    rd_check(hreg(h, O_QOS_SUST_INT), 0, 32'hFFFF);
    rd_check(hreg(h, O_QOS_SUST_TOL), 0, 32'hFF_FFFF);
    rd_check(hreg(h, O_QOS_GUAR_INT), 0, 32'hFFFF);
    rd_check(hreg(h, O_QOS_GUAR_LIM), 0, 32'hFF_FFFF);
    rd_check(hreg(h, O_QOS_CAP), 32'h0030_0030, 32'h01FF_01FF);
    rd_check(hreg(h, O_QOS_PARK), 32'h000E_000E, 32'h007F_007F);
    rd_check(hreg(h, O_QOS_LOAD_THR), QOS_LOAD_THR_RESET, 32'h1FF7_FDFF);
    rd_check(hreg(h, O_HOST_IRQ_STATUS), 0, 32'h1);
    rd_check(hreg(h, O_HOST_IRQ_ENABLE), 0, 32'h1);
    rd_check(hreg(h, O_HOST_IRQ_MASK), 0, 32'h1);
  end
  rd_check(R_BG_BASE + O_QOS_WEIGHT, 1, 32'hFF);
  rd_check(R_BG_BASE + O_QOS_CAP, 32'h0040_0040, 32'h01FF_01FF);
  rd_check(R_BG_BASE + O_QOS_PARK, 32'h0008_0008, 32'h007F_007F);
  pd_log::check(vif.irq_host == 0 && vif.irq_fm == 0, "interrupts raised out of reset");

  // read-write fields
  for (int h = 0; h < HOSTS; h++) begin
    bit [15:0] regs[$] = '{O_QOS_PEAK_INT, O_QOS_PEAK_TOL, O_QOS_SUST_INT, O_QOS_SUST_TOL, O_QOS_GUAR_INT,
                           O_QOS_GUAR_LIM, O_QOS_LOAD_THR, 16'h20 + O_DEC_BASE, 16'h20 + O_DEC_SIZE,
                           16'h20 + O_DEC_DPA, O_HOST_IRQ_ENABLE, O_HOST_IRQ_MASK};
    bit [31:0] masks[$] = '{32'hFFFF, 32'hFF_FFFF, 32'hFFFF, 32'hFF_FFFF, 32'hFFFF, 32'hFF_FFFF, 32'h1FF7_FDFF,
                            32'hFF_FFFF, 32'h7FF, 32'h3FF, 32'h1, 32'h1};
    foreach (regs[i]) begin
      bit [31:0] v = 32'(rng.next());
      wr(hreg(h, regs[i]), v);
      rd_check(hreg(h, regs[i]), v & masks[i]);
      wr(hreg(h, regs[i]), 0);
    end
    wr(hreg(h, O_QOS_LOAD_THR), QOS_LOAD_THR_RESET);
  end

  // byte strobes
  wr(hreg(0, O_DEC_BASE), 32'hAABB_CCDD, 0, 4'b0101);
  rd_check(hreg(0, O_DEC_BASE), 32'h00BB_00DD, 32'hFF_FFFF);
  wr(hreg(0, O_DEC_BASE), 0);

  // read-only and unmapped addresses
  ro = '{R_ID, R_INSTANCE, R_STATUS, R_PERR_LOG, R_EPOCH_CNT0, R_EPOCH_CNT1, R_RCFG_STATUS, R_TBL_DATA0, R_TBL_DATA1,
        R_SF_STATUS, R_SAN_STATUS, R_SAN_SENT, R_SAN_ACKED, R_SCRUB_STATUS, R_SCRUB_READS, R_SCRUB_CORR,
        R_SCRUB_UNCORR, R_ERRLOG_HOST, R_ERRLOG_FM + 16'h8};
  foreach (ro[i]) wr(ro[i], 32'hFFFF_FFFF, -1);
  rd_check(R_ID, 32'h5044_0001);
  unmapped = '{16'h0030, 16'h00FC, 16'h0208, 16'h020C, 16'h0220, 16'h0310, 16'h0338, 16'h0390, 16'h03FC, 16'h1040,
              16'h10AC, 16'h10D0, 16'h1400, 16'h14C0, 16'h2000, 16'hFFFC};
  foreach (unmapped[i]) begin
    rd(unmapped[i], d, 1);
    wr(unmapped[i], 32'h1234_5678, -1);
  end

  // sanitize error count clears on any write
  wr(R_SAN_ERR, 32'hFFFF_FFFF);
  rd_check(R_SAN_ERR, 0, 32'h07FF_FFFF);

  // snoop filter registers
  wr(R_SF_CTRL, 32'h0000_0123);
  rd_check(R_SF_CTRL, 32'h123, 32'hFFFF);
  wr(R_SF_CTRL, SF_TICK_RESET);
  for (int h = 0; h < HOSTS; h++) begin
    wr(R_SF_TO_CNT + 16'(4 * h), 32'hFFFF);
    rd_check(R_SF_TO_CNT + 16'(4 * h), 0, 32'hFFFF);
  end

  // QoS refusals
  wr(hreg(0, O_QOS_WEIGHT), 0, E_WEIGHT);
  rd_check(hreg(0, O_QOS_WEIGHT), 1, 32'hFF);
  wr(hreg(0, O_QOS_WEIGHT), 32'd200);
  rd_check(hreg(0, O_QOS_WEIGHT), 200, 32'hFF);
  wr(hreg(0, O_QOS_WEIGHT), 1);
  wr(hreg(0, O_QOS_CAP), 32'h0030_0031, E_CAP_SUM);
  wr(hreg(1, O_QOS_CAP), 32'h0031_0030, E_CAP_SUM);
  wr(R_BG_BASE + O_QOS_CAP, 32'h0040_0041, E_CAP_SUM);
  wr(hreg(2, O_QOS_CAP), 32'h0020_0020);
  wr(hreg(3, O_QOS_CAP), 32'h0040_0040);
  rd_check(hreg(3, O_QOS_CAP), 32'h0040_0040, 32'h01FF_01FF);
  wr(hreg(3, O_QOS_CAP), 32'h0030_0030);
  wr(hreg(2, O_QOS_CAP), 32'h0030_0030);
  wr(hreg(0, O_QOS_PARK), 32'h000E_000F, E_PARK_SUM);
  wr(R_BG_BASE + O_QOS_PARK, 32'h0009_0008, E_PARK_SUM);
  rd_check(hreg(0, O_QOS_PARK), 32'h000E_000E, 32'h007F_007F);

  // channel granularity is writable until the first commit
  wr(R_CTRL, 32'h5, E_CHAN_GRAN);
  rd_check(R_CTRL, 0, 32'h7);
  wr(R_CTRL, 32'h2);
  rd_check(R_CTRL, 2, 32'h7);
  env.ref_model.chan_gran = 2;

  // interrupts
  wr(R_FM_IRQ_ENABLE, 32'h2);
  commit();
  rb_done(FM_COMMIT_DONE, "empty commit");
  rd_check(R_FM_IRQ_STATUS, 32'h2, 32'h1FF);
  cycles(2);
  pd_log::check(vif.irq_fm == 1, "irq_fm low with COMMIT_DONE pending");
  wr(R_FM_IRQ_MASK, 32'h2);
  cycles(2);
  pd_log::check(vif.irq_fm == 0, "irq_fm high with COMMIT_DONE masked");
  wr(R_FM_IRQ_STATUS, 32'h2);
  rd_check(R_FM_IRQ_STATUS, 32'h0, 32'h1FF);
  wr(R_FM_IRQ_MASK, 32'h0);
  wr(R_FM_IRQ_ENABLE, 32'h0);
  wr(hreg(1, O_HOST_IRQ_ENABLE), 1);
  wr(hreg(1, O_HOST_IRQ_STATUS), 1);
  rd_check(hreg(1, O_HOST_IRQ_STATUS), 0, 32'h1);
  pd_log::check(vif.irq_host == 0, "irq_host raised with no source");

  // and locked after it
  wr(R_CTRL, 32'h1, E_CHAN_GRAN);
  rd_check(R_CTRL, 2, 32'h7);

  // map command refusals
  for (int op = 0; op < 8; op++)
    if (!(3'(op) inside {MAP_ADD_OWNED, MAP_ADD_SHARER, MAP_REMOVE_SHARER, MAP_CLEAR_OMH, MAP_RELEASE}))
      wr(R_MAP_CMD, map_word(0, 11'd1, 11'd1, 3'(op)), E_UNSUP);
  wr(R_MAP_CMD, map_word(0, 11'd1, 11'd1), -1, 4'h7);
  for (int i = 0; i < 8; i++) map_cmd(map_word(1, 11'(i), 11'(100 + i)));
  wr(R_MAP_CMD, map_word(1, 11'd9, 11'd99), E_QFULL);
  rd_check(R_RCFG_STATUS, 32'h8, 32'hF);
  discard();
  rd_check(R_RCFG_STATUS, 32'h0, 32'hF);
  pb = alloc_pool();
  map_cmd(map_word(0, 11'd1, pb));
  commit();
  map_cmd(map_word(1, 11'd2, pb));
  commit();
  rd_check(R_RCFG_STATUS, 32'h1, 32'hF);
  discard();
  map_cmd(map_word(0, 11'd1, alloc_pool()));
  commit();
  discard();
  begin
    bit [10:0] p2 = alloc_pool();
    map_cmd(map_word(2, 11'd5, alloc_pool()));
    map_cmd(map_word(2, 11'd6, p2));
    map_cmd(map_word(3, 11'd6, p2));
    commit();
    discard();
  end

  // table reads
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd0, 1'b0, 11'd1});
  rd_check(R_TBL_DATA0, {16'h0, env.ref_model.fwd_entry(0, 11'd1)}, 32'h3FFF);
  wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, pb});
  begin
    bit [52:0] rv = env.ref_model.rev_entry(pb);
    rd_check(R_TBL_DATA0, rv[31:0]);
    rd_check(R_TBL_DATA1, {11'h0, rv[52:32]}, 32'h1F_FFFF);
  end
  repeat (4) begin
    bit [10:0] b = 11'(rng.below(POOL_BLOCKS));
    bit [52:0] rv = env.ref_model.rev_entry(b);
    wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, b});
    rd_check(R_TBL_DATA0, rv[31:0], 32'h1FF);
  end
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd2, 1'b0, 11'd77});
  rd_check(R_TBL_DATA0, 0, 32'h3FFF);

  // COMMIT_DONE within the bound for one to eight queued adds
  wr(R_FM_IRQ_ENABLE, 32'h1 << FM_COMMIT_DONE);
  for (int n = 1; n <= 8; n++) begin
    rb_quiet();
    for (int i = 0; i < n; i++) map_cmd(map_word(i % HOSTS, 11'(200 + 8 * n + i), alloc_pool()));
    commit();
    rb_done(FM_COMMIT_DONE, $sformatf("commit of %0d adds", n));
  end
  wr(R_FM_IRQ_ENABLE, 32'h0);
  wr(R_FM_IRQ_STATUS, 32'h3FF);
  pd_log::check(rb_checked == 9, $sformatf("%0d commit bounds checked, expected 9", rb_checked));
endtask

task t_rst_global();
  bit [51:0] old[HOSTS][$];
  start();
  std_setup(4);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 700);
  cycles(3000 + int'(rng.below(2000)));

  // reset in mid-traffic
  for (int h = 0; h < HOSTS; h++) old[h] = env.gen[h].lines;
  stop_traffic();
  global_reset(12);
  begin
    bit [31:0] d;
    rd(R_STATUS, d);
    pd_log::check(!d[0], "STATUS.INIT_DONE set right after rst_n");
  end
  void'(first_request(0, OP_RD, old[0][0]));
  void'(first_request(1, OP_WR, old[1][1]));
  void'(first_request(2, OP_PWR, old[2][2]));
  void'(first_request(3, OP_RD, env.gen[3].err_lines[0]));
  wait_init();
  cycles(20);
  for (int h = 0; h < HOSTS; h++) check_first_access(h, "rst_n");

  // same layout again; old data must still be there
  std_setup(4, 0, 1);
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].lines = old[h];
    foreach (old[h][i]) void'(req(h, OP_RD, old[h][i]));
  end
  drain();
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 10, 700);
  cycles(3000);
endtask

task t_port_reset();
  bit [31:0] d;
  start();
  std_setup(4);
  wr(R_FM_IRQ_ENABLE, 32'h8);
  backpressure(100, 10);
  for (int h = 0; h < HOSTS; h++) begin
    traffic(h, 600, 250, 20, 500, 900);
    env.host[h].delay_max = 8;
  end
  for (int h = 0; h < HOSTS; h++) begin
    cycles(1500 + int'(rng.below(1500)));
    env.host[h].reset_req = 1;
    cycles(3);
    rd(R_STATUS, d);
    pd_log::check(d[8+h] && !d[4+h], $sformatf("STATUS during port %0d reset is %h", h, d));
    cycles(20 + int'(rng.below(200)));
    void'(first_request(h, h[0] ? OP_WR : OP_RD, env.gen[h].lines[0]));
    env.host[h].release_req = 1;
    wait_port_up(h, 20000);
    cycles(10);
    check_first_access(h, "port reset");
    rd(R_STATUS, d);
    pd_log::check(d[4+h] && !d[8+h], $sformatf("STATUS after port %0d reset is %h", h, d));
    rd_check(R_FM_IRQ_STATUS, 32'h8, 32'h8);
    wr(R_FM_IRQ_STATUS, 32'h8);
  end
  cycles(2000);
endtask

task t_port_reset_inflight();
  start();
  std_setup(4);
  for (int h = 0; h < HOSTS; h++) traffic(h, 600, 250, 0, 500, 500);
  traffic(1, 800, 250, 0, 200, 1000);
  env.host[1].hold_dc = 1;
  env.host[1].hold_ndc = 1;
  cycles(1500);
  $display("port 1 has %0d requests in flight at reset", env.host[1].outst.num());
  pd_log::check(env.host[1].outst.num() > 150, "too few requests in flight before the port reset");
  env.host[1].reset_req = 1;
  env.host[1].hold_dc = 0;
  env.host[1].hold_ndc = 0;
  cycles(100);
  void'(first_request(1, OP_RD, env.gen[1].lines[1]));
  env.host[1].release_req = 1;
  wait_port_up(1);
  cycles(10);
  check_first_access(1, "port reset in flight");
  cycles(4000);
endtask

task t_write_flood();
  start();
  std_setup(4);
  for (int h = 0; h < HOSTS; h++) begin
    env.gen[h].lines.delete();
    env.gen[h].set_pm = 0;
    for (int i = 0; i < 512; i++) env.gen[h].lines.push_back(env.gen[h].pick_addr());
    traffic(h, 0, 300, 0, 1000);
  end
  cycles(15000);
  drain();
  for (int h = 0; h < HOSTS; h++) foreach (env.gen[h].lines[i]) void'(req(h, OP_RD, env.gen[h].lines[i]));
  drain();
endtask

task t_init_busy();
  bit [31:0] d;
  longint done_cycle;
  int n = 0;
  cycles(10);
  env.rst_release_req = 1;
  cycles(2);

  // refused while the sweep runs
  map_cmd(map_word(0, 11'd0, 11'd10));
  commit();
  rd(R_RCFG_STATUS, d);
  pd_log::check(d[5], "RCFG_STATUS.INIT_BUSY clear during the sweep");
  rd(R_STATUS, d);
  pd_log::check(!d[0], "STATUS.INIT_DONE set during the sweep");
  void'(req(0, OP_RD, 52'h8_0000_0000_0000));

  // accepted in the first cycle INIT_DONE reads 1
  do begin
    rd(R_STATUS, d);
    n++;
  end while (!d[0] && n < 3000);
  done_cycle = env.now;
  env.ref_model.init_done = 1;
  backdoor_free(2048'(1) << 10);
  map_cmd(map_word(0, 11'd0, 11'd10));
  set_dec(0, 0, std_dec(0));
  commit();
  $display("INIT_DONE seen %0d cycles after rst_n release, host 0 ready after %0d", done_cycle - env.rst_release_cycle,
           env.host[0].up_cycle - env.rst_release_cycle);
  pd_log::check(done_cycle - env.rst_release_cycle >= INIT_SWEEP_CYCLES, "initialization sweep shorter than 2,048 cycles");
  pd_log::check(done_cycle - env.rst_release_cycle <= INIT_SWEEP_CYCLES + 200, "initialization sweep far longer than 2,048 cycles");
  pd_log::check(env.host[0].up && env.host[0].up_cycle - env.rst_release_cycle >= INIT_SWEEP_CYCLES,
                "host port ready before the sweep finished");
  check_first_access(0, "initialization sweep");

  // initial table state
  repeat (6) begin
    bit [10:0] b = 11'(11 + rng.below(2000));
    wr(R_TBL_ADDR, {15'h0, 1'b1, 2'b0, 2'd0, 1'b0, b});
    rd_check(R_TBL_DATA0, {23'h0, 4'h0, 2'h0, BLK_DIRTY}, 32'h1FF);
  end
  wr(R_TBL_ADDR, {15'h0, 1'b0, 2'b0, 2'd1, 1'b0, 11'd0});
  rd_check(R_TBL_DATA0, 0, 32'h3FFF);

  std_traffic(0);
  for (int i = 0; i < 32; i++) begin
    void'(req(0, OP_WR, env.gen[0].lines[i], rng.line()));
    void'(req(0, OP_RD, env.gen[0].lines[i]));
  end
  drain();
endtask

// back-to-back requests of one host to one line, on both lanes
task t_same_line();
  start();
  std_setup(2);
  for (int round = 0; round < 20; round++) begin
    for (int h = 0; h < HOSTS; h++)
      for (int c = 0; c < CHANS; c++) begin
        bit [51:0] a = line_on_chan(h, c);
        for (int i = 0; i < 6; i++)
          case (rng.below(3))
            0: void'(req(h, OP_WR, a, rng.line()));
            1: void'(req(h, OP_PWR, a, rng.line(), rng.next()));
            default: void'(req(h, OP_RD, a));
          endcase
        void'(req(h, OP_RD, a));
      end
    if (round % 5 == 4) drain();
  end
  drain();
endtask

// the environment must see a corrupted read, a corrupted write and an access outside the owned blocks
task t_sb_selfcheck();
  bit [51:0] a;
  bit [8:0] t1;
  int chan;
  bit [39:0] axi;
  bit [10:0] pb;
  start();
  std_setup(2);
  a = env.gen[0].lines[0];
  void'(env.ref_model.route(0, a, chan, axi, pb));
  void'(req(0, OP_WR, a, rng.line()));
  drain();

  pd_log::expecting = 1;
  pd_log::caught = 0;
  env.mem[chan].corrupt_r_next = 1;
  void'(req(0, OP_RD, a));
  drain();
  pd_log::check_caught(1, "corrupted read data");

  env.mem[chan].corrupt_w_next = 1;
  void'(req(0, OP_WR, a, rng.line()));
  drain();
  pd_log::check_caught(1, "corrupted write data");
  void'(req(0, OP_WR, a, rng.line()));
  drain();

  env.ref_model.rev_owner[pb] = 2'd3;
  env.ref_model.rev_hvalid[pb] = 4'h8;
  void'(req(0, OP_RD, a));
  drain();
  env.ref_model.rev_owner[pb] = 2'd0;
  env.ref_model.rev_hvalid[pb] = 4'h1;
  pd_log::check_caught(1, "access outside the owned blocks");

  begin
    bit [37:0] dpa;
    void'(env.ref_model.decode(0, a, dpa));
    env.ref_model.fwd_valid[0][dpa[37:27]] = 0;
    void'(req(0, OP_RD, a));
    drain();
    env.ref_model.fwd_valid[0][dpa[37:27]] = 1;
  end
  pd_log::check_caught(2, "status and unexpected AXI access");

  env.mem[chan].corrupt_b_next = 1;
  void'(req(0, OP_WR, a, rng.line()));
  drain();
  pd_log::check_caught(1, "write error response");
  void'(req(0, OP_WR, a, rng.line()));
  drain();

  t1 = env.load_thr[0][0];
  env.load_thr[0][0] = 9'd0;
  void'(req(0, OP_RD, a));
  drain();
  env.load_thr[0][0] = t1;
  pd_log::check_caught(1, "wrong load indicator");
  pd_log::expecting = 0;
  void'(req(0, OP_RD, a));
  drain();
endtask

// at reset thresholds and caps, host 0's load alone shows every level on its data completions
task t_load_reset();
  pd_host hp = env.host[0];
  int n = 2 * QOS_CAP_RESET;
  int prior[4];
  int checks, exact, wait_n;
  start();
  std_setup(8);
  env.gen[0].set_pm = 0;
  for (int h = 0; h < HOSTS; h++) rd_check(hreg(h, O_QOS_LOAD_THR), QOS_LOAD_THR_RESET);

  // one completion at a time
  hold_reads(n);
  release_in_steps(n, $sformatf("%0d reads released one at a time", n), "", 1);

  // back to back while the count falls, each against the count exactly three cycles before it
  env.load_late_min = 3;
  env.load_late_max = 3;
  hold_reads(n);
  prior = env.load_seen[0];
  checks = env.load_checks[0];
  exact = env.load_exact[0];
  hp.hold_dc = 0;
  wait_n = 0;
  while (hp.outst.num() != 0 && wait_n < 2000) begin
    cycles(1);
    wait_n++;
  end
  $display("%0d reads released at once: loads %0d %0d %0d %0d, %0d of %0d checks exact", n,
           env.load_seen[0][0] - prior[0], env.load_seen[0][1] - prior[1], env.load_seen[0][2] - prior[2],
           env.load_seen[0][3] - prior[3], env.load_exact[0] - exact, env.load_checks[0] - checks);
  for (int v = 0; v < 4; v++)
    pd_log::check(env.load_seen[0][v] - prior[v] != 0, $sformatf("no completion with load %0d in the burst", v));
  pd_log::check(env.load_checks[0] - checks == n, $sformatf("%0d of %0d completions checked", env.load_checks[0] - checks, n));
endtask
