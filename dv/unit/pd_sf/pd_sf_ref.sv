package pd_sf_ref_pkg;

  `include "pd_params.vh"
  `include "pd_defs.vh"

  typedef logic [PD_CLINE_W-1:0] line_t;
  typedef logic [PD_LD_W-1:0] desc_t;
  typedef logic [PD_SF_TAG_W-1:0] tag_t;

  typedef enum int {
    WALK_BLOCK,
    WALK_HOST
  } walk_e;

  typedef enum int {
    DEC_PASS,
    DEC_PARK_ENTRY,
    DEC_PARK_FULL
  } decision_e;

  // filter set, tag and the line rebuilt from both
  localparam int S = PD_SF_SET_W;

  function automatic int set_of(line_t line);
    return int'(line[S-1:0] ^ line[S+:S] ^ line[2*S+:S] ^ S'(line[PD_CLINE_W-1]));
  endfunction

  function automatic tag_t tag_of(line_t line);
    return line[PD_CLINE_W-1:S];
  endfunction

  function automatic line_t line_of(tag_t tag, int set);
    line_t line;
    logic [S-1:0] set_bits = set[S-1:0];
    line[PD_CLINE_W-1:S] = tag;
    line[S-1:0] = set_bits ^ line[S+:S] ^ line[2*S+:S] ^ S'(line[PD_CLINE_W-1]);
    return line;
  endfunction

  function automatic longint line_key(int lane, line_t line);
    return (longint'(lane) << 32) | longint'(line);
  endfunction

  function automatic int set_key(int lane, int set);
    return lane * PD_SF_SETS + set;
  endfunction

  // pool line with the channel bit at 2 + granularity code
  function automatic logic [31:0] pool_of(int lane, line_t line, int gran);
    int pos = 2 + gran;
    logic [31:0] wide = {1'b0, line};
    logic [31:0] low_mask = (32'd1 << pos) - 1;
    return ((wide & ~low_mask) << 1) | (lane << pos) | (wide & low_mask);
  endfunction

  function automatic int lane_of_pool(logic [31:0] pool, int gran);
    return int'(pool[2+gran]);
  endfunction

  function automatic line_t cline_of_pool(logic [31:0] pool, int gran);
    int pos = 2 + gran;
    logic [31:0] low_mask = (32'd1 << pos) - 1;
    logic [31:0] wide = ((pool >> 1) & ~low_mask) | (pool & low_mask);
    return wide[30:0];
  endfunction

  // pool blocks, their reverse entries and the reverse translation of each host
  // a host's block index is the pool block xor a per-host constant, so the
  // snoop line can be traced back to its pool line. A translation misses for
  // about one DPA line in sixteen in blocks marked lossy.
  class sf_space;
    int gran;
    bit shared_block[int];
    bit lossy[int];
    bit [PD_HOSTS-1:0] hvalid[int];
    int owner[int];
    bit omh[int];

    function automatic logic [10:0] hblk(int host, logic [10:0] block);
      return block ^ 11'(host * 11'h2d5 + 11'h013);
    endfunction

    function automatic logic [13:0] hline_base(int host);
      return 14'(14'h1a5 + host * 14'h3c1);
    endfunction

    function automatic logic [31:0] hline_key(int host);
      return 32'h5bd1_e995 * (host + 1);
    endfunction

    function automatic bit dpa_miss(int host, logic [31:0] dpa);
      logic [31:0] hash = dpa * 32'h9e37_79b1 ^ host * 32'h85eb_ca6b;
      if (!lossy.exists(int'(dpa[31:21] ^ hblk(host, 11'd0)))) return 0;
      return hash[31:28] == 4'd0;
    endfunction

    function automatic logic [31:0] dpa_of(int host, logic [31:0] pool);
      return {hblk(host, pool[31:21]), pool[20:0]};
    endfunction

    function automatic logic [45:0] hline_of(int host, logic [31:0] dpa);
      return {hline_base(host), dpa ^ hline_key(host)};
    endfunction

    // answer of the reverse translation
    function automatic bit translate(int host, logic [31:0] dpa, output logic [45:0] hline);
      hline = hline_of(host, dpa);
      return !dpa_miss(host, dpa);
    endfunction

    // snoop line back to the pool line; 0 when it is no translation of ours
    function automatic bit trace(int host, logic [45:0] hline, output logic [31:0] pool);
      logic [31:0] dpa;
      logic [10:0] block;
      if (hline[45:32] != hline_base(host)) return 0;
      dpa   = hline[31:0] ^ hline_key(host);
      block = hblk(host, dpa[31:21]);
      pool  = {block, dpa[20:0]};
      return shared_block.exists(int'(block));
    endfunction

    function automatic logic [PD_REV_W-1:0] rev_entry(logic [10:0] block);
      logic [PD_REV_W-1:0] entry = '0;
      int b = int'(block);
      entry[PD_REV_STATE_LSB+:3]  = shared_block.exists(b) ? PD_BLK_SHARED : PD_BLK_OWNED;
      entry[PD_REV_OWNER_LSB+:2]  = owner.exists(b) ? 2'(owner[b]) : 2'd0;
      entry[PD_REV_HVALID_LSB+:4] = hvalid.exists(b) ? hvalid[b] : 4'b0001;
      for (int h = 0; h < PD_HOSTS; h++) entry[PD_REV_HBLK_LSB+h*11+:11] = hblk(h, block);
      return entry;
    endfunction

    // the block acknowledges for a host it cannot snoop at this line
    function automatic bit snoopable(int host, int lane, line_t line);
      logic [31:0] pool = pool_of(lane, line, gran);
      int b = int'(pool[31:21]);
      if (!hvalid.exists(b) || !hvalid[b][host]) return 0;
      return !dpa_miss(host, dpa_of(host, pool));
    endfunction
  endclass

  // invalidation tracker entry of the reference model
  class sf_entry;
    int lane;
    line_t line;
    bit wr;
    int set;
    int way;
    bit [PD_HOSTS-1:0] mask;
    bit [PD_HOSTS-1:0] sendset;
    bit [PD_HOSTS-1:0] sent;
    bit [PD_HOSTS-1:0] open;
    int id;
    longint alloc;
    longint resolved;
    bit sweep;
    int waiters[$];
  endclass

  // filter rows, pseudo-LRU and tracker, decided in filter order
  class sf_filter;
    sf_space space;
    logic [PD_SF_TAG_W-1:0] tags[int][PD_SF_WAYS];
    logic [PD_HOSTS-1:0] pres[int][PD_SF_WAYS];
    logic [PD_SF_PLRU_W-1:0] plru[int];
    sf_entry active[$];
    sf_entry done[$];
    int full_waiters[$];
    bit [PD_HOSTS-1:0] in_reset;
    bit [PD_HOSTS-1:0] clear_due[int];
    int reset_record_hits;
    int evictions;
    int write_snoops;
    int owner_snoops;
    int full_parks;

    function new(sf_space layout);
      space = layout;
    endfunction

    function automatic void row_touch(int key);
      if (!tags.exists(key)) begin
        for (int w = 0; w < PD_SF_WAYS; w++) begin
          tags[key][w] = '0;
          pres[key][w] = '0;
        end
        plru[key] = '0;
      end
    endfunction

    // pseudo-LRU tree: node n has children 2n+1 (lower) and 2n+2 (upper)
    function automatic int plru_way(int key);
      int node = 0;
      int way = 0;
      for (int level = 0; level < 3; level++) begin
        bit upper = plru[key][node];
        way  = way * 2 + int'(upper);
        node = 2 * node + 1 + int'(upper);
      end
      return way;
    endfunction

    function automatic void plru_update(int key, int way);
      int node = 0;
      for (int level = 2; level >= 0; level--) begin
        bit upper = way[level];
        plru[key][node] = !upper;
        node = 2 * node + 1 + int'(upper);
      end
    endfunction

    function automatic int count();
      return active.size();
    endfunction

    // Lane 1 needs two entries free at the start of the cycle, so an entry that
    // lane 0 takes in the same cycle still counts as free for it.
    function automatic bit tracker_full(int lane, longint now);
      int held = 0;
      if (active.size() >= PD_TRK_ENTRIES) return 1;
      if (lane == 0) return 0;
      foreach (active[i]) held += int'(!(active[i].lane == 0 && active[i].alloc == now));
      return held >= PD_TRK_ENTRIES - 1;
    endfunction

    function automatic sf_entry entry_of_line(int lane, line_t line);
      foreach (active[i]) if (active[i].lane == lane && active[i].line == line) return active[i];
      return null;
    endfunction

    function automatic bit way_pending(int lane, int set, int way);
      foreach (active[i]) begin
        if (active[i].wr && active[i].lane == lane && active[i].set == set && active[i].way == way)
          return 1;
      end
      return 0;
    endfunction

    function automatic sf_entry allocate(int lane, line_t line, bit wr, int way,
                                         bit [PD_HOSTS-1:0] mask, longint now);
      sf_entry entry = new();
      entry.lane = lane;
      entry.line = line;
      entry.wr = wr;
      entry.set = set_of(line);
      entry.way = way;
      entry.mask = mask & ~in_reset;
      entry.sendset = '0;
      for (int h = 0; h < PD_HOSTS; h++) begin
        if (entry.mask[h] && space.snoopable(h, lane, line)) entry.sendset[h] = 1'b1;
      end
      entry.open = entry.sendset;
      entry.sent = '0;
      entry.id = -1;
      entry.alloc = now;
      entry.resolved = entry.open == 0 ? now : -1;
      entry.sweep = 0;
      active.push_back(entry);
      return entry;
    endfunction

    // one filter step; seq is the caller's request name, parked on the result
    function automatic decision_e decide(int seq, int lane, line_t line, int host, bit write,
                                         bit omh, int owner, bit acked, longint now,
                                         output sf_entry entry);
      int   set = set_of(line);
      int   key = set_key(lane, set);
      tag_t tag = tag_of(line);
      int   hit = -1;
      int   way;
      entry = entry_of_line(lane, line);
      if (entry != null) begin
        entry.waiters.push_back(seq);
        return DEC_PARK_ENTRY;
      end
      row_touch(key);
      for (int w = 0; w < PD_SF_WAYS; w++) begin
        if (pres[key][w] != 0 && tags[key][w] == tag) hit = w;
      end
      if (hit >= 0 && !in_reset[host] && (pres[key][hit] & ~in_reset) == 0) reset_record_hits++;

      // reads
      if (!write) begin
        if (hit >= 0) begin
          pres[key][hit][host] = 1'b1;
          plru_update(key, hit);
          return DEC_PASS;
        end
        way = -1;
        for (int w = PD_SF_WAYS - 1; w >= 0; w--) if (pres[key][w] == 0) way = w;
        if (way < 0) begin
          way = plru_way(key);
          if (way_pending(lane, set, way)) begin
            way = -1;
            for (int w = PD_SF_WAYS - 1; w >= 0; w--) if (!way_pending(lane, set, w)) way = w;
          end
          if (way < 0 || tracker_full(lane, now)) begin
            full_waiters.push_back(seq);
            full_parks++;
            return DEC_PARK_FULL;
          end
          void'(allocate(lane, line_of(tags[key][way], set), 0, way, pres[key][way], now));
          evictions++;
        end
        tags[key][way] = tag;
        pres[key][way] = '0;
        pres[key][way][host] = 1'b1;
        if (omh) pres[key][way][owner] = 1'b1;
        plru_update(key, way);
        return DEC_PASS;
      end

      // writes and partial writes
      if (hit >= 0) begin
        bit [PD_HOSTS-1:0] others = pres[key][hit] & ~(4'd1 << host) & ~in_reset;
        if (others == 0) begin
          pres[key][hit] = pres[key][hit] & (4'd1 << host);
          plru_update(key, hit);
          return DEC_PASS;
        end
        if (tracker_full(lane, now)) begin
          full_waiters.push_back(seq);
          full_parks++;
          return DEC_PARK_FULL;
        end
        entry = allocate(lane, line, 1, hit, others, now);
        pres[key][hit] = pres[key][hit] & (4'd1 << host);
        plru_update(key, hit);
        entry.waiters.push_back(seq);
        write_snoops++;
        return DEC_PARK_ENTRY;
      end
      if (omh && owner != host && !acked) begin
        if (tracker_full(lane, now)) begin
          full_waiters.push_back(seq);
          full_parks++;
          return DEC_PARK_FULL;
        end
        entry = allocate(lane, line, 1, -1, 4'd1 << owner, now);
        entry.waiters.push_back(seq);
        owner_snoops++;
        return DEC_PARK_ENTRY;
      end
      return DEC_PASS;
    endfunction

    // a host is no longer owed by an entry; returns 1 when the entry released
    function automatic bit resolve(sf_entry entry, int host, longint now);
      entry.open[host] = 1'b0;
      if (entry.open != 0 || entry.resolved >= 0) return 0;
      entry.resolved = now;
      return 1;
    endfunction

    function automatic void retire_entry(sf_entry entry);
      foreach (active[i]) begin
        if (active[i] == entry) begin
          active.delete(i);
          break;
        end
      end
      done.push_back(entry);
    endfunction

    function automatic bit holds(int lane, line_t line, int host);
      int key = set_key(lane, set_of(line));
      if (!tags.exists(key)) return 0;
      for (int w = 0; w < PD_SF_WAYS; w++) begin
        if (pres[key][w] != 0 && tags[key][w] == tag_of(line)) return pres[key][w][host];
      end
      return 0;
    endfunction

    // a sweep over every row of a lane, all at once: only for a quiet lane
    function automatic void walk(int lane, walk_e kind, logic [10:0] block,
                                 bit [PD_HOSTS-1:0] hosts, longint now);
      foreach (tags[key]) begin
        if (key / PD_SF_SETS != lane) continue;
        for (int w = 0; w < PD_SF_WAYS; w++) begin
          bit [PD_HOSTS-1:0] held = pres[key][w];
          bit in_block = held != 0 && tags[key][w][PD_SF_TAG_W-1-:11] == block;
          line_t line = line_of(tags[key][w], key % PD_SF_SETS);
          sf_entry entry;
          if (kind == WALK_BLOCK && in_block) begin
            entry = allocate(lane, line, 0, w, held, now);
            entry.sweep = 1;
            pres[key][w] = '0;
          end else if (kind == WALK_HOST && in_block && (held & hosts) != 0) begin
            entry = allocate(lane, line, (held & ~hosts) != 0, w, held & hosts, now);
            entry.sweep = 1;
            pres[key][w] = held & ~hosts;
          end
        end
      end
    endfunction

    // The presence clear of a port reset reaches one set at a time, and requests
    // of other hosts see the reset host's records until it does, so the clear
    // is applied set by set in the order the block's walk takes them.
    function automatic void clear_begin(bit [PD_HOSTS-1:0] hosts);
      for (int key = 0; key < PD_CHANS * PD_SF_SETS; key++) begin
        if (!clear_due.exists(key)) clear_due[key] = '0;
        clear_due[key] |= hosts;
      end
    endfunction

    // the port left reset, so the rest of its clear is skipped
    function automatic void clear_end(bit [PD_HOSTS-1:0] hosts);
      foreach (clear_due[key]) clear_due[key] &= ~hosts;
    endfunction

    // one clear step; returns the hosts it clears that were not due
    function automatic bit [PD_HOSTS-1:0] clear_step(int lane, int set, bit [PD_HOSTS-1:0] hosts);
      int key = set_key(lane, set);
      bit [PD_HOSTS-1:0] due = clear_due.exists(key) ? clear_due[key] : '0;
      if (tags.exists(key)) begin
        for (int w = 0; w < PD_SF_WAYS; w++) pres[key][w] = pres[key][w] & ~(hosts & due);
      end
      if (clear_due.exists(key)) clear_due[key] &= ~hosts;
      return hosts & ~due;
    endfunction

    function automatic int clear_left(bit [PD_HOSTS-1:0] hosts);
      int n = 0;
      foreach (clear_due[key]) n += int'((clear_due[key] & hosts) != 0);
      return n;
    endfunction

    function automatic int lines_in_set(int lane, int set);
      int key = set_key(lane, set);
      int n = 0;
      if (!tags.exists(key)) return 0;
      for (int w = 0; w < PD_SF_WAYS; w++) n += int'(pres[key][w] != 0);
      return n;
    endfunction

    // line that the next allocation in a full set would evict
    function automatic line_t victim_line(int lane, int set);
      int key = set_key(lane, set);
      row_touch(key);
      return line_of(tags[key][plru_way(key)], set);
    endfunction
  endclass

endpackage
