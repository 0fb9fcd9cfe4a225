typedef class pd_env;

class pd_axi_ent;
  longint due;
  bit [7:0] id;
  bit [39:0] addr;
  bit [511:0] data;
  bit [63:0] strb;
  bit [1:0] resp;
  bit user;
  bit san;
  bit scrub;
  bit wb;
  bit inj;
  longint cycle;
  pd_txn txn;
  longint early = -1;
  longint last = -1;
endclass

// kinds of stray beats: an R beat with an ID not outstanding, an R beat with rlast low on an open
// read, a B beat with an ID not outstanding, and an R beat with both faults
localparam int STRAY_R_UNKNOWN = 0;
localparam int STRAY_R_EARLY = 1;
localparam int STRAY_B_UNKNOWN = 2;
localparam int STRAY_R_BOTH = 3;

// one stray beat as sent, with the open read an early beat named
class pd_axi_stray;
  int kind;
  int info;
  bit [7:0] id;
  longint cycle;
  pd_axi_ent ent;
endclass

// AXI4 subordinate, one per channel
class pd_axi_mem;
  virtual pd_top_if vif;
  pd_env env;
  pd_rand rng;
  int c;

  // knobs
  int ar_stall_pm;
  int aw_stall_pm;
  int w_stall_pm;
  int r_gap_pm;
  int b_gap_pm;
  int latency = 120;
  int jitter;
  int poison_pm;
  int corr_pm;
  int rd_poison_pm;
  int wr_err_pm;
  bit hold_ar;
  bit hold_aw;
  bit hold_w;
  bit [63:0] poison_salt = 64'h51DE;
  bit corrupt_r_next;
  bit corrupt_w_next;
  bit corrupt_b_next;
  bit one_read_per_line;

  // Stray beats are sent only when a test sets stray_pm or queues kinds in stray_q. The gap spaces
  // them over both channels, and stray_left counts them down when it is not negative.
  int stray_pm;
  bit [3:0] stray_kinds = 4'hF;
  int stray_gap = 64;
  int stray_left = -1;
  int stray_q[$];
  static longint stray_last = -1000;
  pd_rand stray_rng;
  pd_axi_stray strays[$];
  longint n_stray[4];

  // contents survive rst_n
  bit [511:0] mem[bit [33:0]];
  bit fail_write[bit [33:0]];
  bit poison_line[bit [33:0]];
  bit corr_line[bit [33:0]];
  int fail_san;

  // scrub write-backs as written, oldest first
  pd_axi_ent wb_rec[$];

  // transaction state, with zero writes of sanitize counted apart so that a drain of host
  // traffic need not wait for them
  int rd_out;
  int wr_out;
  int san_out;
  pd_axi_ent aw_q[$];
  pd_axi_ent w_q[$];
  pd_axi_ent r_q[$];
  pd_axi_ent b_q[$];
  longint id_due_r[bit [7:0]];
  longint id_due_b[bit [7:0]];
  int line_rd[bit [33:0]];
  int line_wr[bit [33:0]];
  bit [7:0] line_wr_id[bit [33:0]];
  bit prefer_w;

  // IDs outstanding as the block sees them, and the last ones freed
  bit rid_open[bit [7:0]];
  bit wid_open[bit [7:0]];
  bit [7:0] rid_freed[$];
  bit [7:0] wid_freed[$];

  // handshake stability
  bit ar_wait;
  bit [47:0] ar_prev;
  bit aw_wait;
  bit [47:0] aw_prev;
  bit w_wait;
  bit [575:0] w_prev;

  // counters
  longint n_ar;
  longint n_w;
  longint n_r;
  longint n_b;
  longint n_poison;
  longint n_corr;
  longint n_bresp_err;

  function new(virtual pd_top_if top_if, pd_env environment, int channel, bit [63:0] seed);
    vif = top_if;
    env = environment;
    c = channel;
    rng = new(seed);
    stray_rng = new(seed ^ 64'h5757_A7E5);
  endfunction

  function bit [511:0] peek(bit [39:0] addr);
    if (mem.exists(addr[39:6])) return mem[addr[39:6]];
    if (env.ref_model.is_zero({c[0], addr[39:6]})) return '0;
    return line_hash({c[0], addr[39:6]});
  endfunction

  function bit bad_line(bit [39:0] addr);
    bit [63:0] h;
    if (poison_line.exists(addr[39:6])) return 1;
    if (poison_pm == 0) return 0;
    h = mix64({29'h0, c[0], addr[39:6]} ^ poison_salt);
    return h[31:0] % 1000 < poison_pm;
  endfunction

  function void reset();
    aw_q.delete();
    w_q.delete();
    r_q.delete();
    b_q.delete();
    id_due_r.delete();
    id_due_b.delete();
    line_rd.delete();
    line_wr.delete();
    line_wr_id.delete();
    rid_open.delete();
    wid_open.delete();
    rid_freed.delete();
    wid_freed.delete();
    rd_out = 0;
    wr_out = 0;
    san_out = 0;
    ar_wait = 0;
    aw_wait = 0;
    w_wait = 0;
    drive_idle();
  endfunction

  function void drive_idle();
    vif.axi_arready[c] = 0;
    vif.axi_awready[c] = 0;
    vif.axi_wready[c] = 0;
    vif.axi_rvalid[c] = 0;
    vif.axi_bvalid[c] = 0;
    vif.axi_rid[c*8+:8] = 0;
    vif.axi_rdata[c*512+:512] = 0;
    vif.axi_rresp[c*2+:2] = 0;
    vif.axi_rlast[c] = 0;
    vif.axi_ruser[c] = 0;
    vif.axi_bid[c*8+:8] = 0;
    vif.axi_bresp[c*2+:2] = 0;
  endfunction

  function bit idle();
    if (env.ref_model.pass_bits.num() != 0) return rd_out == 0 && wr_out == san_out;
    return rd_out == 0 && wr_out == 0 && w_q.size() == 0 && aw_q.size() == 0;
  endfunction

  function void check_quiet_in_reset();
    if (vif.axi_arvalid[c] || vif.axi_awvalid[c] || vif.axi_wvalid[c])
      pd_log::err($sformatf("axi%0d: valid raised during rst_n", c));
    if (vif.axi_rready[c] !== 1'b0 || vif.axi_bready[c] !== 1'b0)
      pd_log::err($sformatf("axi%0d: rready or bready high during rst_n", c));
  endfunction

  // one negedge: handshakes decided here complete at the next posedge
  // live: the third rising edge after rst_n rose has passed, so responses are taken
  function void step(longint now, bit live);
    bit arv, awv, wv, ar_ok, aw_ok, w_ok;
    bit [7:0] arid, awid;
    bit [39:0] araddr, awaddr;

    arv = vif.axi_arvalid[c];
    awv = vif.axi_awvalid[c];
    wv = vif.axi_wvalid[c];
    arid = vif.axi_arid[c*8+:8];
    araddr = vif.axi_araddr[c*40+:40];
    awid = vif.axi_awid[c*8+:8];
    awaddr = vif.axi_awaddr[c*40+:40];

    if (live && (vif.axi_rready[c] !== 1'b1 || vif.axi_bready[c] !== 1'b1))
      pd_log::err($sformatf("axi%0d: rready or bready not held high", c));
    if (!live && (vif.axi_rready[c] !== 1'b0 || vif.axi_bready[c] !== 1'b0))
      pd_log::err($sformatf("axi%0d: rready or bready high before the third edge after rst_n rose", c));

    // a valid stays up with stable payload until accepted
    if (ar_wait && (!arv || {arid, araddr} != ar_prev))
      pd_log::err($sformatf("axi%0d: AR dropped or changed before arready", c));
    if (aw_wait && (!awv || {awid, awaddr} != aw_prev))
      pd_log::err($sformatf("axi%0d: AW dropped or changed before awready", c));
    if (w_wait && (!wv || {vif.axi_wstrb[c*64+:64], vif.axi_wdata[c*512+:512]} != w_prev))
      pd_log::err($sformatf("axi%0d: W dropped or changed before wready", c));

    // readiness, one line (read or write beat) per cycle
    ar_ok = !hold_ar && rd_out < 256 && !rng.chance(ar_stall_pm);
    aw_ok = !hold_aw && wr_out < 256 && !rng.chance(aw_stall_pm);
    w_ok = !hold_w && w_q.size() < 256 && !rng.chance(w_stall_pm);
    if (arv && ar_ok && wv && w_ok) begin
      if (prefer_w) ar_ok = 0;
      else w_ok = 0;
      prefer_w = !prefer_w;
    end
    vif.axi_arready[c] = ar_ok;
    vif.axi_awready[c] = aw_ok;
    vif.axi_wready[c] = w_ok;

    ar_wait = arv && !ar_ok;
    ar_prev = {arid, araddr};
    aw_wait = awv && !aw_ok;
    aw_prev = {awid, awaddr};
    w_wait = wv && !w_ok;
    w_prev = {vif.axi_wstrb[c*64+:64], vif.axi_wdata[c*512+:512]};

    if (arv && ar_ok) accept_ar(now, arid, araddr);
    if (awv && aw_ok) accept_aw(now, awid, awaddr);
    if (wv && w_ok) accept_w();
    while (aw_q.size() != 0 && w_q.size() != 0) pair_write(now);

    if (live) begin
      int r_kind, b_kind;
      stray_pick(now, r_kind, b_kind);
      if (r_kind < 0 || !stray_r(now, r_kind)) send_r(now);
      if (b_kind < 0 || !stray_b(now)) send_b(now);
    end else begin
      vif.axi_rvalid[c] = 0;
      vif.axi_bvalid[c] = 0;
    end
  endfunction

  function void accept_ar(longint now, bit [7:0] id, bit [39:0] addr);
    pd_axi_ent e = new();
    longint due;
    if (vif.axi_arlen[c*8+:8] != 0 || vif.axi_arsize[c*3+:3] != 3'd6 ||
        vif.axi_arburst[c*2+:2] != 2'b01 || vif.axi_arcache[c*4+:4] != 4'b0011 ||
        vif.axi_arprot[c*3+:3] != 0 || addr[5:0] != 0)
      pd_log::err($sformatf("axi%0d: AR attributes wrong at addr %h", c, addr));
    if (line_wr.exists(addr[39:6]) && line_wr[addr[39:6]] > 0)
      pd_log::err($sformatf("axi%0d: AR to line %h while a write to it is in flight", c, addr));
    if (one_read_per_line && line_rd.exists(addr[39:6]) && line_rd[addr[39:6]] > 0)
      pd_log::err($sformatf("axi%0d: second AR to line %h while a read of it is in flight", c, addr));
    if (rid_open.exists(id)) pd_log::err($sformatf("axi%0d: AR with ID %h, whose read is still outstanding", c, id));
    rid_open[id] = 1;
    n_ar++;
    rd_out++;
    if (line_rd.exists(addr[39:6])) line_rd[addr[39:6]]++;
    else line_rd[addr[39:6]] = 1;
    e.id = id;
    e.addr = addr;
    e.data = peek(addr);
    e.resp = 2'b00;
    e.txn = env.on_ar(c, id, addr, now);
    e.scrub = env.last_ar_scrub;
    e.cycle = now;
    if (bad_line(addr)) begin
      e.resp = 2'b10;
      e.data = ~e.data;
      n_poison++;
    end else if (e.txn != null && e.txn.inj_rresp != 2'b00) begin
      e.resp = e.txn.inj_rresp;
      e.data = ~e.data;
      n_poison++;
    end else if (corr_line.exists(addr[39:6])) begin
      e.user = 1;
      n_corr++;
    end else if (rng.chance(corr_pm)) begin
      e.user = 1;
      n_corr++;
    end
    if (corrupt_r_next) begin
      corrupt_r_next = 0;
      e.data[7] ^= 1'b1;
    end
    due = now + latency + (jitter > 0 ? rng.range(0, jitter) : 0);
    if (id_due_r.exists(id) && id_due_r[id] >= due) due = id_due_r[id] + 1;
    id_due_r[id] = due;
    e.due = due;
    r_q.push_back(e);
  endfunction

  function void accept_aw(longint now, bit [7:0] id, bit [39:0] addr);
    pd_axi_ent e = new();
    if (vif.axi_awlen[c*8+:8] != 0 || vif.axi_awsize[c*3+:3] != 3'd6 ||
        vif.axi_awburst[c*2+:2] != 2'b01 || vif.axi_awcache[c*4+:4] != 4'b0011 ||
        vif.axi_awprot[c*3+:3] != 0 || addr[5:0] != 0)
      pd_log::err($sformatf("axi%0d: AW attributes wrong at addr %h", c, addr));
    if (line_rd.exists(addr[39:6]) && line_rd[addr[39:6]] > 0)
      pd_log::err($sformatf("axi%0d: AW to line %h while a read of it is in flight", c, addr));
    if (line_wr.exists(addr[39:6]) && line_wr[addr[39:6]] > 0 && line_wr_id[addr[39:6]] != id)
      pd_log::err($sformatf("axi%0d: two writes to line %h in flight under different IDs", c, addr));
    if (wid_open.exists(id)) pd_log::err($sformatf("axi%0d: AW with ID %h, whose write is still outstanding", c, id));
    wid_open[id] = 1;
    wr_out++;
    if (line_wr.exists(addr[39:6])) line_wr[addr[39:6]]++;
    else line_wr[addr[39:6]] = 1;
    line_wr_id[addr[39:6]] = id;
    e.id = id;
    e.addr = addr;
    aw_q.push_back(e);
  endfunction

  function void accept_w();
    pd_axi_ent e = new();
    if (vif.axi_wlast[c] !== 1'b1) pd_log::err($sformatf("axi%0d: wlast low on a single-beat burst", c));
    e.data = vif.axi_wdata[c*512+:512];
    e.strb = vif.axi_wstrb[c*64+:64];
    w_q.push_back(e);
  endfunction

  function void pair_write(longint now);
    pd_axi_ent a = aw_q.pop_front();
    pd_axi_ent w = w_q.pop_front();
    longint due;
    n_w++;
    if (corrupt_w_next) begin
      corrupt_w_next = 0;
      w.data[100] ^= 1'b1;
      w.strb[12] = 1'b1;
    end
    a.data = w.data;
    a.strb = w.strb;
    a.txn = env.on_w(c, a.id, a.addr, w.data, w.strb, now);
    a.san = env.last_w_san;
    a.wb = env.last_w_wb;
    a.cycle = now;

    // a write answered with an error leaves the line as it was, and a zero write is kept as a bit
    if (a.san) begin
      mem.delete(a.addr[39:6]);
      san_out++;
      if (fail_san > 0) begin
        fail_san--;
        a.inj = 1;
        a.resp = 2'b10;
        n_bresp_err++;
      end
    end else if (a.wb) begin
      wb_rec.push_back(a);
      if (fail_write.exists(a.addr[39:6])) begin
        fail_write.delete(a.addr[39:6]);
        a.resp = 2'b10;
        n_bresp_err++;
      end else mem[a.addr[39:6]] = merge_line(peek(a.addr), w.data, w.strb);
    end else if (a.txn != null && a.txn.inj_bresp != 2'b00) begin
      a.resp = a.txn.inj_bresp;
      n_bresp_err++;
    end else if (corrupt_b_next) begin
      corrupt_b_next = 0;
      a.resp = 2'b10;
    end else begin
      mem[a.addr[39:6]] = merge_line(peek(a.addr), w.data, w.strb);
    end
    due = now + latency + (jitter > 0 ? rng.range(0, jitter) : 0);
    if (id_due_b.exists(a.id) && id_due_b[a.id] >= due) due = id_due_b[a.id] + 1;
    id_due_b[a.id] = due;
    a.due = due;
    b_q.push_back(a);
  endfunction

  // oldest due response, out of order across IDs, in order within one
  function int pick(ref pd_axi_ent q[$], longint now);
    int n = q.size() < 16 ? q.size() : 16;
    for (int i = 0; i < n; i++) if (q[i].due <= now) return i;
    return -1;
  endfunction

  function void send_r(longint now);
    int i = -1;
    if (!rng.chance(r_gap_pm)) i = pick(r_q, now);
    if (i < 0) begin
      vif.axi_rvalid[c] = 0;
      return;
    end
    begin
      pd_axi_ent e = r_q[i];
      r_q.delete(i);
      vif.axi_rvalid[c] = 1;
      vif.axi_rid[c*8+:8] = e.id;
      vif.axi_rdata[c*512+:512] = e.data;
      vif.axi_rresp[c*2+:2] = e.resp;
      vif.axi_rlast[c] = 1;
      vif.axi_ruser[c] = e.user;
      rd_out--;
      line_rd[e.addr[39:6]]--;
      e.last = now;
      id_free(rid_open, rid_freed, e.id);
      n_r++;
      env.on_r(c, e.txn, now);
      env.bg_on_r(c, e);
    end
  endfunction

  function void send_b(longint now);
    int i = -1;
    if (!rng.chance(b_gap_pm)) i = pick(b_q, now);
    if (i < 0) begin
      vif.axi_bvalid[c] = 0;
      return;
    end
    begin
      pd_axi_ent e = b_q[i];
      b_q.delete(i);
      vif.axi_bvalid[c] = 1;
      vif.axi_bid[c*8+:8] = e.id;
      vif.axi_bresp[c*2+:2] = e.resp;
      wr_out--;
      line_wr[e.addr[39:6]]--;
      id_free(wid_open, wid_freed, e.id);
      n_b++;
      if (e.san) begin
        san_out--;
        env.on_san_b(c, e.addr, e.resp, e.inj);
      end else if (e.wb) env.on_wb_b(c, e, now);
      else begin
        env.on_b(c, e.txn, now);
        env.bg_on_host_b(c, e);
      end
    end
  endfunction
  function void id_free(ref bit open[bit [7:0]], ref bit [7:0] freed[$], input bit [7:0] id);
    open.delete(id);
    freed.push_back(id);
    if (freed.size() > 8) void'(freed.pop_front());
  endfunction

  // at most one stray beat a cycle over both channels unless the gap is zero, queued kinds first
  function void stray_pick(longint now, output int r_kind, output int b_kind);
    r_kind = -1;
    b_kind = -1;
    if (stray_pm == 0 && stray_q.size() == 0) return;
    if (stray_left == 0 || now - stray_last < stray_gap) return;
    if (stray_q.size() != 0) begin
      if (stray_q[0] == STRAY_B_UNKNOWN) b_kind = STRAY_B_UNKNOWN;
      else r_kind = stray_q[0];
      return;
    end
    if ((stray_kinds & 4'b1011) != 0 && stray_rng.chance(stray_pm))
      do r_kind = int'(stray_rng.below(4)); while (r_kind == STRAY_B_UNKNOWN || !stray_kinds[r_kind]);
    if (stray_kinds[STRAY_B_UNKNOWN] && stray_rng.chance(stray_pm)) b_kind = STRAY_B_UNKNOWN;
    if (stray_gap > 0 && r_kind >= 0 && b_kind >= 0) begin
      if (stray_rng.chance(500)) r_kind = -1;
      else b_kind = -1;
    end
  endfunction

  // An ID the block has not got outstanding is the one waiting on AR or AW, one just freed or any
  // other. An ID whose request is handshaken in this cycle counts as open.
  function bit pick_free_id(ref bit open[bit [7:0]], ref bit [7:0] freed[$], input bit wait_valid,
                            input bit [7:0] wait_id, output bit [7:0] id);
    int way = int'(stray_rng.below(4));
    if (way == 0 && wait_valid && !open.exists(wait_id)) begin
      id = wait_id;
      return 1;
    end
    if (way == 1)
      for (int i = freed.size() - 1; i >= 0; i--)
        if (!open.exists(freed[i])) begin
          id = freed[i];
          return 1;
        end
    id = 8'(stray_rng.below(256));
    for (int i = 0; i < 256; i++) begin
      if (!open.exists(id)) return 1;
      id++;
    end
    return 0;
  endfunction

  function void stray_note(int kind, bit [7:0] id, longint now, pd_axi_ent e);
    pd_axi_stray s = new();
    s.kind = kind;
    s.id = id;
    s.cycle = now;
    s.ent = e;
    s.info = c | (kind == STRAY_B_UNKNOWN ? 2 : 0) | (kind != STRAY_R_EARLY ? 4 : 0) |
             (kind == STRAY_R_EARLY || kind == STRAY_R_BOTH ? 8 : 0);
    strays.push_back(s);
    n_stray[kind]++;
    stray_last = now;
    if (stray_left > 0) stray_left--;
    if (stray_q.size() != 0) void'(stray_q.pop_front());
    env.err_ref.mem_proto_event(c, s.info);
  endfunction

  // an early beat names a read handshaken in an earlier cycle and holds its proper beat back a while
  function bit stray_r(longint now, int kind);
    bit [7:0] id;
    pd_axi_ent e = null;
    if (kind == STRAY_R_EARLY) begin
      int n = 0;
      foreach (r_q[i])
        if (r_q[i].cycle < now) begin
          n++;
          if (stray_rng.below(n) == 0) e = r_q[i];
        end
      if (e == null) return 0;
      id = e.id;
      if (e.early < 0) e.early = now;
      if (e.due < now + 4) e.due = now + stray_rng.range(4, 60);
    end else if (!pick_free_id(rid_open, rid_freed, ar_wait, ar_prev[47:40], id)) return 0;
    vif.axi_rvalid[c] = 1;
    vif.axi_rid[c*8+:8] = id;
    vif.axi_rdata[c*512+:512] = stray_rng.line();
    vif.axi_rresp[c*2+:2] = 2'(stray_rng.below(4));
    vif.axi_rlast[c] = kind == STRAY_R_UNKNOWN;
    vif.axi_ruser[c] = stray_rng.below(2) != 0;
    stray_note(kind, id, now, e);
    return 1;
  endfunction

  function bit stray_b(longint now);
    bit [7:0] id;
    if (!pick_free_id(wid_open, wid_freed, aw_wait, aw_prev[47:40], id)) return 0;
    vif.axi_bvalid[c] = 1;
    vif.axi_bid[c*8+:8] = id;
    vif.axi_bresp[c*2+:2] = 2'(stray_rng.below(4));
    stray_note(STRAY_B_UNKNOWN, id, now, null);
    return 1;
  endfunction
endclass
