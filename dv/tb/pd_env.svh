// APB4 manager
class pd_apb;
  virtual pd_top_if vif;
  int waits;
  int max_wait = 5000;
  bit aborted;

  function new(virtual pd_top_if top_if);
    vif = top_if;
    vif.apb_psel = 0;
    vif.apb_penable = 0;
    vif.apb_pwrite = 0;
    vif.apb_paddr = 0;
    vif.apb_pwdata = 0;
    vif.apb_pstrb = 0;
    vif.apb_pprot = 0;
  endfunction

  // signals change 1 ns after negedge and are sampled 1 ns before posedge
  task xfer(bit wr, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strb, output bit [31:0] rdata,
            output bit slverr);
    @(negedge vif.clk);
    #1;
    vif.apb_psel = 1;
    vif.apb_penable = 0;
    vif.apb_pwrite = wr;
    vif.apb_paddr = addr;
    vif.apb_pwdata = wdata;
    vif.apb_pstrb = wr ? strb : 4'h0;
    vif.apb_pprot = addr[4:2];
    @(negedge vif.clk);
    #1;
    vif.apb_penable = 1;
    waits = 0;
    aborted = 0;
    forever begin
      #3;
      if (vif.apb_pready === 1'b1 && vif.rst_n === 1'b1) break;

      // a manager outside the reset gives up after four cycles of rst_n
      if (vif.rst_n !== 1'b1 && waits >= 4) begin
        aborted = 1;
        break;
      end
      waits++;
      if (waits > max_wait) begin
        pd_log::err($sformatf("apb: no pready at %h", addr));
        break;
      end
      @(negedge vif.clk);
      #1;
    end
    rdata = vif.apb_prdata;
    slverr = vif.apb_pslverr;
    @(negedge vif.clk);
    #1;
    vif.apb_psel = 0;
    vif.apb_penable = 0;
    vif.apb_pwrite = 0;
  endtask

  task write(bit [15:0] addr, bit [31:0] data, output bit slverr, input bit [3:0] strb = 4'hF);
    bit [31:0] r;
    xfer(1, addr, data, strb, r, slverr);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data, output bit slverr);
    xfer(0, addr, 0, 0, data, slverr);
  endtask
endclass

// environment: agents, memory, reference model and scoreboard
class pd_env;
  virtual pd_top_if vif;
  pd_ref ref_model;
  pd_axi_mem mem[CHANS];
  pd_host host[HOSTS];
  pd_gen gen[HOSTS];
  pd_apb apb;

  longint now;
  bit rst_assert_req;
  bit rst_release_req;
  longint rst_release_cycle;
  longint last_progress;
  int watchdog_limit = 20000;
  bit hung;

  // expected AXI accesses by memory line
  pd_txn exp_ax[bit [34:0]][$];

  // shared lines: reads not yet seen at AXI, AXI reads returned and not yet completed,
  // and every host's requests in flight by host and line
  pd_txn sh_rd[bit [34:0]][$];
  int sh_r_avail[bit [34:0]];
  pd_txn own_sh[bit [36:0]][$];
  pd_txn last_w[bit [34:0]][$];
  longint seq;
  longint n_sh_wr_checked;
  longint n_sh_rd_checked;
  longint n_installs;

  // measurement
  longint lines_by_host[5];
  longint lines_by_chan[CHANS];
  bit check_load_idle;
  int load_seen[HOSTS][4];

  // load indicator: bounds of each host's outstanding count over the last cycles
  int count_lower[HOSTS];
  int count_upper[HOSTS];
  int lower_hist[HOSTS][16];
  int upper_hist[HOSTS][16];
  bit [8:0] load_thr[HOSTS][3];
  bit regulated[HOSTS];
  bit [15:0] peak_int[HOSTS];
  bit [15:0] sust_int[HOSTS];
  longint qos_change[HOSTS];
  bit check_load = 1;
  bit trace_load;
  int load_late_min = 1;
  int load_late_max = 5;
  pd_txn b_leave[$];
  pd_txn b_leave_late[$];
  pd_txn b_leave_later[$];
  int load_checks[HOSTS];
  int load_exact[HOSTS];

  // injected memory errors seen at the ports
  longint n_werr_done;
  longint n_poison_done;

  // blocks and hosts a commit in progress may cut off, and private lines whose last write may
  // have been refused by it
  bit [3:0] touched[bit [10:0]];
  bit uncertain[bit [34:0]];
  longint n_either_refused;
  longint n_either_done;

  // zero writes of sanitize
  bit last_w_san;
  longint n_san_w;

  // completion bounds of reconfiguration: registers as written, shared requests that may take a
  // tracker entry, lines of each block that hosts read as shared, and zero write latency
  bit [31:0] reg_val[bit [15:0]];
  longint n_sh_live;
  bit [3:0] rec_keys[bit [10:0]][bit [34:0]];
  longint rec_when[bit [10:0]][bit [34:0]];
  longint san_w_at[bit [34:0]];
  longint san_lat_max;

  // scrub reads and write-backs, error logs and the interrupts they raise
  pd_scrub_ref scrub_ref;
  pd_err_ref err_ref;
  bit last_ar_scrub;
  bit last_w_wb;
  longint n_wb_checked;
  bit irq_host_seen[HOSTS];
  bit irq_fm_seen;

  // port trace under +debug
  bit debug;
  bit [127:0] debug_prev;

  function new(virtual pd_top_if top_if, int seed);
    vif = top_if;
    ref_model = new();
    scrub_ref = new(ref_model);
    err_ref = new(ref_model);
    apb = new(vif);
    for (int c = 0; c < CHANS; c++) mem[c] = new(vif, this, c, 64'(seed) * 977 + 64'(c) + 11);
    for (int h = 0; h < HOSTS; h++) begin
      gen[h] = new(h, ref_model, 64'(seed) * 7919 + 64'(h) + 101);
      host[h] = new(vif, this, h, 64'(seed) * 104729 + 64'(h) + 7, gen[h]);
    end
    debug = $test$plusargs("debug");
    qos_reset();
    vif.rst_n = 1;
    vif.host_rst_n = 4'hF;
    vif.instance_id = 2'(seed);
    vif.backdoor_free = '0;
    vif.backdoor_go = 0;
    vif.host_req_data = '0;
    for (int h = 0; h < HOSTS; h++) host[h].drive_idle();
    for (int c = 0; c < CHANS; c++) mem[c].drive_idle();
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      now++;
      pd_log::cycle = now;
      step();
    end
  endtask

  function void global_reset_state();
    pd_txn t;
    bit [34:0] k;

    // lines whose writes may or may not have landed take the memory value
    if (exp_ax.first(k))
      do begin
        foreach (exp_ax[k][i]) begin
          t = exp_ax[k][i];
          if (t.op != OP_RD) ref_model.content[k] = mem[t.chan].peek(t.axi_addr);
        end
      end while (exp_ax.next(k));
    exp_ax.delete();
    sh_rd.delete();
    sh_r_avail.delete();
    own_sh.delete();
    last_w.delete();
    for (int h = 0; h < HOSTS; h++) begin
      host[h].may_rec.delete();
      host[h].port_down(now);
      host[h].dropped.delete();
      host[h].pending = null;
      host[h].q.delete();
    end
    for (int c = 0; c < CHANS; c++) mem[c].reset();
    ref_model.global_reset();
    scrub_ref.reset();
    err_ref.clear();
    touched.delete();
    reg_val.delete();
    rec_keys.delete();
    rec_when.delete();
    san_w_at.delete();
    qos_reset();
    b_leave.delete();
    b_leave_late.delete();
    b_leave_later.delete();
  endfunction

  function void qos_reset();
    for (int h = 0; h < HOSTS; h++) begin
      load_thr[h] = '{9'd24, 9'd48, 9'd72};
      regulated[h] = 0;
      peak_int[h] = 0;
      sust_int[h] = 0;
      qos_change[h] = now;
      count_lower[h] = 0;
      count_upper[h] = 0;
    end
  endfunction

  // register writes the load check must follow
  function void note_reg_write(bit [15:0] addr, bit [31:0] data);
    int h;
    bit [7:0] off;
    reg_val[addr] = data;
    if (addr < R_HOST_BASE || addr >= R_BG_BASE) return;
    h = int'((addr - R_HOST_BASE) >> 8);
    off = addr[7:0];
    if (off == O_QOS_LOAD_THR[7:0]) begin
      load_thr[h] = '{data[8:0], data[18:10], data[28:20]};
      qos_change[h] = now;
    end
    if (off == O_QOS_PEAK_INT[7:0]) peak_int[h] = data[15:0];
    if (off == O_QOS_SUST_INT[7:0]) sust_int[h] = data[15:0];
    if (off == O_QOS_PEAK_INT[7:0] || off == O_QOS_SUST_INT[7:0]) begin
      regulated[h] = peak_int[h] != 0 || sust_int[h] != 0;
      qos_change[h] = now;
    end
  endfunction

  function int load_level(int h, int count);
    int n = 0;
    for (int i = 0; i < 3; i++) if (count >= int'(load_thr[h][i])) n++;
    return n;
  endfunction

  function void count_enter(pd_txn t, bit lower);
    if (lower) begin
      if (!t.in_upper || t.in_lower) return;
      t.in_lower = 1;
      count_lower[t.host]++;
    end else begin
      t.in_upper = 1;
      count_upper[t.host]++;
    end
  endfunction

  function void count_leave(pd_txn t);
    if (t.in_lower) count_lower[t.host]--;
    if (t.in_upper) count_upper[t.host]--;
    t.in_lower = 0;
    t.in_upper = 0;
  endfunction

  // the indicator follows the count three cycles late; a wider window is allowed unless a test narrows it
  function void check_load_value(int h, bit [1:0] load);
    int lo = 1 << 30;
    int hi = 0;
    int lvl_lo, lvl_hi;
    if (!check_load || now - qos_change[h] < 8) return;
    for (longint c = now - load_late_max; c <= now - load_late_min; c++) begin
      if (lower_hist[h][c%16] < lo) lo = lower_hist[h][c%16];
      if (upper_hist[h][c%16] > hi) hi = upper_hist[h][c%16];
    end
    lvl_lo = load_level(h, lo);
    lvl_hi = load_level(h, hi);
    if (regulated[h] && lvl_hi < 2) lvl_hi = 2;
    load_checks[h]++;
    if (lvl_lo == lvl_hi) load_exact[h]++;
    if (trace_load) begin
      string hist = "";
      for (longint c = now - 8; c <= now - 1; c++) hist = {hist, $sformatf(" %0d", upper_hist[h][c%16])};
      pd_log::note($sformatf("host%0d load %0d, outstanding from 8 cycles back:%s", h, load, hist));
    end
    if (int'(load) < lvl_lo || int'(load) > lvl_hi)
      pd_log::err($sformatf("host%0d: load indicator %0d, expected %0d to %0d (outstanding %0d to %0d, thresholds %0d %0d %0d, regulator %0d)",
                            h, load, lvl_lo, lvl_hi, lo, hi, load_thr[h][0], load_thr[h][1], load_thr[h][2],
                            regulated[h]));
    else begin
      pd_log::ok();
      return;
    end
    begin
      string hist = "";
      for (longint c = now - 12; c <= now - 1; c++)
        hist = {hist, $sformatf(" %0d:%0d", lower_hist[h][c%16], upper_hist[h][c%16])};
      pd_log::note($sformatf("host%0d outstanding bounds, oldest first:%s", h, hist));
    end
  endfunction

  function void trace();
    bit [127:0] v = {vif.rst_n, vif.host_rst_n, vif.host_ready, vif.apb_psel, vif.apb_penable, vif.apb_pready,
                     vif.apb_pslverr, vif.apb_paddr, vif.apb_prdata, vif.pd_cdt_req, vif.pd_cdt_wd,
                     vif.host_ndc_vld, vif.host_dc_vld, vif.axi_arvalid, vif.axi_awvalid, vif.axi_wvalid,
                     vif.irq_fm};
    if (v != debug_prev)
      $display("[%0d] rst_n %b host_rst_n %b ready %b apb %b%b%b%b addr %h rdata %h cdt %h %h ndc %b dc %b ar %b aw %b w %b irq_fm %b",
               now, vif.rst_n, vif.host_rst_n, vif.host_ready, vif.apb_psel, vif.apb_penable, vif.apb_pready,
               vif.apb_pslverr, vif.apb_paddr, vif.apb_prdata, vif.pd_cdt_req, vif.pd_cdt_wd, vif.host_ndc_vld,
               vif.host_dc_vld, vif.axi_arvalid, vif.axi_awvalid, vif.axi_wvalid, vif.irq_fm);
    debug_prev = v;
  endfunction

  function void step();
    if (debug) trace();
    if (rst_assert_req) begin
      rst_assert_req = 0;
      vif.rst_n = 0;
      global_reset_state();
      return;
    end
    if (rst_release_req) begin
      rst_release_req = 0;
      vif.rst_n = 1;
      rst_release_cycle = now;
    end
    if (!vif.rst_n) begin
      if (vif.apb_psel && vif.apb_penable && vif.apb_pready === 1'b1)
        pd_log::err("APB transfer completed while rst_n is low");
      if (vif.host_ready != 0 || vif.host_ndc_vld != 0 || vif.host_dc_vld != 0 || vif.host_snp_vld != 0 ||
          vif.pd_cdt_req != 0 || vif.pd_cdt_wd != 0 || vif.pd_cdt_snp_rsp != 0)
        pd_log::err("host port active during rst_n");
      for (int c = 0; c < CHANS; c++) mem[c].check_quiet_in_reset();
      return;
    end

    for (int h = 0; h < HOSTS; h++) if (vif.irq_host[h] === 1'b1) irq_host_seen[h] = 1;
    if (vif.irq_fm === 1'b1) irq_fm_seen = 1;

    // port resets requested by the test
    for (int h = 0; h < HOSTS; h++) begin
      if (host[h].reset_req) begin
        host[h].reset_req = 0;
        host[h].in_reset = 1;
        host[h].rst_assert_cycle = now;
        vif.host_rst_n[h] = 0;
        host[h].port_down(now);
        host[h].drive_idle();
      end
      if (host[h].release_req) begin
        host[h].release_req = 0;
        host[h].in_reset = 0;
        vif.host_rst_n[h] = 1;
      end
    end

    // a write leaves the count in the third cycle after its B handshake
    foreach (b_leave_later[i]) count_leave(b_leave_later[i]);
    b_leave_later = b_leave_late;
    b_leave_late = b_leave;
    b_leave.delete();

    for (int c = 0; c < CHANS; c++) mem[c].step(now, now - rst_release_cycle >= 3);
    for (int h = 0; h < HOSTS; h++) host[h].observe(now);
    for (int h = 0; h < HOSTS; h++) host[h].drive(now);
    for (int h = 0; h < HOSTS; h++) begin
      lower_hist[h][now%16] = count_lower[h];
      upper_hist[h][now%16] = count_upper[h];
    end

    // watchdog
    if (busy() && now - last_progress > watchdog_limit && !hung) begin
      hung = 1;
      pd_log::err($sformatf("watchdog: no progress for %0d cycles with work outstanding", watchdog_limit));
    end
    if (!busy()) last_progress = now;
  endfunction

  function bit busy();
    for (int h = 0; h < HOSTS; h++) if (host[h].outst.num() != 0) return 1;
    for (int c = 0; c < CHANS; c++) if (!mem[c].idle()) return 1;
    return 0;
  endfunction

  // scoreboard: request sent
  function void on_send(pd_txn t, longint cycle);
    bit [1:0] st;
    t.send_cycle = cycle;
    last_progress = cycle;
    if (t.no_hdr_cdt) return;
    if (t.op == OP_RSVD || t.no_wd_cdt) begin
      t.exp_status = ST_PROTO_ERR;
      return;
    end
    st = ref_model.route(t.host, t.addr, t.chan, t.axi_addr, t.pool_block);
    if (st != ST_OK) begin
      t.exp_status = st;
      return;
    end
    t.key = pd_ref::key_of(t.chan, t.axi_addr);
    t.axi_exp = 1;
    t.seq = ++seq;
    t.shared = ref_model.is_shared(t.pool_block) || ref_model.ever_shared[t.pool_block];
    if (touched.exists(t.pool_block) && touched[t.pool_block][t.host]) mark_either(t);
    count_enter(t, 0);
    if (t.shared) begin
      send_shared(t);
      return;
    end
    if (t.op != OP_RD) host[t.host].cache.delete(t.key);
    if (t.op == OP_RD) begin
      t.cacheable = host[t.host].cache_blocks.exists(t.pool_block);
      t.exp_dc = 1;
      t.exp_data = ref_model.read_line(t.key);
      t.exp_poison = mem[t.chan].bad_line(t.axi_addr);
      if (!t.exp_poison && mem[t.chan].rd_poison_pm != 0 && mem[t.chan].rng.chance(mem[t.chan].rd_poison_pm)) begin
        t.exp_poison = 1;
        t.inj_rresp = mem[t.chan].rng.chance(500) ? 2'b11 : 2'b10;
      end
      if (ref_model.writer_of.exists(t.key) && ref_model.writer_of[t.key] != t.host) begin
        t.stale_writer = ref_model.writer_of[t.key];
        t.stale_data = ref_model.raw_line(t.key);
      end
    end else begin
      t.exp_strb = t.op == OP_WR ? '1 : t.mask;
      t.exp_wdata = t.data;
      t.axi_optional = t.exp_strb == 0;
      if (!t.axi_optional && mem[t.chan].fail_write.exists(t.axi_addr[39:6])) begin
        mem[t.chan].fail_write.delete(t.axi_addr[39:6]);
        t.inj_bresp = 2'b10;
      end else if (!t.axi_optional && mem[t.chan].wr_err_pm != 0 && mem[t.chan].rng.chance(mem[t.chan].wr_err_pm)) begin
        t.inj_bresp = mem[t.chan].rng.chance(500) ? 2'b11 : 2'b10;
      end
      if (t.inj_bresp != 2'b00) t.exp_status = ST_ACC_ERR;
      else begin
        t.exp_status = ST_OK;
        ref_model.write_line(t.key, t.data, t.exp_strb, t.host);
      end
    end
    exp_ax[t.key].push_back(t);
  endfunction

  function void mark_either(pd_txn t);
    t.either = 1;
    if (t.op != OP_RD && !t.shared) uncertain[t.key] = 1;
  endfunction

  // a commit is about to cut these hosts off these blocks, so requests not yet at AXI may be refused
  function void cut_off(bit [3:0] blocks[bit [10:0]]);
    touched = blocks;
    for (int h = 0; h < HOSTS; h++) begin
      int tag;
      if (host[h].outst.first(tag))
        do begin
          pd_txn t = host[h].outst[tag];
          if (t.axi_exp && !t.axi_seen && touched.exists(t.pool_block) && touched[t.pool_block][h]) mark_either(t);
        end while (host[h].outst.next(tag));
    end
  endfunction

  // at the first zero write of a block, every host access to it that reached AXI must be answered
  function void check_drained(bit [10:0] pb);
    int n = 0;
    for (int h = 0; h < HOSTS; h++) begin
      int tag;
      if (host[h].outst.first(tag))
        do begin
          pd_txn t = host[h].outst[tag];
          if (t.axi_exp && t.pool_block == pb && t.axi_seen && !t.resp_seen) n++;
        end while (host[h].outst.next(tag));
      foreach (host[h].dropped[i])
        if (host[h].dropped[i].axi_exp && host[h].dropped[i].pool_block == pb && host[h].dropped[i].axi_seen &&
            !host[h].dropped[i].resp_seen)
          n++;
    end
    if (n != 0) pd_log::err($sformatf("sanitize of pool block %0d started with %0d host accesses to it still at memory", pb, n));
    else pd_log::ok();
  endfunction

  // a zero write of sanitize, known by its block, data and strobes
  function bit san_w(int c, bit [39:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [34:0] k = pd_ref::key_of(c, addr);
    bit [37:0] pool = ref_model.chan_join(c, addr);
    bit [10:0] blk = pool[37:27];
    string e;
    if (!ref_model.sanitizing(blk) || data != 0 || strb != '1) return 0;

    // a corrected scrub read of a line already zeroed is written back as zeros
    begin
      bit [31:0] pl = ref_model.pool_line(c, addr);
      int i = ref_model.line_of_key(k);
      if (ref_model.pass_bits[blk][i/64][i%64] && scrub_ref.wb_wait.exists(pl) && scrub_ref.wb_wait[pl] > 0) return 0;
    end

    if (!ref_model.san_started[blk]) check_drained(blk);
    e = ref_model.san_write(k);
    if (e != "") pd_log::err($sformatf("axi%0d: %s", c, e));
    else pd_log::ok();
    if (exp_ax.exists(k))
      foreach (exp_ax[k][i])
        if (!exp_ax[k][i].refused)
          pd_log::err($sformatf("axi%0d: zero write to %h while host%0d tag %h to the line is still expected", c, addr,
                                exp_ax[k][i].host, exp_ax[k][i].tag));
    uncertain.delete(k);
    lines_by_host[4]++;
    n_san_w++;
    san_w_at[k] = now;
    return 1;
  endfunction

  function void on_san_b(int c, bit [39:0] addr, bit [1:0] resp, bit injected);
    last_progress = now;
    if (resp != 2'b00 && !injected) pd_log::err($sformatf("axi%0d: zero write to %h answered %0d", c, addr, resp));
    if (resp != 2'b00) err_ref.line_event(EK_WRITE_ERR, 4, 2 + c, ref_model.pool_line(c, addr));
    if (san_w_at.exists(pd_ref::key_of(c, addr))) begin
      if (now - san_w_at[pd_ref::key_of(c, addr)] > san_lat_max) san_lat_max = now - san_w_at[pd_ref::key_of(c, addr)];
      san_w_at.delete(pd_ref::key_of(c, addr));
    end
    ref_model.san_ack(pd_ref::key_of(c, addr));
  endfunction

  // a full-line write that carries the line as memory holds it is a scrub write-back; one that does
  // not, to a line with a corrected scrub read waiting, and that no host write explains, is a wrong one
  function bit wb_w(int c, bit [39:0] addr, bit [511:0] data, bit [63:0] strb);
    bit [34:0] k = pd_ref::key_of(c, addr);
    bit [31:0] pl = ref_model.pool_line(c, addr);
    bit host_open = 0;
    bit waiting;
    if (!scrub_ref.used || strb != '1) return 0;
    waiting = scrub_ref.wb_wait.exists(pl) && scrub_ref.wb_wait[pl] > 0;
    if (exp_ax.exists(k))
      foreach (exp_ax[k][i])
        if (exp_ax[k][i].op != OP_RD && !exp_ax[k][i].axi_seen) begin
          host_open = 1;
          if (exp_ax[k][i].exp_strb == '1 && exp_ax[k][i].exp_wdata == data) return 0;
        end
    if (data != mem[c].peek(addr)) begin
      if (!waiting) return 0;
      pd_log::err($sformatf("axi%0d: scrub write-back of pool line %h carries %h.., the line holds %h..", c, pl,
                            data[63:0], mem[c].peek(addr)));
    end else if (!mem[c].corr_line.exists(addr[39:6]) || mem[c].bad_line(addr))
      pd_log::err($sformatf("axi%0d: write-back of pool line %h, whose reads are not corrected", c, pl));
    else if (!host_open && !uncertain.exists(k) && data != ref_model.read_line(k))
      pd_log::err($sformatf("axi%0d: scrub write-back of pool line %h differs from the model's line", c, pl));
    else begin
      pd_log::ok();
      n_wb_checked++;
    end
    if (waiting) scrub_ref.wb_wait[pl]--;

    // requests each host has open at the write-back, eight bits a host
    begin
      bit [31:0] o = 0;
      for (int h = 0; h < HOSTS; h++) o[8*h+:8] = host[h].outst.num() > 255 ? 8'hFF : 8'(host[h].outst.num());
      scrub_ref.wb_outst.push_back(o);
    end
    scrub_ref.obs_wb[pl] = scrub_ref.obs_wb.exists(pl) ? scrub_ref.obs_wb[pl] + 1 : 1;
    scrub_ref.n_wb++;
    lines_by_host[4]++;
    return 1;
  endfunction

  function void on_wb_b(int c, pd_axi_ent e, longint cycle);
    bit [31:0] pl = ref_model.pool_line(c, e.addr);
    last_progress = cycle;
    scrub_ref.leave(c);
    scrub_ref.n_wb_b++;
    scrub_ref.wb_b_cycle[pl] = cycle;
    if (e.resp != 2'b00) err_ref.line_event(EK_WRITE_ERR, 4, 2 + c, pl);
  endfunction

  // error-log events of read returns
  function void bg_on_r(int c, pd_axi_ent e);
    bit [31:0] pl = ref_model.pool_line(c, e.addr);
    if (e.scrub) begin
      scrub_ref.n_ret++;
      if (e.resp != 2'b00) begin
        scrub_ref.n_uncorr++;
        scrub_ref.leave(c);
        err_ref.line_event(EK_SCRUB_UNCORR, 4, c, pl);
      end else if (e.user) begin
        scrub_ref.n_corr++;
        scrub_ref.wb_wait[pl] = scrub_ref.wb_wait.exists(pl) ? scrub_ref.wb_wait[pl] + 1 : 1;
        err_ref.line_event(EK_SCRUB_CORR, 4, c, pl);
      end else scrub_ref.leave(c);
    end else if (e.txn != null && e.resp != 2'b00) err_ref.line_event(EK_READ_POISON, e.txn.host, c, pl);
  endfunction

  function void bg_on_host_b(int c, pd_axi_ent e);
    if (e.txn != null && e.resp != 2'b00)
      err_ref.line_event(EK_WRITE_ERR, e.txn.host, 2 + c, ref_model.pool_line(c, e.addr));
  endfunction

  function bit [36:0] own_key(pd_txn t);
    return {2'(t.host), t.key};
  endfunction

  function void own_remove(pd_txn t);
    bit [36:0] k = own_key(t);
    if (!own_sh.exists(k)) return;
    foreach (own_sh[k][i])
      if (own_sh[k][i] == t) begin
        own_sh[k].delete(i);
        break;
      end
    if (own_sh[k].size() == 0) own_sh.delete(k);
  endfunction

  // a request to a shared line: its effect is known only when it reaches AXI
  function void send_shared(pd_txn t);
    bit [36:0] k = own_key(t);
    pd_host hp = host[t.host];
    int last = ref_model.hist_last(t.key);
    if (!t.either) n_sh_live++;
    if (t.op == OP_RD) begin
      t.exp_dc = 1;
      t.cacheable = 1;
      t.ver_send = last;
      rec_keys[t.pool_block][t.key] |= 4'(1 << t.host);
      rec_when[t.pool_block][t.key] = now;

      // poison comes only from the line, because racing reads of one line are not told apart at AXI
      t.exp_poison = mem[t.chan].bad_line(t.axi_addr);
      if (own_sh.exists(k)) foreach (own_sh[k][i]) if (own_sh[k][i].op != OP_RD) t.prior_w.push_back(own_sh[k][i]);
      hp.may_rec[t.key] = 1;
      sh_rd[t.key].push_back(t);
    end else begin
      t.exp_strb = t.op == OP_WR ? '1 : t.mask;
      t.exp_wdata = t.data;
      t.axi_optional = t.exp_strb == 0;
      t.held_at_send = hp.holds(t.key);
      if (!t.axi_optional && mem[t.chan].fail_write.exists(t.axi_addr[39:6])) begin
        mem[t.chan].fail_write.delete(t.axi_addr[39:6]);
        t.inj_bresp = 2'b10;
      end else if (!t.axi_optional && mem[t.chan].wr_err_pm != 0 && mem[t.chan].rng.chance(mem[t.chan].wr_err_pm)) begin
        t.inj_bresp = mem[t.chan].rng.chance(500) ? 2'b11 : 2'b10;
      end
      t.exp_status = t.inj_bresp != 2'b00 ? ST_ACC_ERR : ST_OK;
      if (own_sh.exists(k)) foreach (own_sh[k][i]) if (own_sh[k][i].op == OP_RD) own_sh[k][i].later_w.push_back(t);
      exp_ax[t.key].push_back(t);
    end
    own_sh[k].push_back(t);
  endfunction

  // the second host rule check: no other host may still hold the line when a write reaches memory
  function void check_no_copy(pd_txn t, string when);
    for (int k = 0; k < HOSTS; k++) begin
      if (k == t.host || !host[k].holds(t.key)) continue;
      if (when == "completion" && host[k].cache[t.key] >= t.ver) continue;
      pd_log::err($sformatf("host%0d holds version %0d of line %h at the %s of host %0d's write tag %h (version %0d)", k,
                            host[k].cache[t.key], t.key, when, t.host, t.tag, t.ver));
      return;
    end
    pd_log::ok();
  endfunction

  // a snoop must name a line of a shared block the host maps and may be recorded for
  function bit snoop_target(int h, bit [51:0] addr, output bit [34:0] key);
    int chan;
    bit [39:0] axi;
    bit [10:0] pb;
    key = 0;
    if (ref_model.route(h, addr, chan, axi, pb) != ST_OK && !ref_model.sweep_route(h, addr, chan, axi, pb)) begin
      pd_log::err($sformatf("host%0d: snoop to %h, an address the host does not map", h, addr));
      return 0;
    end
    key = pd_ref::key_of(chan, axi);
    // a block made private again keeps filter lines of its owner, which an eviction still snoops
    if (!(ref_model.is_shared(pb) || ref_model.was_shared.exists(pb) || ref_model.ever_shared[pb]) ||
        !ref_model.rev_hvalid[pb][h]) begin
      pd_log::err($sformatf("host%0d: snoop to %h in pool block %0d, which it does not share", h, addr, pb));
      return 0;
    end
    if (!host[h].may_rec.exists(key) && !(int'(ref_model.rev_owner[pb]) == h && ref_model.omh_ever[pb])) begin
      pd_log::err($sformatf("host%0d: snoop to %h (line %h), which the filter cannot have recorded for it", h, addr, key));
      return 0;
    end
    pd_log::ok();
    return 1;
  endfunction

  function void remove_exp(pd_txn t);
    if (!exp_ax.exists(t.key)) return;
    foreach (exp_ax[t.key][i])
      if (exp_ax[t.key][i] == t) begin
        exp_ax[t.key].delete(i);
        break;
      end
    if (exp_ax[t.key].size() == 0) exp_ax.delete(t.key);
  endfunction

  function pd_txn match_axi(int c, bit [39:0] addr, bit want_read, string what, bit [511:0] wdata = '0,
                            bit [63:0] wstrb = '0);
    bit [34:0] k = pd_ref::key_of(c, addr);
    bit [37:0] pool = ref_model.chan_join(c, addr);
    bit [10:0] blk = pool[37:27];
    pd_txn t = null;
    if (exp_ax.exists(k))
      foreach (exp_ax[k][i]) begin
        pd_txn e = exp_ax[k][i];
        if ((e.op == OP_RD) != want_read || e.axi_seen) continue;

        // a write to a shared line is known by its data, because hosts race for the line
        if (e.shared && (wstrb != e.exp_strb || (wdata & strobe_bits(wstrb)) != (e.exp_wdata & strobe_bits(wstrb))))
          continue;

        // zero-strobe writes of one line differ only in the data lanes, so an exact match is taken first
        if (e.shared && wstrb == 0 && wdata != e.exp_wdata) begin
          if (t == null) t = e;
          continue;
        end
        t = e;
        break;
      end
    if (t == null && want_read && sh_rd.exists(k) && sh_rd[k].size() != 0) t = sh_rd[k].pop_front();
    if (t == null) begin
      pd_log::err($sformatf("axi%0d: %s at %h (pool block %0d, state %0d, owner %0d) matches no accepted access",
                            c, what, addr, blk, ref_model.rev_state[blk], ref_model.rev_owner[blk]));
      if (!want_read) begin
        pd_log::note($sformatf("  strobes %h data %h..", wstrb, wdata[63:0]));
        if (exp_ax.exists(k))
          foreach (exp_ax[k][i])
            pd_log::note($sformatf("  open: host%0d tag %h op %0d strobes %h data %h.. seen %0d", exp_ax[k][i].host,
                                   exp_ax[k][i].tag, exp_ax[k][i].op, exp_ax[k][i].exp_strb,
                                   exp_ax[k][i].exp_wdata[63:0], exp_ax[k][i].axi_seen));
        if (last_w.exists(k))
          foreach (last_w[k][i])
            pd_log::note($sformatf("  done: host%0d tag %h op %0d strobes %h data %h.. at %0d", last_w[k][i].host,
                                   last_w[k][i].tag, last_w[k][i].op, last_w[k][i].exp_strb,
                                   last_w[k][i].exp_wdata[63:0], last_w[k][i].w_cycle));
      end
      return null;
    end
    if (!(ref_model.may_access(t.host, blk) || (ref_model.rev_state[blk] == BLK_RELEASING && ref_model.rev_hvalid[blk][t.host])))
      pd_log::err($sformatf("axi%0d: %s at %h for host %0d outside its owned and shared blocks", c, what, addr, t.host));
    else if (ref_model.san_started.exists(blk) && ref_model.san_started[blk])
      pd_log::err($sformatf("axi%0d: %s at %h for host %0d after the sanitize of pool block %0d started", c, what, addr,
                            t.host, blk));
    else pd_log::ok();
    t.axi_seen = 1;
    return t;
  endfunction

  // a read with no host read of its line open is taken by a scrub run, so a scrub read and a host
  // read of one line may swap names; both have the same data, and counts per line stay exact
  function bit host_read_open(bit [34:0] k);
    if (sh_rd.exists(k) && sh_rd[k].size() != 0) return 1;
    if (exp_ax.exists(k)) foreach (exp_ax[k][i]) if (exp_ax[k][i].op == OP_RD && !exp_ax[k][i].axi_seen) return 1;
    return 0;
  endfunction

  function pd_txn on_ar(int c, bit [7:0] id, bit [39:0] addr, longint cycle);
    pd_txn t;
    last_progress = cycle;
    lines_by_chan[c]++;
    last_ar_scrub = 0;
    if (!host_read_open(pd_ref::key_of(c, addr))) begin
      bit [31:0] pl = ref_model.pool_line(c, addr);
      if (scrub_ref.armed) begin
        string e = scrub_ref.claim(c, pl, cycle);
        if (e != "") pd_log::err($sformatf("axi%0d: %s", c, e));
        else pd_log::ok();
        last_ar_scrub = 1;
      end else last_ar_scrub = scrub_ref.settle(pl);
      if (last_ar_scrub) begin
        lines_by_host[4]++;
        return null;
      end
    end
    t = match_axi(c, addr, 1, "AR");
    if (t == null) return null;
    t.ar_cycle = cycle;
    lines_by_host[t.host]++;
    if (t.shared) return t;
    count_enter(t, 1);
    remove_exp(t);
    return t;
  endfunction

  // a shared write takes effect in memory: order against the host's own earlier writes, new version
  function void shared_write_effect(pd_txn t, longint cycle);
    bit [36:0] k = own_key(t);
    t.w_cycle = cycle;
    last_w[t.key].push_back(t);
    if (last_w[t.key].size() > 4) void'(last_w[t.key].pop_front());
    if (own_sh.exists(k))
      foreach (own_sh[k][i]) begin
        pd_txn e = own_sh[k][i];
        if (e == t) break;
        if (e.op != OP_RD && !e.axi_seen && !e.axi_optional)
          pd_log::err($sformatf("host%0d: write tag %h reached memory before the host's earlier write tag %h to line %h",
                                t.host, t.tag, e.tag, t.key));
      end
    t.ver_pre = ref_model.hist_last(t.key);
    if (t.inj_bresp == 2'b00) ref_model.hist_write(t.key, t.exp_wdata, t.exp_strb, t.host);
    t.ver = ref_model.hist_last(t.key);
    check_no_copy(t, "memory write");
    check_acked(t);
  endfunction

  // only the writer's own eviction snoop may still be open when its write reaches memory
  function void check_acked(pd_txn t);
    for (int k = 0; k < HOSTS; k++) begin
      bit [5:0] id;
      if (k == t.host || !host[k].up || host[k].failed) continue;
      if (host[k].snp_pending.first(id))
        do
          if (host[k].snp_pending[id] == t.key) begin
            pd_log::err($sformatf("host%0d: write tag %h of host %0d reached memory before snoop ID %0d for line %h was answered",
                                  k, t.tag, t.host, id, t.key));
            return;
          end
        while (host[k].snp_pending.next(id));
    end
    pd_log::ok();
  endfunction

  function pd_txn on_w(int c, bit [7:0] id, bit [39:0] addr, bit [511:0] data, bit [63:0] strb, longint cycle);
    pd_txn t;
    last_progress = cycle;
    lines_by_chan[c]++;
    last_w_wb = 0;
    last_w_san = san_w(c, addr, data, strb);
    if (last_w_san) return null;
    last_w_wb = wb_w(c, addr, data, strb);
    if (last_w_wb) return null;
    t = match_axi(c, addr, 0, "write", data, strb);
    if (t == null) return null;
    count_enter(t, 1);
    t.axi_cycle = cycle;
    if (t.shared) shared_write_effect(t, cycle);
    lines_by_host[t.host]++;
    if (strb != t.exp_strb || (data & strobe_bits(strb)) != (t.exp_wdata & strobe_bits(strb)))
      pd_log::err($sformatf("axi%0d: write to %h from host %0d tag %h has wrong data or strobes (strb %h, expected %h)",
                            c, addr, t.host, t.tag, strb, t.exp_strb));
    else pd_log::ok();
    remove_exp(t);
    return t;
  endfunction

  function void on_r(int c, pd_txn t, longint cycle);
    last_progress = cycle;
    if (t != null) begin
      t.r_cycle = cycle;
      t.resp_seen = 1;
      if (t.shared) begin
        if (sh_r_avail.exists(t.key)) sh_r_avail[t.key]++;
        else sh_r_avail[t.key] = 1;
      end
    end
  endfunction

  function void on_b(int c, pd_txn t, longint cycle);
    last_progress = cycle;
    if (t != null) begin
      t.resp_seen = 1;
      t.b_cycle = cycle;
      b_leave.push_back(t);
    end
  endfunction

  // a dropped request leaves the count while its port is down, when nothing is checked
  function void on_drop(pd_txn t);
    count_leave(t);
    if (t.shared) own_remove(t);
  endfunction

  bit rec_dev_lat;
  int dev_lat[$];

  function void on_ndc(pd_host hp, bit [15:0] tag, bit [1:0] status, longint cycle);
    pd_txn t;
    last_progress = cycle;
    if (!hp.outst.exists(int'(tag))) begin
      pd_log::err($sformatf("host%0d: no-data completion with tag %h that is not outstanding", hp.h, tag));
      return;
    end
    t = hp.outst[int'(tag)];
    hp.outst.delete(int'(tag));
    hp.n_done++;
    if (t.op == OP_RD || !t.axi_seen) count_leave(t);
    if (t.either) n_either_done++;
    if (t.either && status == ST_ACC_ERR && (!t.axi_seen || (t.shared && t.op == OP_RD))) begin
      refuse(t);
      pd_log::ok();
      return;
    end
    if (t.exp_dc) begin
      pd_log::err($sformatf("host%0d: tag %h read of %h ended in a no-data completion (status %0d), expected data",
                            hp.h, tag, t.addr, status));
      return;
    end
    if (status != t.exp_status) begin
      pd_log::err($sformatf("host%0d: tag %h op %0d addr %h status %0d, expected %0d", hp.h, tag, t.op, t.addr,
                            status, t.exp_status));
      return;
    end
    if (t.axi_exp && (t.exp_status == ST_OK || t.inj_bresp != 2'b00) && !t.axi_optional && !t.resp_seen) begin
      pd_log::err($sformatf("host%0d: tag %h write completed before its AXI write response", hp.h, tag));
      return;
    end
    if (t.inj_bresp != 2'b00) n_werr_done++;
    if (t.axi_exp && !t.axi_seen) remove_exp(t);
    t.done_cycle = cycle;
    if (t.shared) shared_write_done(hp, t, status);
    pd_log::ok();
  endfunction

  // a request cut off by a commit in flight ended in an access error and never reached AXI
  function void refuse(pd_txn t);
    pd_host hp = host[t.host];
    t.refused = 1;
    t.done_cycle = now;
    n_either_refused++;
    remove_exp(t);
    if (!t.shared) return;
    own_remove(t);
    if (t.op != OP_RD) begin
      hp.cache.delete(t.key);
      return;
    end

    // a shared read is matched at AXI by line only, so one open read of the line is taken back
    if (sh_rd.exists(t.key)) begin
      foreach (sh_rd[t.key][i])
        if (sh_rd[t.key][i] == t) begin
          sh_rd[t.key].delete(i);
          return;
        end
      if (sh_rd[t.key].size() != 0) void'(sh_rd[t.key].pop_front());
    end
  endfunction

  // fourth invariant at the completion, then the host keeps the line only by the host rule
  function void shared_write_done(pd_host hp, pd_txn t, bit [1:0] status);
    own_remove(t);
    if (t.ver >= 0) begin
      check_no_copy(t, "completion");
      n_sh_wr_checked++;
    end
    if (status == ST_OK && t.held_at_send && !t.snooped && hp.cache.exists(t.key)) begin
      int v = t.ver > hp.cache[t.key] ? t.ver : hp.cache[t.key];
      int last = ref_model.hist_last(t.key);

      // the host's own later writes that already reached memory are in its copy
      while (v < last && ref_model.hist_host[t.key][v+1] == hp.h) v++;
      if (!hp.failed && v != last)
        pd_log::err($sformatf("host%0d: keeps version %0d of line %h after its write tag %h, but version %0d is current",
                              hp.h, v, t.key, t.tag, last));
      hp.cache[t.key] = last;
    end else hp.cache.delete(t.key);
  endfunction

  // a shared read returns a version between the one current at its send and the one current now,
  // after the host's earlier writes and before its later ones
  function void shared_read_done(pd_host hp, pd_txn t, bit [511:0] data, bit poison);
    int lo = t.ver_send;
    int hi = ref_model.hist_last(t.key);
    int v = -1;
    own_remove(t);
    n_sh_rd_checked++;
    foreach (t.prior_w[i]) begin
      if (t.prior_w[i].refused) continue;
      if (t.prior_w[i].ver < 0 && !t.prior_w[i].axi_optional)
        pd_log::err($sformatf("host%0d: read tag %h of line %h returned before the host's earlier write tag %h reached memory",
                              hp.h, t.tag, t.key, t.prior_w[i].tag));
      if (t.prior_w[i].ver > lo) lo = t.prior_w[i].ver;
    end
    foreach (t.later_w[i]) if (t.later_w[i].ver_pre >= 0 && t.later_w[i].ver_pre < hi) hi = t.later_w[i].ver_pre;
    if (poison) v = hi;
    else
      for (int i = hi; i >= lo; i--)
        if (ref_model.hist[t.key][i] == data) begin
          v = i;
          break;
        end
    if (v < 0) begin
      pd_log::err($sformatf("host%0d: tag %h addr %h read of a shared line returned %h.., no version from %0d to %0d matches",
                            hp.h, t.tag, t.addr, data[63:0], lo, hi));
      return;
    end
    t.ver = v;
    if (t.snooped || t.later_w.size() != 0) return;
    n_installs++;
    if (!hp.failed && !poison && v != ref_model.hist_last(t.key))
      pd_log::err($sformatf("host%0d: read tag %h of line %h keeps version %0d, but version %0d was written and the host was not snooped",
                            hp.h, t.tag, t.key, v, ref_model.hist_last(t.key)));
    hp.install(t.key, ref_model.hist_last(t.key));
  endfunction

  function void on_dc(pd_host hp, bit [15:0] tag, bit [511:0] data, bit poison, bit [1:0] load, longint cycle);
    pd_txn t;
    last_progress = cycle;
    if (!hp.outst.exists(int'(tag))) begin
      pd_log::err($sformatf("host%0d: data completion with tag %h that is not outstanding", hp.h, tag));
      return;
    end
    t = hp.outst[int'(tag)];
    hp.outst.delete(int'(tag));
    hp.n_done++;
    load_seen[hp.h][load]++;
    check_load_value(hp.h, load);
    count_leave(t);
    if (check_load_idle && load != 0)
      pd_log::err($sformatf("host%0d: load indicator %0d on an idle device", hp.h, load));
    if (!t.exp_dc) begin
      pd_log::err($sformatf("host%0d: tag %h op %0d addr %h got a data completion, expected status %0d", hp.h, tag,
                            t.op, t.addr, t.exp_status));
      return;
    end
    if (t.shared) begin
      if (!sh_r_avail.exists(t.key) || sh_r_avail[t.key] == 0) begin
        pd_log::err($sformatf("host%0d: tag %h data completion of shared line %h before an AXI read of it returned", hp.h,
                              tag, t.key));
        return;
      end
      sh_r_avail[t.key]--;
    end else if (!t.resp_seen) begin
      pd_log::err($sformatf("host%0d: tag %h data completion before its AXI read returned", hp.h, tag));
      return;
    end
    if (poison != t.exp_poison) begin
      pd_log::err($sformatf("host%0d: tag %h addr %h poison %0d, expected %0d", hp.h, tag, t.addr, poison,
                            t.exp_poison));
      return;
    end
    if (t.stale_writer >= 0 && !poison && data == t.stale_data &&
        !(ref_model.rev_state[t.pool_block] == BLK_OWNED && int'(ref_model.rev_owner[t.pool_block]) == t.stale_writer))
      pd_log::err($sformatf("host%0d: tag %h addr %h returned data written by host %0d before the block was reassigned",
                            hp.h, tag, t.addr, t.stale_writer));
    t.done_cycle = cycle;
    if (t.shared) shared_read_done(hp, t, data, poison);
    else if (!poison && data != t.exp_data && !uncertain.exists(t.key)) begin
      pd_log::err($sformatf("host%0d: tag %h addr %h read data mismatch (got %h.., expected %h..)", hp.h, tag, t.addr,
                            data[63:0], t.exp_data[63:0]));
      return;
    end else if (t.cacheable && !poison) hp.install(t.key, 0);
    if (poison) n_poison_done++;
    if (hp.keep_lat) hp.lat.push_back(int'(cycle - t.send_cycle));
    if (rec_dev_lat) dev_lat.push_back(int'((cycle - t.send_cycle) - (t.r_cycle - t.ar_cycle)));
    pd_log::ok();
  endfunction
endclass
