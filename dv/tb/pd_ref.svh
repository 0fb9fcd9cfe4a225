typedef struct packed {
  bit en;
  bit [23:0] base;
  bit [10:0] size;
  bit [2:0] ways;
  bit [2:0] gran;
  bit [3:0] pos;
  bit [9:0] dbase;
} pd_dec_t;

// what routing of an error report sees of one block, and the cycles in which the design may have left it
class pd_route_view;
  longint lo;
  longint hi;
  bit [2:0] state;
  bit [3:0] hv;
  bit [10:0] hb[HOSTS];
  pd_dec_t dec[HOSTS][4];
endclass

// transaction-level model of decode, maps, ownership and memory contents
class pd_ref;
  pd_dec_t shadow[HOSTS][4];
  pd_dec_t active[HOSTS][4];
  bit fwd_valid[HOSTS][2048];
  bit [10:0] fwd_blk[HOSTS][2048];
  bit fwd_shared[HOSTS][2048];
  bit fwd_omh[HOSTS][2048];
  bit [2:0] rev_state[2048];
  bit [1:0] rev_owner[2048];
  bit [3:0] rev_hvalid[2048];
  bit [10:0] rev_hblk[2048][HOSTS];
  bit [2:0] chan_gran;
  bit committed_once;
  bit init_done;
  bit [31:0] cmd_q[$];

  // sharers whose forward entry waits for the drain of the old epoch
  bit [31:0] share_wait[$];
  bit share_busy;
  bit omh_ever[2048];

  // a block that was shared keeps its lines' version lists until it is released, because
  // requests of the shared time may still be in flight when it becomes private again
  bit ever_shared[2048];

  // versions of each shared line in the order the writes reached AXI
  bit [511:0] hist[bit [34:0]][$];
  int hist_host[bit [34:0]][$];

  // lines zeroed by a sanitize and not written since, per pool block
  bit [63:0] zero_bits[bit [10:0]][];

  // lines written and acknowledged in the running sanitize of a block
  bit [63:0] pass_bits[bit [10:0]][];
  int pass_sent[bit [10:0]];
  int pass_acked[bit [10:0]];
  longint san_ack_cycle;
  bit san_started[bit [10:0]];

  // commands waiting for their drain, sweep or sanitize, in the order they were committed
  bit [31:0] rcfg_wait[$];
  bit rcfg_busy;
  bit was_shared[bit [10:0]];

  bit [511:0] content[bit [34:0]];
  int writer_of[bit [34:0]];

  // earlier routing views of blocks whose reverse entry changed, oldest first, and the cycles that
  // bound each change: a commit lies between its write and COMMIT_BUSY seen clear, the work after it
  // between that and RCFG_BUSY seen clear, unless a test knows a later start for a block
  pd_route_view views[bit [10:0]][$];
  longint commit_lo;
  longint work_lo;
  longint work_lo_blk[bit [10:0]];

  function new();
    global_reset();
  endfunction

  function void global_reset();
    for (int h = 0; h < HOSTS; h++)
      for (int d = 0; d < 4; d++) begin
        shadow[h][d] = '0;
        active[h][d] = '0;
      end
    for (int h = 0; h < HOSTS; h++)
      for (int b = 0; b < 2048; b++) begin
        fwd_valid[h][b] = 0;
        fwd_shared[h][b] = 0;
        fwd_omh[h][b] = 0;
      end
    for (int b = 0; b < 2048; b++) begin
      omh_ever[b] = 0;
      ever_shared[b] = 0;
      rev_state[b] = BLK_DIRTY;
      rev_owner[b] = 0;
      rev_hvalid[b] = 0;
      for (int h = 0; h < HOSTS; h++) rev_hblk[b][h] = 0;
    end
    chan_gran = 0;
    committed_once = 0;
    init_done = 0;
    cmd_q.delete();
    share_wait.delete();
    share_busy = 0;
    hist.delete();
    hist_host.delete();
    pass_bits.delete();
    pass_sent.delete();
    pass_acked.delete();
    san_started.delete();
    rcfg_wait.delete();
    rcfg_busy = 0;
    was_shared.delete();
    views.delete();
    work_lo_blk.delete();
  endfunction

  // table entry of a block number, since a reduced build ignores its upper bits
  static function bit [10:0] tbl(bit [10:0] b);
    return 11'(int'(b) % POOL_BLOCKS);
  endfunction

  static function longint unsigned ways_n(bit [2:0] code);
    case (code)
      3'd0: return 1;
      3'd1: return 2;
      3'd2: return 4;
      3'd3: return 8;
      3'd4: return 3;
      3'd5: return 6;
      3'd6: return 12;
      default: return 0;
    endcase
  endfunction

  static function longint unsigned gran_bytes(bit [2:0] code);
    return 64'd256 << code;
  endfunction

  static function longint unsigned hpa_lo(pd_dec_t c);
    return longint'(c.base) << 28;
  endfunction

  static function longint unsigned hpa_hi(pd_dec_t c);
    return hpa_lo(c) + ((longint'(c.size) * ways_n(c.ways)) << 28);
  endfunction

  static function longint unsigned dpa_lo(pd_dec_t c);
    return longint'(c.dbase) << 28;
  endfunction

  static function longint unsigned dpa_hi(pd_dec_t c);
    return dpa_lo(c) + (longint'(c.size) << 28);
  endfunction

  // host address to DPA
  function bit decode(int h, bit [51:0] addr, output bit [37:0] dpa);
    longint unsigned a, n, w, g, lo;
    a = longint'(addr) & ~64'h3F;
    dpa = 0;
    for (int d = 0; d < 4; d++) begin
      pd_dec_t c = active[h][d];
      if (!c.en) continue;
      lo = hpa_lo(c);
      if (a < lo || a >= hpa_hi(c)) continue;
      w = ways_n(c.ways);
      g = gran_bytes(c.gran);
      n = (a - lo) / g;
      if (n % w != longint'(c.pos)) return 0;
      dpa = 38'(dpa_lo(c) + (n / w) * g + (a % g));
      return 1;
    end
    return 0;
  endfunction

  // DPA back to a host address through decoder d, used to pick traffic
  function bit [51:0] hpa_of(int h, int d, bit [37:0] dpa);
    pd_dec_t c = active[h][d];
    longint unsigned off, g, w;
    g = gran_bytes(c.gran);
    w = ways_n(c.ways);
    off = longint'(dpa) - dpa_lo(c);
    return 52'(hpa_lo(c) + ((off / g) * w + longint'(c.pos)) * g + off % g);
  endfunction

  function void chan_split(bit [37:0] pool, output int chan, output bit [39:0] axi);
    int b = 8 + int'(chan_gran);
    bit [37:0] low, high;
    chan = int'(pool[b]);
    low = pool & ((38'h1 << b) - 38'h1);
    high = pool >> (b + 1);
    axi = {3'b0, 37'((high << b) | low)};
  endfunction

  function bit [37:0] chan_join(int chan, bit [39:0] axi);
    int b = 8 + int'(chan_gran);
    bit [37:0] low, high, c;
    c = 38'(axi);
    low = c & ((38'h1 << b) - 38'h1);
    high = c >> b;
    return (high << (b + 1)) | (38'(chan) << b) | low;
  endfunction

  static function bit [34:0] key_of(int chan, bit [39:0] axi);
    return {chan[0], axi[39:6]};
  endfunction

  // full request path: decode, forward map, channel
  function bit [1:0] route(int h, bit [51:0] addr, output int chan, output bit [39:0] axi,
                           output bit [10:0] pblk);
    bit [37:0] dpa, pool;
    bit [10:0] hblk;
    chan = 0;
    axi = 0;
    pblk = 0;
    if (!decode(h, addr, dpa)) return ST_ACC_ERR;
    hblk = tbl(dpa[37:27]);
    if (!fwd_valid[h][hblk]) return ST_ACC_ERR;
    pblk = fwd_blk[h][hblk];
    pool = {pblk, dpa[26:0]};
    chan_split(pool, chan, axi);
    return ST_OK;
  endfunction

  // a snoop of a sweep, through the host's decoders and the reverse entry of a block it is cut off
  function bit sweep_route(int h, bit [51:0] addr, output int chan, output bit [39:0] axi, output bit [10:0] pblk);
    bit [37:0] dpa;
    chan = 0;
    axi = 0;
    pblk = 0;
    if (!decode(h, addr, dpa)) return 0;
    foreach (rcfg_wait[i]) begin
      bit [10:0] pb = rcfg_wait[i][10:0];
      bit [2:0] op = rcfg_wait[i][30:28];
      if (!(op == MAP_RELEASE || (op == MAP_REMOVE_SHARER && int'(rcfg_wait[i][25:24]) == h))) continue;
      if (!rev_hvalid[pb][h] || rev_hblk[pb][h] != dpa[37:27]) continue;
      pblk = pb;
      chan_split({pb, dpa[26:0]}, chan, axi);
      return 1;
    end
    return 0;
  endfunction

  // memory contents
  function bit [10:0] block_of_key(bit [34:0] key);
    bit [37:0] pool = chan_join(int'(key[34]), {key[33:0], 6'h0});
    return pool[37:27];
  endfunction

  function bit [511:0] raw_line(bit [34:0] key);
    if (content.exists(key)) return content[key];
    return line_hash(key);
  endfunction

  // line index inside its pool block
  function int line_of_key(bit [34:0] key);
    bit [37:0] pool = chan_join(int'(key[34]), {key[33:0], 6'h0});
    return int'(pool[26:6]);
  endfunction

  function bit is_zero(bit [34:0] key);
    bit [10:0] pb = block_of_key(key);
    int i = line_of_key(key);
    if (!zero_bits.exists(pb)) return 0;
    return zero_bits[pb][i/64][i%64];
  endfunction

  function bit [511:0] read_line(bit [34:0] key);
    if (content.exists(key)) return content[key];
    if (is_zero(key)) return '0;
    return line_hash(key);
  endfunction

  function void write_line(bit [34:0] key, bit [511:0] data, bit [63:0] mask, int host);
    content[key] = merge_line(read_line(key), data, mask);
    if (mask != 0) writer_of[key] = host;
  endfunction

  // shared lines: the first access takes the line as it stands
  function int hist_last(bit [34:0] key);
    if (!hist.exists(key)) begin
      hist[key].push_back(read_line(key));
      hist_host[key].push_back(-1);
    end
    return hist[key].size() - 1;
  endfunction

  function void hist_write(bit [34:0] key, bit [511:0] data, bit [63:0] mask, int host);
    int last = hist_last(key);
    bit [511:0] v = merge_line(hist[key][last], data, mask);
    hist[key].push_back(v);
    hist_host[key].push_back(host);
    content[key] = v;
    if (mask != 0) writer_of[key] = host;
  endfunction

  function bit is_shared(bit [10:0] blk);
    return rev_state[blk] == BLK_SHARED;
  endfunction

  function bit may_access(int h, bit [10:0] blk);
    return (rev_state[blk] == BLK_OWNED || rev_state[blk] == BLK_SHARED) && rev_hvalid[blk][h];
  endfunction

  function pd_route_view view_of(bit [10:0] pb, longint lo, longint hi);
    pd_route_view v = new();
    v.lo = lo;
    v.hi = hi;
    v.state = rev_state[pb];
    v.hv = rev_hvalid[pb];
    for (int h = 0; h < HOSTS; h++) v.hb[h] = rev_hblk[pb][h];
    v.dec = active;
    return v;
  endfunction

  // the reverse entry of pb is about to change somewhere in cycles lo to hi
  function void note_change(bit [10:0] pb, longint lo, longint hi);
    views[pb].push_back(view_of(pb, lo, hi));
  endfunction

  // the work of a command on pb cannot have changed the entry before cycle t
  function void change_not_before(bit [10:0] pb, longint t);
    work_lo_blk[pb] = t;
  endfunction

  // views of pb that routing may have read at some cycle from t to t + bound
  function void views_at(bit [10:0] pb, longint t, int bound, ref pd_route_view out[$]);
    pd_route_view cur = view_of(pb, 0, 0);
    int n = views.exists(pb) ? views[pb].size() : 0;
    out.delete();
    for (int k = 0; k <= n; k++) begin
      bit starts_in_time = k == 0 || views[pb][k-1].lo <= t + bound;
      bit ends_in_time = k == n || views[pb][k].hi >= t;
      if (starts_in_time && ends_in_time) out.push_back(k == n ? cur : views[pb][k]);
    end
  endfunction

  // host byte address of a pool line as one view translates it
  static function bit [51:0] view_addr(pd_route_view v, int h, bit [31:0] pline, output bit hit);
    bit [37:0] dpa = {v.hb[h], pline[20:0], 6'h0};
    hit = 0;
    for (int d = 0; d < 4; d++) begin
      pd_dec_t c = v.dec[h][d];
      longint unsigned off, g, w;
      if (!c.en || longint'(dpa) < dpa_lo(c) || longint'(dpa) >= dpa_hi(c)) continue;
      g = gran_bytes(c.gran);
      w = ways_n(c.ways);
      off = longint'(dpa) - dpa_lo(c);
      hit = 1;
      return 52'(hpa_lo(c) + ((off / g) * w + longint'(c.pos)) * g + off % g);
    end
    return 0;
  endfunction

  // pool line of a channel line, and the host address that reaches it through host h's map
  function bit [51:0] hpa_of_key(int h, bit [34:0] key, output bit ok);
    bit [37:0] pool = chan_join(int'(key[34]), {key[33:0], 6'h0});
    bit [10:0] pb = pool[37:27];
    bit [10:0] hb = rev_hblk[tbl(pb)][h];
    ok = rev_hvalid[tbl(pb)][h] && fwd_valid[h][tbl(hb)] && fwd_blk[h][tbl(hb)] == pb;
    for (int d = 0; d < 4; d++) begin
      pd_dec_t c = active[h][d];
      longint unsigned lo = 64'(hb) << 27;
      if (c.en && lo >= dpa_lo(c) && lo < dpa_hi(c)) return hpa_of(h, d, {hb, pool[26:0]});
    end
    ok = 0;
    return 0;
  endfunction

  function bit scrubbable(bit [10:0] pb);
    return rev_state[tbl(pb)] == BLK_OWNED || rev_state[tbl(pb)] == BLK_SHARED;
  endfunction

  // pool line of a channel line
  function bit [31:0] pool_line(int chan, bit [39:0] axi);
    bit [37:0] pool = chan_join(chan, axi);
    return pool[37:6];
  endfunction

  // host byte address of a pool line through the reverse entry and host h's active decoders
  function bit [51:0] host_addr_of_line(int h, bit [31:0] pline, output bit hit);
    bit [10:0] hb = rev_hblk[tbl(pline[31:21])][h];
    bit [37:0] dpa = {hb, pline[20:0], 6'h0};
    hit = 0;
    for (int d = 0; d < 4; d++) begin
      pd_dec_t c = active[h][d];
      if (c.en && longint'(dpa) >= dpa_lo(c) && longint'(dpa) < dpa_hi(c)) begin
        hit = 1;
        return hpa_of(h, d, dpa);
      end
    end
    return 0;
  endfunction

  // a sanitize pass starts, after which every line must be written once
  function void san_begin(bit [10:0] pb);
    pass_bits[pb] = new[ZERO_WORDS];
    pass_sent[pb] = 0;
    pass_acked[pb] = 0;
    san_started[pb] = 0;
    if (!zero_bits.exists(pb)) zero_bits[pb] = new[ZERO_WORDS];
  endfunction

  // a zero write of a line at AXI, after which the line reads zero until a host writes it
  function string san_write(bit [34:0] key);
    bit [10:0] pb = block_of_key(key);
    int i = line_of_key(key);
    if (!pass_bits.exists(pb)) return $sformatf("zero write to pool block %0d, which is not being sanitized", pb);
    if (pass_bits[pb][i/64][i%64]) return $sformatf("line %0d of pool block %0d zeroed twice in one sanitize", i, pb);
    pass_bits[pb][i/64][i%64] = 1;
    zero_bits[pb][i/64][i%64] = 1;
    pass_sent[pb]++;
    san_started[pb] = 1;
    content.delete(key);
    writer_of.delete(key);
    hist.delete(key);
    hist_host.delete(key);
    return "";
  endfunction

  function void san_ack(bit [34:0] key);
    bit [10:0] pb = block_of_key(key);
    if (pass_acked.exists(pb)) pass_acked[pb]++;
    san_ack_cycle = pd_log::cycle;
  endfunction

  // the sanitize has ended: every line written and acknowledged
  function string san_end(bit [10:0] pb);
    string r = "";
    if (!pass_bits.exists(pb)) return $sformatf("pool block %0d was never sanitized", pb);
    if (pass_sent[pb] != BLOCK_LINES || pass_acked[pb] != BLOCK_LINES)
      r = $sformatf("sanitize of pool block %0d ended with %0d of %0d lines written and %0d acknowledged", pb,
                    pass_sent[pb], BLOCK_LINES, pass_acked[pb]);
    pass_bits.delete(pb);
    pass_sent.delete(pb);
    pass_acked.delete(pb);
    san_started.delete(pb);
    return r;
  endfunction

  function bit sanitizing(bit [10:0] pb);
    return pass_bits.exists(pb);
  endfunction

  // register side
  function int map_cmd_refusal(bit [31:0] v);
    if (!init_done) return E_INIT;
    if (busy()) return E_COMMIT;
    if (cmd_q.size() >= 8) return E_QFULL;
    if (!(v[30:28] inside {MAP_ADD_OWNED, MAP_ADD_SHARER, MAP_REMOVE_SHARER, MAP_CLEAR_OMH, MAP_RELEASE})) return E_UNSUP;
    return 0;
  endfunction

  // codes a commit may answer with; several when the order of checks is free
  function void commit_check(ref int codes[$], output int index);
    bit [2:0] st[2048];
    bit fv[HOSTS][2048];
    bit [1:0] own[2048];
    bit [3:0] hv[2048];
    bit omh[2048];
    index = -1;
    codes.delete();
    if (!init_done) begin
      codes.push_back(E_INIT);
      return;
    end
    if (busy()) begin
      codes.push_back(E_COMMIT);
      return;
    end

    // decoder fields, range, overlap
    for (int h = 0; h < HOSTS; h++)
      for (int d = 0; d < 4; d++) begin
        pd_dec_t c = shadow[h][d];
        if (!c.en) continue;
        if (c.size == 0 || c.ways > 6 || c.gran > 6 || longint'(c.pos) >= ways_n(c.ways)) begin
          codes.push_back(E_DEC_FIELD);
        end else begin
          if (hpa_hi(c) > (64'h1 << 52) || dpa_hi(c) > (64'h1 << 38)) codes.push_back(E_DEC_RANGE);
        end
      end
    for (int h = 0; h < HOSTS; h++)
      for (int d = 0; d < 4; d++)
        for (int e = d + 1; e < 4; e++) begin
          pd_dec_t a = shadow[h][d], b = shadow[h][e];
          if (!a.en || !b.en) continue;
          if (ways_n(a.ways) == 0 || ways_n(b.ways) == 0) continue;
          if ((hpa_lo(a) < hpa_hi(b) && hpa_lo(b) < hpa_hi(a)) ||
              (dpa_lo(a) < dpa_hi(b) && dpa_lo(b) < dpa_hi(a)))
            codes.push_back(E_DEC_OVERLAP);
        end
    if (codes.size() != 0) return;

    // an active decoder that changes while its DPA range holds a mapped block of its host
    for (int h = 0; h < HOSTS; h++)
      for (int d = 0; d < 4; d++) begin
        pd_dec_t a = active[h][d];
        if (!a.en || shadow[h][d] == a) continue;
        for (int b = 2 * int'(a.dbase); b < 2 * (int'(a.dbase) + int'(a.size)) && b < 2048; b++)
          if (fwd_valid[h][b]) begin
            codes.push_back(E_UNSUP);
            index = h * 4 + d;
            return;
          end
      end

    // queued commands in order, each against the tables as the earlier ones leave them
    st = rev_state;
    fv = fwd_valid;
    own = rev_owner;
    hv = rev_hvalid;
    for (int b = 0; b < 2048; b++) omh[b] = rev_state[b] == BLK_SHARED && fwd_omh[rev_owner[b]][rev_hblk[b][rev_owner[b]]];
    foreach (cmd_q[i]) begin
      bit [10:0] pb = cmd_q[i][10:0];
      bit [10:0] hb = cmd_q[i][22:12];
      int hh = int'(cmd_q[i][25:24]);
      bit [2:0] op = cmd_q[i][30:28];
      bit earlier = 0;
      for (int j = 0; j < i; j++) begin
        bit same_host_blk = cmd_q[j][25:24] == cmd_q[i][25:24] && cmd_q[j][22:12] == hb;
        bit same_pb = cmd_q[j][10:0] == pb;
        bit cut = same_pb && cmd_q[j][30:28] inside {MAP_REMOVE_SHARER, MAP_RELEASE};
        if (op == MAP_ADD_OWNED && (same_pb || same_host_blk)) earlier = 1;
        if (op == MAP_ADD_SHARER && (same_host_blk || (same_pb && cmd_q[j][25:24] == cmd_q[i][25:24]) || cut))
          earlier = 1;
        if (op inside {MAP_REMOVE_SHARER, MAP_RELEASE} && same_pb) earlier = 1;
        if (op == MAP_CLEAR_OMH && cut) earlier = 1;
      end
      if (earlier) codes.push_back(E_QCONFLICT);
      case (op)
        MAP_ADD_OWNED: begin
          if (st[pb] != BLK_FREE && st[pb] != BLK_DIRTY) codes.push_back(E_BLK_STATE);
          if (fv[hh][hb]) codes.push_back(E_HBLK_MAPPED);
        end
        MAP_ADD_SHARER: begin
          if (st[pb] != BLK_OWNED && st[pb] != BLK_SHARED) codes.push_back(E_SHARE);
          else if (int'(own[pb]) == hh || hv[pb][hh]) codes.push_back(E_SHARE);
          if (fv[hh][hb]) codes.push_back(E_HBLK_MAPPED);
        end
        MAP_REMOVE_SHARER: begin
          if (st[pb] != BLK_SHARED || int'(own[pb]) == hh || !hv[pb][hh]) codes.push_back(E_REMOVE);
        end
        MAP_RELEASE: begin
          if (st[pb] != BLK_OWNED && st[pb] != BLK_SHARED) codes.push_back(E_RELEASE);
        end
        default: begin
          if (st[pb] != BLK_SHARED || !omh[pb]) codes.push_back(E_SHARE);
        end
      endcase
      if (codes.size() != 0) begin
        index = i;
        return;
      end
      case (op)
        MAP_ADD_OWNED: begin
          st[pb] = st[pb] == BLK_DIRTY ? BLK_SANITIZING : BLK_OWNED;
          own[pb] = 2'(hh);
          hv[pb] = 4'h1 << hh;
          fv[hh][hb] = 1;
        end
        MAP_ADD_SHARER: begin
          if (st[pb] == BLK_OWNED) omh[pb] = 1;
          st[pb] = BLK_SHARED;
          hv[pb][hh] = 1;
          fv[hh][hb] = 1;
        end
        MAP_REMOVE_SHARER: ;
        MAP_RELEASE: st[pb] = BLK_RELEASING;
        default: omh[pb] = 0;
      endcase
    end
  endfunction

  function void commit_apply();
    bit noted[bit [10:0]];
    foreach (cmd_q[i])
      if (!noted.exists(cmd_q[i][10:0])) begin
        noted[cmd_q[i][10:0]] = 1;
        note_change(cmd_q[i][10:0], commit_lo, pd_log::cycle);
      end
    work_lo = pd_log::cycle;
    work_lo_blk.delete();
    active = shadow;
    foreach (cmd_q[i]) begin
      bit [10:0] pb = cmd_q[i][10:0];
      bit [10:0] hb = cmd_q[i][22:12];
      int hh = int'(cmd_q[i][25:24]);
      int o = int'(rev_owner[pb]);
      bit [10:0] ohb = rev_hblk[pb][o];
      case (cmd_q[i][30:28])
        MAP_ADD_OWNED: begin
          bit dirty = rev_state[pb] == BLK_DIRTY;
          rev_state[pb] = dirty ? BLK_SANITIZING : BLK_OWNED;
          rev_owner[pb] = 2'(hh);
          rev_hvalid[pb] = 4'h1 << hh;
          rev_hblk[pb][hh] = hb;
          fwd_blk[hh][hb] = pb;
          fwd_shared[hh][hb] = 0;
          fwd_omh[hh][hb] = 0;
          if (dirty) rcfg_wait.push_back(cmd_q[i]);
          else fwd_valid[hh][hb] = 1;
        end
        MAP_REMOVE_SHARER: begin
          fwd_valid[hh][rev_hblk[pb][hh]] = 0;
          rcfg_wait.push_back(cmd_q[i]);
        end
        MAP_RELEASE: begin
          was_shared[pb] = rev_state[pb] == BLK_SHARED || ever_shared[pb];
          for (int k = 0; k < HOSTS; k++) if (rev_hvalid[pb][k]) fwd_valid[k][rev_hblk[pb][k]] = 0;
          rev_state[pb] = BLK_RELEASING;
          rcfg_wait.push_back(cmd_q[i]);
        end
        MAP_ADD_SHARER: begin
          if (rev_state[pb] == BLK_OWNED) begin
            fwd_omh[o][ohb] = 1;
            omh_ever[pb] = 1;
          end
          fwd_shared[o][ohb] = 1;
          rev_state[pb] = BLK_SHARED;
          ever_shared[pb] = 1;
          rev_hvalid[pb][hh] = 1;
          rev_hblk[pb][hh] = hb;
          share_wait.push_back(cmd_q[i]);
          share_busy = 1;
        end
        default: begin
          for (int k = 0; k < HOSTS; k++)
            if (rev_hvalid[pb][k] && fwd_valid[k][rev_hblk[pb][k]] && fwd_blk[k][rev_hblk[pb][k]] == pb)
              fwd_omh[k][rev_hblk[pb][k]] = 0;
        end
      endcase
    end
    cmd_q.delete();
    committed_once = 1;
    rcfg_busy = rcfg_wait.size() != 0;
  endfunction

  function bit busy();
    return share_busy || rcfg_busy;
  endfunction

  // pool blocks a commit of the queued commands will sanitize, and the blocks and hosts whose
  // requests may meet the change (host mask per block)
  function void pending_effects(ref bit [10:0] san[$], ref bit [3:0] touched[bit [10:0]]);
    commit_lo = pd_log::cycle;
    san.delete();
    touched.delete();
    foreach (cmd_q[i]) begin
      bit [10:0] pb = cmd_q[i][10:0];
      int hh = int'(cmd_q[i][25:24]);
      case (cmd_q[i][30:28])
        MAP_ADD_OWNED: if (rev_state[pb] == BLK_DIRTY) san.push_back(pb);
        MAP_REMOVE_SHARER: touched[pb] = 4'h1 << hh;
        MAP_RELEASE: begin
          san.push_back(pb);
          touched[pb] = rev_hvalid[pb];
        end
        default: ;
      endcase
    end
  endfunction

  // the drain, sweep or sanitize of every waiting command has ended, and problems are returned
  function void rcfg_finish(ref string errs[$]);
    foreach (rcfg_wait[i]) begin
      bit [10:0] pb = rcfg_wait[i][10:0];
      int hh = int'(rcfg_wait[i][25:24]);
      string e;
      note_change(pb, work_lo_blk.exists(pb) ? work_lo_blk[pb] : work_lo, pd_log::cycle);
      case (rcfg_wait[i][30:28])
        MAP_ADD_OWNED: begin
          e = san_end(pb);
          if (e != "") errs.push_back(e);
          rev_state[pb] = BLK_OWNED;
          fwd_valid[hh][rev_hblk[pb][hh]] = 1;
        end
        MAP_REMOVE_SHARER: begin
          int o = int'(rev_owner[pb]);
          rev_hvalid[pb][hh] = 0;
          rev_hblk[pb][hh] = 0;
          if (rev_hvalid[pb] == 4'h1 << o) begin
            rev_state[pb] = BLK_OWNED;
            fwd_shared[o][rev_hblk[pb][o]] = 0;
            fwd_omh[o][rev_hblk[pb][o]] = 0;
          end
        end
        default: begin
          e = san_end(pb);
          if (e != "") errs.push_back(e);
          rev_state[pb] = BLK_FREE;
          rev_owner[pb] = 0;
          rev_hvalid[pb] = 0;
          for (int k = 0; k < HOSTS; k++) rev_hblk[pb][k] = 0;
          omh_ever[pb] = 0;
          ever_shared[pb] = 0;
          was_shared.delete(pb);
        end
      endcase
    end
    rcfg_wait.delete();
    rcfg_busy = 0;
  endfunction

  // the drain of a sharing change has ended: the new sharers' entries become valid
  function void share_done();
    foreach (share_wait[i]) begin
      bit [10:0] pb = share_wait[i][10:0];
      bit [10:0] hb = share_wait[i][22:12];
      int hh = int'(share_wait[i][25:24]);
      int o = int'(rev_owner[pb]);
      fwd_valid[hh][hb] = 1;
      fwd_blk[hh][hb] = pb;
      fwd_shared[hh][hb] = 1;
      fwd_omh[hh][hb] = fwd_omh[o][rev_hblk[pb][o]];
    end
    share_wait.delete();
    share_busy = 0;
  endfunction

  function bit [52:0] rev_entry(bit [10:0] b);
    bit [52:0] v = '0;
    v[2:0] = rev_state[b];
    v[4:3] = rev_owner[b];
    v[8:5] = rev_hvalid[b];
    for (int h = 0; h < HOSTS; h++) v[9+11*h+:11] = rev_hvalid[b][h] ? rev_hblk[b][h] : 11'h0;
    return v;
  endfunction

  function bit [15:0] fwd_entry(int h, bit [10:0] hb);
    bit [15:0] v = '0;
    v[13] = fwd_valid[h][hb];
    if (fwd_valid[h][hb]) begin
      v[15:14] = rev_owner[fwd_blk[h][hb]];
      v[12] = fwd_shared[h][hb];
      v[11] = fwd_omh[h][hb];
      v[10:0] = fwd_blk[h][hb];
    end
    return v;
  endfunction

  // 3-way decode at 256 B, checked at the start of every run
  function int selftest();
    pd_dec_t c = '0;
    bit [37:0] dpa;
    int bad = 0;
    pd_dec_t saved[HOSTS][4];
    saved = active;
    c.en = 1;
    c.size = 1;
    c.ways = 3'd4;
    c.gran = 0;
    c.pos = 1;
    active[0][0] = c;
    active[0][1] = '0;
    active[0][2] = '0;
    active[0][3] = '0;
    if (!decode(0, 52'h100, dpa) || dpa != 38'h000) bad++;
    if (!decode(0, 52'h1FF, dpa) || dpa != 38'h0C0) bad++;
    if (decode(0, 52'h200, dpa)) bad++;
    if (!decode(0, 52'h400, dpa) || dpa != 38'h100) bad++;
    if (hpa_of(0, 0, 38'h100) != 52'h400) bad++;
    active = saved;
    return bad;
  endfunction
endclass

// one error-log entry as the head registers show it
class pd_err_rec;
  int kind;
  int info;
  bit avalid;
  bit [51:0] addr;
  int src;
  longint seq;

  function bit same(pd_err_rec o);
    return kind == o.kind && info == o.info && avalid == o.avalid && (!avalid || addr == o.addr);
  endfunction

  function string show();
    return $sformatf("kind %0d info %0h avalid %0d addr %h (source %0d, event %0d)", kind, info, avalid, addr, src, seq);
  endfunction
endclass

// one error event kept for the routing check, with the host reports each allowed view gives
class pd_err_event;
  longint seq;
  longint cycle;
  int kind;
  int info;
  int src;
  bit [31:0] pline;
  bit [3:0] cand_hosts[$];
  bit cand_avalid[$][HOSTS];
  bit [51:0] cand_addr[$][HOSTS];
  bit [3:0] got;
  bit got_avalid[HOSTS];
  bit [51:0] got_addr[HOSTS];
  bit fm_got;
  bit checked;
  int chosen = -1;
endclass

// an entry read from a log, with the cycle of its read
class pd_err_seen;
  pd_err_rec r;
  longint cycle;
  pd_err_event ev;
endclass

localparam int EK_MEM_PROTO = 6;

// error logs of the four hosts and the fabric manager (index LOG_FM)
class pd_err_ref;
  pd_ref ref_model;
  pd_err_rec held[5][$];
  int overflow[5];
  int irq_reports[5];
  pd_err_rec sent[5][$];
  longint events;
  longint by_kind[8];

  // routing check for blocks whose holders change: events and the entries software read, matched
  // once every event is old enough to have been routed
  bit keep_events;
  int route_bound = 400;
  pd_err_event ev_list[$];
  pd_err_seen seen[5][$];

  function new(pd_ref model);
    ref_model = model;
  endfunction

  function void clear();
    for (int g = 0; g < 5; g++) begin
      held[g].delete();
      sent[g].delete();
      overflow[g] = 0;
      irq_reports[g] = 0;
    end
    events = 0;
    foreach (by_kind[k]) by_kind[k] = 0;
    ev_list.delete();
    for (int g = 0; g < 5; g++) seen[g].delete();
  endfunction

  function void report(int g, pd_err_rec r);
    sent[g].push_back(r);
    irq_reports[g]++;
    if (held[g].size() < ERRLOG_DEPTH) held[g].push_back(r);
    else if (overflow[g] < 16'hFFFF) overflow[g]++;
  endfunction

  function pd_err_rec make(int kind, int info, int src, bit avalid, bit [51:0] addr);
    pd_err_rec r = new();
    r.kind = kind;
    r.info = info;
    r.src = src;
    r.avalid = avalid;
    r.addr = addr;
    r.seq = events;
    return r;
  endfunction

  // an event of kinds 1 to 4 at a pool line: the block's holders and the fabric manager
  function void line_event(int kind, int info, int src, bit [31:0] pline);
    bit [10:0] pb = pline[31:21];
    events++;
    by_kind[kind]++;
    if (keep_events) keep(kind, info, src, pline);
    if (ref_model.scrubbable(pb))
      for (int h = 0; h < HOSTS; h++)
        if (ref_model.rev_hvalid[pd_ref::tbl(pb)][h]) begin
          bit hit;
          bit [51:0] a = ref_model.host_addr_of_line(h, pline, hit);
          report(h, make(kind, info, src, hit, a));
        end
    report(LOG_FM, make(kind, info, src, 1, {14'h0, pline, 6'h0}));
  endfunction

  // A tick of the snoop time-out with acknowledgments of the hosts in missing outstanding. A host
  // whose port is in reset in the cycle of the tick is neither counted nor named, and a tick that
  // names nobody is no event. Returns the hosts whose SF_TO_CNT counts.
  function bit [3:0] timeout_tick(bit [3:0] missing, bit [3:0] in_reset);
    bit [3:0] counted = missing & ~in_reset;
    if (counted != 0) timeout_event(counted);
    return counted;
  endfunction

  function void timeout_event(bit [3:0] hosts);
    events++;
    by_kind[EK_SNP_TIMEOUT]++;
    if (keep_events) keep(EK_SNP_TIMEOUT, int'(hosts), 4, 0);
    report(LOG_FM, make(EK_SNP_TIMEOUT, int'(hosts), 4, 0, '0));
  endfunction

  // a response the block did not ask for goes to the fabric manager alone, as an event of the read
  // returns or the write responses of its channel
  function void mem_proto_event(int c, int info);
    int src = (info & 2) != 0 ? 2 + c : c;
    events++;
    by_kind[EK_MEM_PROTO]++;
    if (keep_events) keep(EK_MEM_PROTO, info, src, 0);
    report(LOG_FM, make(EK_MEM_PROTO, info, src, 0, '0));
  endfunction

  // an entry read at the head is the earliest held entry with its content, and no earlier entry of its
  // source may be passed over, because only the order among sources is free
  function string take(int g, pd_err_rec r);
    foreach (held[g][j])
      if (held[g][j].same(r)) begin
        for (int i = 0; i < j; i++)
          if (held[g][i].src == held[g][j].src)
            return $sformatf("log %0d: head %s comes before %s of the same source", g, held[g][j].show(),
                             held[g][i].show());
        held[g].delete(j);
        return "";
      end
    return $sformatf("log %0d: head %s matches no held entry of the model", g, r.show());
  endfunction

  // the same when events may have been lost at capture: any report may be missing, but the entries
  // of one source keep their order
  function string take_any(int g, pd_err_rec r);
    foreach (sent[g][j])
      if (sent[g][j].same(r)) begin
        pd_err_rec rest[$];
        for (int i = 0; i < j; i++) if (sent[g][i].src != sent[g][j].src) rest.push_back(sent[g][i]);
        for (int i = j + 1; i < sent[g].size(); i++) rest.push_back(sent[g][i]);
        sent[g] = rest;
        return "";
      end
    return $sformatf("log %0d: head %s matches no report of the model", g, r.show());
  endfunction

  function void keep(int kind, int info, int src, bit [31:0] pline);
    pd_err_event e = new();
    e.seq = events;
    e.cycle = pd_log::cycle;
    e.kind = kind;
    e.info = info;
    e.src = src;
    e.pline = pline;
    ev_list.push_back(e);
  endfunction

  function void seen_entry(int g, pd_err_rec r);
    pd_err_seen s = new();
    s.r = r;
    s.cycle = pd_log::cycle;
    seen[g].push_back(s);
  endfunction

  // the distinct host report sets the views allow; a time-out or a stray beat goes to no host
  function void candidates(pd_err_event e);
    pd_route_view vs[$];
    e.cand_hosts.delete();
    e.cand_avalid.delete();
    e.cand_addr.delete();
    if (e.kind == EK_SNP_TIMEOUT || e.kind == EK_MEM_PROTO) begin
      e.cand_hosts.push_back(0);
      e.cand_avalid.push_back('{default: 0});
      e.cand_addr.push_back('{default: 0});
      return;
    end
    ref_model.views_at(pd_ref::tbl(e.pline[31:21]), e.cycle, route_bound, vs);
    foreach (vs[i]) begin
      bit [3:0] hs = 0;
      bit av[HOSTS];
      bit [51:0] ad[HOSTS];
      bit dup = 0;
      for (int h = 0; h < HOSTS; h++) begin
        av[h] = 0;
        ad[h] = 0;
        if ((vs[i].state == BLK_OWNED || vs[i].state == BLK_SHARED) && vs[i].hv[h]) begin
          hs[h] = 1;
          ad[h] = pd_ref::view_addr(vs[i], h, e.pline, av[h]);
        end
      end
      foreach (e.cand_hosts[j])
        if (e.cand_hosts[j] == hs && e.cand_avalid[j] == av && e.cand_addr[j] == ad) dup = 1;
      if (dup) continue;
      e.cand_hosts.push_back(hs);
      e.cand_avalid.push_back(av);
      e.cand_addr.push_back(ad);
    end
  endfunction

  function bit allows(pd_err_event e, int g, pd_err_rec r);
    if (r.kind != e.kind || r.info != e.info) return 0;
    if (g == LOG_FM) return e.kind == EK_SNP_TIMEOUT || e.kind == EK_MEM_PROTO ? !r.avalid : r.avalid && r.addr == {14'h0, e.pline, 6'h0};
    foreach (e.cand_hosts[j])
      if (e.cand_hosts[j][g] && e.cand_avalid[j][g] == r.avalid && (!r.avalid || e.cand_addr[j][g] == r.addr)) return 1;
    return 0;
  endfunction

  function bit must(pd_err_event e, int g);
    if (g == LOG_FM) return 1;
    foreach (e.cand_hosts[j]) if (!e.cand_hosts[j][g]) return 0;
    return 1;
  endfunction

  // every entry read is one report an allowed view gives, each event reaches exactly the hosts of one
  // view, in source order within a log, and nothing is missing; events newer than the routing bound
  // at the last read of a log are left for a later call. Returns the faults found.
  function int route_check(ref string errs[$], input longint last_read);
    int bad = 0;
    foreach (ev_list[i]) candidates(ev_list[i]);
    for (int g = 0; g < 5; g++) begin
      longint last_seq[int];
      foreach (seen[g][n]) begin
        pd_err_seen s = seen[g][n];
        pd_err_event pick = null;
        if (s.ev != null) continue;

        // the oldest event that must report here, else the oldest that may
        foreach (ev_list[i]) begin
          pd_err_event e = ev_list[i];
          if (e.cycle > s.cycle || (g == LOG_FM ? e.fm_got : e.got[g % HOSTS]) || !allows(e, g, s.r)) continue;
          if (must(e, g)) begin
            pick = e;
            break;
          end
          if (pick == null) pick = e;
        end
        if (pick == null) begin
          errs.push_back($sformatf("log %0d: %s read in cycle %0d is no report any allowed routing gives", g, s.r.show(),
                                   s.cycle));
          bad++;
          continue;
        end
        s.ev = pick;
        if (g == LOG_FM) pick.fm_got = 1;
        else begin
          pick.got[g] = 1;
          pick.got_avalid[g] = s.r.avalid;
          pick.got_addr[g] = s.r.addr;
        end
        if (last_seq.exists(pick.src) && last_seq[pick.src] > pick.seq) begin
          errs.push_back($sformatf("log %0d: event %0d of source %0d read after event %0d of the same source", g,
                                   pick.seq, pick.src, last_seq[pick.src]));
          bad++;
        end
        last_seq[pick.src] = pick.seq;
      end
    end

    // events old enough at the last read: present in every log they must reach, and a set of one view
    foreach (ev_list[i]) begin
      pd_err_event e = ev_list[i];
      bit one = 0;
      if (e.checked || e.cycle + route_bound > last_read) continue;
      e.checked = 1;
      if (!e.fm_got) begin
        errs.push_back($sformatf("fabric manager log: no entry of event %0d (kind %0d, pool line %h, cycle %0d)", e.seq,
                                 e.kind, e.pline, e.cycle));
        bad++;
      end
      foreach (e.cand_hosts[j]) begin
        bit same = e.cand_hosts[j] == e.got;
        for (int h = 0; h < HOSTS; h++)
          if (e.got[h] && (e.got_avalid[h] != e.cand_avalid[j][h] || (e.got_avalid[h] && e.got_addr[h] != e.cand_addr[j][h])))
            same = 0;
        if (same) begin
          one = 1;
          e.chosen = j;
        end
      end
      if (!one) begin
        string sets = "";
        foreach (e.cand_hosts[j]) sets = {sets, $sformatf(" %b", e.cand_hosts[j])};
        errs.push_back($sformatf("event %0d (kind %0d, pool line %h, cycle %0d) reached hosts %b, allowed sets%s", e.seq,
                                 e.kind, e.pline, e.cycle, e.got, sets));
        bad++;
      end
    end
    return bad;
  endfunction

  function void sync(int g);
    held[g].delete();
    sent[g].delete();
    overflow[g] = 0;
  endfunction
endclass

// scrub as seen at AXI: reads and write-backs by pool line, runs between a start and a stop
class pd_scrub_ref;
  pd_ref ref_model;
  bit used;
  bit armed;
  bit [31:0] start;
  int interval = 64;
  int obs_rd[bit [31:0]];
  int obs_wb[bit [31:0]];
  int exp_rd[bit [31:0]];
  int wb_wait[bit [31:0]];
  int owed[bit [31:0]];
  longint rd_cycle[bit [31:0]];
  longint wb_b_cycle[bit [31:0]];
  bit [31:0] wb_outst[$];
  longint n_ar;
  longint run_ar;
  longint n_ret;
  longint n_corr;
  longint n_uncorr;
  longint n_wb;
  longint n_wb_b;
  int passes;
  int in_flight[CHANS];
  int max_in_flight[CHANS];
  longint ar_at[$];

  // blocks the walk entered while they were owned or shared, which it scrubs to their end even if
  // they are released meanwhile
  bit entered[bit [10:0]];

  function new(pd_ref model);
    ref_model = model;
  endfunction

  function void reset();
    entered.delete();
    armed = 0;
    used = 0;
    obs_rd.delete();
    obs_wb.delete();
    exp_rd.delete();
    wb_wait.delete();
    owed.delete();
    rd_cycle.delete();
    wb_b_cycle.delete();
    wb_outst.delete();
    n_ar = 0;
    n_ret = 0;
    n_corr = 0;
    n_uncorr = 0;
    n_wb = 0;
    n_wb_b = 0;
    passes = 0;
    ar_at.delete();
    for (int c = 0; c < CHANS; c++) begin
      in_flight[c] = 0;
      max_in_flight[c] = 0;
    end
  endfunction

  function void run_start(bit [31:0] pos, int period);
    run_ar = n_ar;
    armed = 1;
    used = 1;
    start = pos;
    interval = period;
    entered.delete();
  endfunction

  function bit walked(bit [10:0] pb);
    return ref_model.scrubbable(pb) || entered.exists(pb);
  endfunction

  // a read belongs to the open run when its block is scrubbed and it lies less than half the pool ahead
  function string claim(int c, bit [31:0] pline, longint now);
    bit [31:0] ahead = pline - start;
    if (ref_model.scrubbable(pline[31:21])) entered[pline[31:21]] = 1;
    if (!walked(pline[31:21]))
      return $sformatf("scrub read of pool line %h in block %0d, state %0d", pline, pline[31:21],
                       ref_model.rev_state[pd_ref::tbl(pline[31:21])]);
    if (ahead[31]) return $sformatf("scrub read of pool line %h behind the start %h of the walk", pline, start);
    obs_rd[pline] = obs_rd.exists(pline) ? obs_rd[pline] + 1 : 1;
    rd_cycle[pline] = now;
    ar_at.push_back(now);
    n_ar++;
    in_flight[c]++;
    if (in_flight[c] > max_in_flight[c]) max_in_flight[c] = in_flight[c];
    if (in_flight[c] > SCRUB_SLOTS) return $sformatf("%0d scrub reads and write-backs open on channel %0d", in_flight[c], c);
    return "";
  endfunction

  // a host read that lent its name to a scrub read reaches AXI after the run and settles the count
  function bit settle(bit [31:0] pline);
    if (!owed.exists(pline) || owed[pline] == 0) return 0;
    owed[pline]--;
    obs_rd[pline] = obs_rd.exists(pline) ? obs_rd[pline] + 1 : 1;
    n_ar++;
    return 1;
  endfunction

  function void leave(int c);
    if (in_flight[c] > 0) in_flight[c]--;
  endfunction

  // the run has stopped with every read and write-back done and the walk at pos: every line of a
  // scrubbed block from the start up to pos is read once
  function string run_end(bit [31:0] pos);
    bit [32:0] stop = {1'b0, pos};
    longint total = 0;
    longint seen = n_ar - run_ar;
    string r = "";
    if (!armed) return "";
    armed = 0;
    if (pos < start) stop += 33'h1_0000_0000;
    for (int pass = 0; pass < 2; pass++) begin
      bit [32:0] cur = {1'b0, start};
      int guard = 0;
      while (cur < stop && guard < 4200) begin
        bit [32:0] blk_end = {cur[32:21] + 12'd1, 21'h0};
        bit [32:0] seg = blk_end < stop ? blk_end : stop;
        bit [31:0] l = cur[31:0];
        if (walked(l[31:21])) begin
          if (pass == 0) total += longint'(seg - cur);
          else
            for (bit [32:0] x = cur; x < seg; x++) begin
              bit [31:0] k = x[31:0];
              int o = obs_rd.exists(k) ? obs_rd[k] : 0;
              exp_rd[k] = exp_rd.exists(k) ? exp_rd[k] + 1 : 1;
              if (o < exp_rd[k]) owed[k] = exp_rd[k] - o;
            end
        end
        cur = seg;
        guard++;
      end

      // a position far beyond the reads seen is reported rather than expanded line by line
      if (pass == 0 && total > seen + 4096) begin
        r = $sformatf("scrub run from %h stopped at %h, %0d lines of scrubbed blocks for %0d reads", start, pos, total,
                      seen);
        break;
      end
    end
    if (stop[32] && passes < 16'hFFFF) passes++;
    start = pos;
    for (int c = 0; c < CHANS; c++) in_flight[c] = 0;
    return r;
  endfunction

  function longint expected_reads();
    longint n = 0;
    bit [31:0] k;
    if (exp_rd.first(k)) do n += exp_rd[k]; while (exp_rd.next(k));
    return n;
  endfunction
endclass
