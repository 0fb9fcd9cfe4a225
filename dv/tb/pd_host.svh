// traffic source of one host
class pd_gen;
  pd_rand rng;
  pd_ref ref_model;
  int h;

  bit enable;
  int rate_pm = 1000;
  int period;
  longint next_time;
  int remaining = -1;
  int rd_pm = 667;
  int pwr_pm = 250;
  int err_pm;
  int rsvd_pm;
  int set_pm;
  bit [51:0] lines[$];
  bit [51:0] err_lines[$];
  int region_dec[$];
  bit [37:0] region_lo[$];
  longint unsigned region_lines[$];
  bit region_shared[$];
  int shr_pm = -1;
  bit [51:0] hot_lines[$];
  int hot_pm;
  bit no_zero_mask;
  int rd_avoid_chan = -1;

  function new(int host_index, pd_ref model, bit [63:0] seed);
    h = host_index;
    ref_model = model;
    rng = new(seed);
  endfunction

  function void clear();
    set_pm = 0;
    lines.delete();
    err_lines.delete();
    region_dec.delete();
    region_lo.delete();
    region_lines.delete();
    region_shared.delete();
    hot_lines.delete();
    hot_pm = 0;
    shr_pm = -1;
  endfunction

  function void add_region(int d, bit [37:0] dpa_lo, longint unsigned n_lines, bit shared = 0);
    region_dec.push_back(d);
    region_lo.push_back(dpa_lo);
    region_lines.push_back(n_lines);
    region_shared.push_back(shared);
  endfunction

  // a region of the kind asked for, or any when the host has none of it
  function int pick_region();
    int of_kind[$];
    bit want;
    if (shr_pm < 0) return int'(rng.below(region_dec.size()));
    want = rng.chance(shr_pm);
    foreach (region_shared[i]) if (region_shared[i] == want) of_kind.push_back(i);
    if (of_kind.size() == 0) return int'(rng.below(region_dec.size()));
    return of_kind[rng.below(of_kind.size())];
  endfunction

  function bit [51:0] pick_addr();
    if (err_lines.size() != 0 && rng.chance(err_pm)) return err_lines[rng.below(err_lines.size())];
    if (hot_lines.size() != 0 && rng.chance(hot_pm)) return hot_lines[rng.below(hot_lines.size())];
    if (lines.size() != 0 && (region_dec.size() == 0 || rng.chance(set_pm)))
      return lines[rng.below(lines.size())];
    if (region_dec.size() != 0) begin
      int r = pick_region();
      bit [37:0] dpa = region_lo[r] + 38'({rng.next() % region_lines[r], 6'h0});
      return ref_model.hpa_of(h, region_dec[r], dpa);
    end
    return 0;
  endfunction

  function pd_txn next(longint now);
    pd_txn t;
    if (!enable || remaining == 0) return null;
    if (period > 0) begin
      if (now < next_time) return null;
      next_time = now + period;
    end else if (rate_pm < 1000 && !rng.chance(rate_pm)) return null;
    if (remaining > 0) remaining--;
    t = new();
    t.host = h;
    t.addr = pick_addr() | 52'(rng.below(64));
    if (rng.chance(rsvd_pm)) t.op = OP_RSVD;
    else if (rng.chance(rd_pm)) t.op = OP_RD;
    else t.op = rng.chance(pwr_pm) ? OP_PWR : OP_WR;

    // reads kept off one channel, so its read-return buffer serves other hosts only
    if (t.op == OP_RD && rd_avoid_chan >= 0)
      for (int i = 0; i < 64; i++) begin
        int c;
        bit [39:0] a;
        bit [10:0] pb;
        if (ref_model.route(h, t.addr, c, a, pb) != ST_OK || c != rd_avoid_chan) break;
        t.addr = pick_addr() | 52'(rng.below(64));
      end
    t.data = rng.line();
    case (rng.below(8))
      0: t.mask = 64'h0;
      1: t.mask = '1;
      default: t.mask = rng.next();
    endcase
    if (no_zero_mask && t.mask == 0) t.mask = 64'h1;
    return t;
  endfunction
endclass

// one host port: driver, credit handling and monitor
class pd_host;
  virtual pd_top_if vif;
  pd_env env;
  pd_rand rng;
  int h;
  pd_gen gen;

  bit up;
  bit in_reset;
  bit reset_req;
  bit release_req;
  longint up_cycle;
  longint down_cycle;
  longint rst_assert_cycle;

  // credits the block gave us
  int req_cdt;
  int wd_cdt;
  int srsp_cdt;

  // credits we give the block
  int buf_ndc = 64;
  int buf_dc = 64;
  int buf_snp = 16;
  int owe_ndc;
  int owe_dc;
  int owe_snp;
  int blk_ndc;
  int blk_dc;
  int blk_snp;
  int extra_dc;
  bit hold_ndc;
  bit hold_dc;
  bit hold_snp;
  int dc_period;
  longint dc_next;

  // credits a test hands out one a cycle while the kind is held, and the cycle of the last
  int give_ndc;
  int give_dc;
  int give_snp;
  longint give_cycle;
  int delay_min;
  int delay_max;
  longint ret_due[$];
  int ret_kind[$];
  longint last_due;

  // requests
  pd_txn q[$];
  pd_txn pending;
  pd_txn outst[int];
  pd_txn dropped[$];
  int tag_next;

  // snoop responses waiting for their time and a credit
  bit [5:0] srsp_q[$];
  longint srsp_due[$];
  bit srsp_force;
  int snp_delay_min;
  int snp_delay_max = 20;
  bit silent;
  bit failed;
  bit [34:0] snp_pending[bit [5:0]];
  bit [5:0] silent_ids[$];

  // cache of lines read from shared blocks: version of the line held
  int cache[bit [34:0]];
  bit cache_blocks[bit [10:0]];
  bit may_rec[bit [34:0]];
  int cache_max = 256;
  int drop_pm = 50;

  // snoops seen and answered
  longint n_snp;
  longint n_ack;
  bit [34:0] snp_key_log[$];
  longint snp_cycle_log[$];
  bit [5:0] snp_id_log[$];
  bit [34:0] ack_key_log[$];
  longint ack_cycle_log[$];

  // statistics
  longint n_sent;
  longint n_done;
  longint n_dropped;
  longint first_cdt_cycle;
  longint first_req_cdt_cycle;
  longint first_wd_cdt_cycle;
  longint first_send_cycle;
  bit [1:0] first_send_op;
  int lat[$];
  bit keep_lat;

  function new(virtual pd_top_if top_if, pd_env environment, int host_index, bit [63:0] seed, pd_gen generator);
    vif = top_if;
    env = environment;
    h = host_index;
    gen = generator;
    rng = new(seed);
    tag_next = int'(rng.below(65536));
  endfunction

  function void drive_idle();
    vif.host_req_vld[h] = 0;
    vif.host_req_op[h*2+:2] = 0;
    vif.host_req_tag[h*16+:16] = 0;
    vif.host_req_addr[h*52+:52] = 0;
    vif.host_req_mask[h*64+:64] = 0;
    vif.host_snp_rsp_vld[h] = 0;
    vif.host_snp_rsp_id[h*6+:6] = 0;
    vif.host_cdt_ndc[h*2+:2] = 0;
    vif.host_cdt_dc[h*2+:2] = 0;
    vif.host_cdt_snp[h*2+:2] = 0;
  endfunction

  function int outstanding();
    return outst.num() + (pending != null ? 1 : 0) + q.size();
  endfunction

  // the port went down: nothing in flight will complete
  function void port_down(longint now);
    int t;
    if (outst.first(t))
      do begin
        env.on_drop(outst[t]);
        dropped.push_back(outst[t]);
        n_dropped++;
      end while (outst.next(t));
    outst.delete();
    up = 0;
    down_cycle = now;
    req_cdt = 0;
    wd_cdt = 0;
    srsp_cdt = 0;
    owe_ndc = 0;
    owe_dc = 0;
    owe_snp = 0;
    blk_ndc = 0;
    blk_dc = 0;
    blk_snp = 0;
    ret_due.delete();
    ret_kind.delete();
    srsp_q.delete();
    srsp_due.delete();
    snp_pending.delete();
    silent_ids.delete();
    cache.delete();
    failed = 0;
  endfunction

  function void port_up(longint now);
    int late = 0;

    // a shared read is not tied to one AXI read, and a request cut off by a commit may have been
    // refused at the map, so neither is counted here
    foreach (dropped[i])
      if (dropped[i].axi_exp && !dropped[i].resp_seen && !(dropped[i].shared && dropped[i].op == OP_RD) &&
          !(dropped[i].either && !dropped[i].axi_seen))
        late++;
    if (late != 0)
      pd_log::err($sformatf("host%0d: port left reset with %0d accepted requests still at memory", h, late));
    else if (dropped.size() != 0) pd_log::ok();

    // The port comes up only after its last request has retired, so a request cut off by a commit
    // that has not reached AXI by now was refused at the map.
    foreach (dropped[i])
      if (dropped[i].either && !dropped[i].axi_seen && !dropped[i].refused) begin
        dropped[i].refused = 1;
        env.remove_exp(dropped[i]);
      end
    dropped.delete();
    up = 1;
    up_cycle = now;
    first_cdt_cycle = -1;
    first_req_cdt_cycle = -1;
    first_wd_cdt_cycle = -1;
    first_send_cycle = -1;
    req_cdt = 0;
    wd_cdt = 0;
    srsp_cdt = 0;
    blk_ndc = 0;
    blk_dc = 0;
    blk_snp = 0;
    owe_ndc = buf_ndc;
    owe_dc = buf_dc + extra_dc;
    owe_snp = buf_snp;
    last_due = 0;
  endfunction

  function void schedule_return(int kind, longint now);
    longint due = now + 1 + (delay_max > delay_min ? rng.range(delay_min, delay_max) : delay_min);
    if (due < last_due) due = last_due;
    last_due = due;
    ret_due.push_back(due);
    ret_kind.push_back(kind);
  endfunction

  function bit [15:0] alloc_tag();
    while (outst.exists(tag_next & 16'hFFFF)) tag_next++;
    alloc_tag = 16'(tag_next);
    tag_next++;
  endfunction

  // observation half of a cycle
  function void observe(longint now);
    bit rdy = vif.host_ready[h];
    bit ndc_v = vif.host_ndc_vld[h];
    bit dc_v = vif.host_dc_vld[h];
    bit snp_v = vif.host_snp_vld[h];
    int c_req = int'(vif.pd_cdt_req[h*2+:2]);
    int c_wd = int'(vif.pd_cdt_wd[h*2+:2]);
    int c_srsp = int'(vif.pd_cdt_snp_rsp[h*2+:2]);

    // the outputs seen in the cycle host_rst_n falls were launched before it
    if (in_reset) begin
      if (now > rst_assert_cycle) begin
        if (rdy) pd_log::err($sformatf("host%0d: host_ready high while host_rst_n is low", h));
        if (ndc_v || dc_v || snp_v || c_req != 0 || c_wd != 0 || c_srsp != 0)
          pd_log::err($sformatf("host%0d: transfer or credit while host_rst_n is low", h));
      end
      if (!rdy && up) port_down(now);
      return;
    end

    if (!rdy) begin
      if (up) begin
        pd_log::err($sformatf("host%0d: host_ready fell without a reset", h));
        port_down(now);
      end
      if (ndc_v || dc_v || snp_v || c_req != 0 || c_wd != 0 || c_srsp != 0)
        pd_log::err($sformatf("host%0d: transfer or credit while host_ready is low", h));
      return;
    end
    if (!up) port_up(now);

    // completions
    if (ndc_v) begin
      if (blk_ndc <= 0) pd_log::err($sformatf("host%0d: no-data completion without a credit", h));
      else blk_ndc--;
      env.on_ndc(this, vif.host_ndc_tag[h*16+:16], vif.host_ndc_status[h*2+:2], now);
      schedule_return(0, now);
    end
    if (dc_v) begin
      if (blk_dc <= 0) pd_log::err($sformatf("host%0d: data completion without a credit", h));
      else blk_dc--;
      env.on_dc(this, vif.host_dc_tag[h*16+:16], vif.host_dc_data[h*512+:512], vif.host_dc_poison[h],
                vif.host_dc_load[h*2+:2], now);
      schedule_return(1, now);
    end
    if (snp_v) begin
      if (blk_snp <= 0) pd_log::err($sformatf("host%0d: snoop without a credit", h));
      else blk_snp--;
      on_snoop(vif.host_snp_id[h*6+:6], vif.host_snp_addr[h*46+:46], now);
      schedule_return(2, now);
    end

    // block credits, usable from the next cycle
    if (c_req + c_wd + c_srsp != 0 && first_cdt_cycle < 0) first_cdt_cycle = now;
    if (c_req != 0 && first_req_cdt_cycle < 0) first_req_cdt_cycle = now;
    if (c_wd != 0 && first_wd_cdt_cycle < 0) first_wd_cdt_cycle = now;
    req_cdt += c_req;
    wd_cdt += c_wd;
    srsp_cdt += c_srsp;
    if (req_cdt > REQ_CDT_TOTAL || wd_cdt > WD_CDT_TOTAL || srsp_cdt > SRSP_CDT_TOTAL)
      pd_log::err($sformatf("host%0d: block returned more credits than it owns (%0d %0d %0d)", h,
                            req_cdt, wd_cdt, srsp_cdt));
  endfunction

  function void respond(bit [5:0] id, longint due);
    srsp_q.push_back(id);
    srsp_due.push_back(due);
  endfunction

  // a snoop drops the copy at once and marks every own request of the line in flight; one the
  // scoreboard cannot explain is still answered, so the block is not held up by the error
  function void on_snoop(bit [5:0] id, bit [45:0] line, longint now);
    bit [34:0] key;
    bit reading = 0;
    bit known;
    int t;
    n_snp++;
    known = env.snoop_target(h, {line, 6'h0}, key);
    snp_key_log.push_back(key);
    snp_cycle_log.push_back(now);
    snp_id_log.push_back(id);

    // a silent host is failed, and the block may give a timed-out ID to a new snoop
    if (snp_pending.exists(id) && !failed)
      pd_log::err($sformatf("host%0d: snoop ID %0d sent again before the host answered it", h, id));
    snp_pending[id] = key;
    if (known) begin
      cache.delete(key);
      if (outst.first(t))
        do
          if (outst[t].shared && outst[t].key == key) begin
            outst[t].snooped = 1;
            if (outst[t].op == OP_RD) reading = 1;
          end
        while (outst.next(t));
      if (!reading) may_rec.delete(key);
    end
    if (silent) begin
      failed = 1;
      silent_ids.push_back(id);
    end else respond(id, now + 1 + (snp_delay_max > snp_delay_min ? rng.range(snp_delay_min, snp_delay_max) : snp_delay_min));
  endfunction

  // a clean copy may be dropped at any time; its record in the filter stays
  function void install(bit [34:0] key, int ver);
    bit [34:0] k;
    if (cache.num() >= cache_max || rng.chance(drop_pm)) begin
      int skip = int'(rng.below(cache.num()));
      if (cache.first(k)) begin
        while (skip-- > 0) void'(cache.next(k));
        cache.delete(k);
      end
    end
    cache[key] = ver;
  endfunction

  function bit holds(bit [34:0] key);
    return cache.exists(key) && !failed;
  endfunction

  // drive half of a cycle; credits seen this cycle are not used until the next
  function void drive(longint now);
    int c_req = int'(vif.pd_cdt_req[h*2+:2]);
    int c_wd = int'(vif.pd_cdt_wd[h*2+:2]);
    int c_srsp = int'(vif.pd_cdt_snp_rsp[h*2+:2]);
    int g;
    pd_txn t;

    drive_idle();
    if (in_reset || !up) return;

    // credit returns
    while (ret_due.size() != 0 && ret_due[0] <= now) begin
      case (ret_kind[0])
        0: owe_ndc++;
        1: owe_dc++;
        default: owe_snp++;
      endcase
      void'(ret_due.pop_front());
      void'(ret_kind.pop_front());
    end
    if (!hold_ndc && owe_ndc > 0) begin
      g = owe_ndc > 3 ? 3 : owe_ndc;
      owe_ndc -= g;
      blk_ndc += g;
      vif.host_cdt_ndc[h*2+:2] = 2'(g);
    end
    if (!hold_dc && owe_dc > 0 && (dc_period == 0 || now >= dc_next)) begin
      g = owe_dc > 3 ? 3 : owe_dc;
      if (dc_period != 0) begin
        g = 1;
        dc_next = now + dc_period;
      end
      owe_dc -= g;
      blk_dc += g;
      vif.host_cdt_dc[h*2+:2] = 2'(g);
    end
    if (!hold_snp && owe_snp > 0) begin
      g = owe_snp > 3 ? 3 : owe_snp;
      owe_snp -= g;
      blk_snp += g;
      vif.host_cdt_snp[h*2+:2] = 2'(g);
    end
    if (hold_ndc && give_ndc > 0) begin
      give_ndc--;
      blk_ndc++;
      give_cycle = now;
      vif.host_cdt_ndc[h*2+:2] = 2'd1;
    end
    if (hold_dc && give_dc > 0) begin
      give_dc--;
      blk_dc++;
      give_cycle = now;
      vif.host_cdt_dc[h*2+:2] = 2'd1;
    end
    if (hold_snp && give_snp > 0) begin
      give_snp--;
      blk_snp++;
      give_cycle = now;
      vif.host_cdt_snp[h*2+:2] = 2'd1;
    end

    // snoop responses
    if (srsp_cdt - c_srsp > 0 || srsp_force)
      foreach (srsp_q[i])
        if (srsp_due[i] <= now) begin
          bit [5:0] id = srsp_q[i];
          vif.host_snp_rsp_vld[h] = 1;
          vif.host_snp_rsp_id[h*6+:6] = id;
          if (srsp_cdt - c_srsp > 0) srsp_cdt--;
          srsp_q.delete(i);
          srsp_due.delete(i);
          if (snp_pending.exists(id)) begin
            ack_key_log.push_back(snp_pending[id]);
            ack_cycle_log.push_back(now);
            snp_pending.delete(id);
            n_ack++;
          end
          break;
        end

    // next request
    if (pending == null) begin
      if (q.size() != 0) pending = q.pop_front();
      else if (gen != null) pending = gen.next(now);
    end
    if (pending == null) return;
    t = pending;
    // a request meant to go without a credit waits for a cycle in which none
    // arrives, because the block counts a returned credit in its own cycle
    if (t.no_hdr_cdt) begin
      if (req_cdt != 0) return;
    end else if (req_cdt - c_req <= 0) return;
    if (t.op == OP_WR || t.op == OP_PWR) begin
      if (t.no_wd_cdt) begin
        if (wd_cdt != 0) return;
      end else if (wd_cdt - c_wd <= 0) return;
    end
    pending = null;
    t.host = h;
    t.tag = alloc_tag();
    vif.host_req_vld[h] = 1;
    vif.host_req_op[h*2+:2] = t.op;
    vif.host_req_tag[h*16+:16] = t.tag;
    vif.host_req_addr[h*52+:52] = t.addr;
    vif.host_req_data[h*512+:512] = t.data;
    vif.host_req_mask[h*64+:64] = t.mask;
    if (!t.no_hdr_cdt) req_cdt--;
    if ((t.op == OP_WR || t.op == OP_PWR) && !t.no_wd_cdt && !t.no_hdr_cdt) wd_cdt--;
    n_sent++;
    if (first_send_cycle < 0) begin
      first_send_cycle = now;
      first_send_op = t.op;
    end
    env.on_send(t, now);
    if (!t.no_hdr_cdt) outst[int'(t.tag)] = t;
  endfunction
endclass
