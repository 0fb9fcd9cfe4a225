package pd_dec_model_pkg;

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam longint unsigned Unit = 64'h1000_0000;
  localparam longint unsigned PoolUnits = 1024;
  localparam longint unsigned HpaUnits = 64'h100_0000;
  localparam longint unsigned Line = 64;
  localparam int HostCfgW = PD_DECS * PD_DCFG_W;
  localparam int DlimitW = PD_DCFG_W - PD_DCFG_DLIMIT_LSB;

  // xorshift64* so every seed gives the same run on any simulator
  class pd_rng;
    longint unsigned state;

    function new(longint unsigned seed);
      state = seed * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next();
      state = state ^ (state >> 12);
      state = state ^ (state << 25);
      state = state ^ (state >> 27);
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function longint unsigned below(longint unsigned n);
      return (n == 0) ? 0 : next() % n;
    endfunction

    function longint unsigned span(longint unsigned lo, longint unsigned hi);
      return lo + below(hi - lo + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function void shuffle(ref int unsigned list[$]);
      for (int i = list.size() - 1; i > 0; i--) begin
        int unsigned k = 32'(below(i + 1));
        int unsigned t = list[i];
        list[i] = list[k];
        list[k] = t;
      end
    endfunction
  endclass

  // check counts and the closing line
  class pd_tally;
    int passed = 0;
    int failed = 0;
    longint unsigned cycle = 0;

    function void fail(string msg);
      failed++;
      if (failed <= 20) $display("FAIL cycle %0d: %s", cycle, msg);
    endfunction

    function void check(bit cond, string msg);
      if (cond) passed++;
      else fail(msg);
    endfunction

    function void close();
      $display("%0d passed, %0d failed", passed, failed);
    endfunction
  endclass

  function automatic longint unsigned min_of(longint unsigned a, longint unsigned b);
    return (a < b) ? a : b;
  endfunction

  function automatic int unsigned ways_of(int unsigned code);
    case (code)
      PD_WAYS_1: return 1;
      PD_WAYS_2: return 2;
      PD_WAYS_4: return 4;
      PD_WAYS_8: return 8;
      PD_WAYS_3: return 3;
      PD_WAYS_6: return 6;
      PD_WAYS_12: return 12;
      default: return 0;
    endcase
  endfunction

  // one decoder as the registers describe it: sizes in 256 MB units
  class pd_decoder;
    bit en;
    int unsigned ways_code;
    int unsigned gran_code;
    int unsigned pos;
    longint unsigned base;
    longint unsigned size;
    longint unsigned dpa_base;

    function int unsigned ways();
      return ways_of(ways_code);
    endfunction

    function longint unsigned gran();
      return 64'd256 << gran_code;
    endfunction

    function longint unsigned hpa_lo();
      return base * Unit;
    endfunction

    function longint unsigned hpa_end();
      return (base + size * ways()) * Unit;
    endfunction

    function longint unsigned dpa_lo();
      return dpa_base * Unit;
    endfunction

    function longint unsigned dpa_end();
      return (dpa_base + size) * Unit;
    endfunction

    function longint unsigned hpa_chunks();
      return (hpa_end() - hpa_lo()) / gran();
    endfunction

    function longint unsigned dpa_chunks();
      return (dpa_end() - dpa_lo()) / gran();
    endfunction

    // committed form, with the limits the commit computes
    function logic [PD_DCFG_W-1:0] pack();
      logic [PD_DCFG_W-1:0] v;
      longint unsigned limit = base + size * ways();
      longint unsigned dlimit = dpa_base + size;
      v = '0;
      v[PD_DCFG_EN] = en;
      v[PD_DCFG_WAYS_LSB+:PD_WAYS_CODE_W] = ways_code[PD_WAYS_CODE_W-1:0];
      v[PD_DCFG_GRAN_LSB+:PD_GRAN_W] = gran_code[PD_GRAN_W-1:0];
      v[PD_DCFG_POS_LSB+:PD_POS_W] = pos[PD_POS_W-1:0];
      v[PD_DCFG_BASE_LSB+:PD_HPA_UNIT_W] = base[PD_HPA_UNIT_W-1:0];
      v[PD_DCFG_LIMIT_LSB+:PD_HPA_UNIT_W] = limit[PD_HPA_UNIT_W-1:0];
      v[PD_DCFG_DBASE_LSB+:PD_DPA_UNIT_W] = dpa_base[PD_DPA_UNIT_W-1:0];
      v[PD_DCFG_DLIMIT_LSB+:DlimitW] = dlimit[DlimitW-1:0];
      return v;
    endfunction

    // fields that a commit would accept, for a disabled decoder too
    function void scramble(pd_rng rng);
      ways_code = 32'(rng.below(7));
      gran_code = 32'(rng.below(7));
      pos = 32'(rng.below(ways()));
      size = rng.span(1, 64);
      base = rng.below(HpaUnits - size * ways());
      dpa_base = rng.below(PoolUnits - size);
    endfunction
  endclass

  // the four decoders of one host and the decode rules of the specification
  class pd_host_cfg;
    pd_decoder dec[PD_DECS];

    function new();
      foreach (dec[i]) begin
        dec[i] = new();
        dec[i].en = 0;
      end
    endfunction

    function logic [HostCfgW-1:0] pack();
      logic [HostCfgW-1:0] v;
      foreach (dec[i]) v[i*PD_DCFG_W+:PD_DCFG_W] = dec[i].pack();
      return v;
    endfunction

    // host byte address to dpa; 0 for a miss or a wrong position
    function bit forward(longint unsigned addr, output longint unsigned dpa);
      dpa = 0;
      foreach (dec[i]) begin
        if (dec[i].en && addr >= dec[i].hpa_lo() && addr < dec[i].hpa_end()) begin
          longint unsigned n = (addr - dec[i].hpa_lo()) / dec[i].gran();
          if (n % dec[i].ways() != dec[i].pos) return 0;
          dpa = dec[i].dpa_lo() + (n / dec[i].ways()) * dec[i].gran() + addr % dec[i].gran();
          return 1;
        end
      end
      return 0;
    endfunction

    // dpa back to the host byte address; 0 when no enabled decoder holds it
    function bit reverse(longint unsigned dpa, output longint unsigned addr);
      addr = 0;
      foreach (dec[i]) begin
        if (dec[i].en && dpa >= dec[i].dpa_lo() && dpa < dec[i].dpa_end()) begin
          longint unsigned c = (dpa - dec[i].dpa_lo()) / dec[i].gran();
          addr = dec[i].hpa_lo() + (c * dec[i].ways() + dec[i].pos) * dec[i].gran() +
              dpa % dec[i].gran();
          return 1;
        end
      end
      return 0;
    endfunction

    // decoder whose host range holds the address, or -1
    function int find(longint unsigned addr);
      foreach (dec[i]) begin
        if (dec[i].en && addr >= dec[i].hpa_lo() && addr < dec[i].hpa_end()) return i;
      end
      return -1;
    endfunction

    // a setting the commit accepts: no overlap in host address or dpa.
    // The forced fields (negative or zero when free) apply to the first enabled decoder,
    // whose index is returned.
    function int unsigned build(pd_rng rng, int unsigned count, bit fill_pool, bit at_top,
                                int ways_code = -1, int gran_code = -1, int pos = -1,
                                longint size = 0);
      int unsigned order[$];
      int unsigned dpa_order[$];
      longint unsigned dpa_slack;
      longint unsigned hpa_need;
      longint unsigned hpa_slack;
      longint unsigned cursor;
      longint unsigned gaps[$];
      longint unsigned gap_sum;

      foreach (dec[i]) begin
        dec[i].scramble(rng);
        dec[i].en = 0;
        order.push_back(i);
      end
      rng.shuffle(order);
      while (order.size() > count) void'(order.pop_back());

      // sizes and codes
      dpa_slack = PoolUnits;
      foreach (order[j]) begin
        pd_decoder dj = dec[order[j]];
        longint unsigned room = dpa_slack - (count - 1 - j);
        dj.en = 1;
        dj.ways_code = 32'(rng.below(7));
        dj.gran_code = 32'(rng.below(7));
        if (j == 0 && ways_code >= 0) dj.ways_code = ways_code;
        if (j == 0 && gran_code >= 0) dj.gran_code = gran_code;
        dj.pos = 32'(rng.below(dj.ways()));
        if (j == 0 && pos >= 0) dj.pos = pos;
        if (j == 0 && size > 0) dj.size = size;
        else if (fill_pool && j == count - 1) dj.size = rng.span((room + 1) / 2, room);
        else if (rng.chance(30)) dj.size = rng.span(1, room / (count - j));
        else dj.size = rng.span(1, (room < 4) ? room : 4);
        dpa_slack -= dj.size;
      end

      // dpa placement, in an order of its own; fill_pool ends the last range at the pool top
      dpa_order = order;
      rng.shuffle(dpa_order);
      gap_sum = 0;
      gaps.delete();
      foreach (dpa_order[j]) begin
        longint unsigned gap = rng.chance(40) ? 0 : rng.below(dpa_slack - gap_sum + 1);
        gaps.push_back(gap);
        gap_sum += gap;
      end
      if (fill_pool) gaps[0] += dpa_slack - gap_sum;
      cursor = 0;
      foreach (dpa_order[j]) begin
        dec[dpa_order[j]].dpa_base = cursor + gaps[j];
        cursor = dec[dpa_order[j]].dpa_base + dec[dpa_order[j]].size;
      end

      // host placement, adjacent ranges now and then; at_top ends at 2^52
      hpa_need = 0;
      foreach (order[j]) hpa_need += dec[order[j]].size * dec[order[j]].ways();
      hpa_slack = HpaUnits - hpa_need;
      gaps.delete();
      gap_sum = 0;
      foreach (order[j]) begin
        longint unsigned gap;
        if (j == 0) gap = 0;
        else if (rng.chance(40)) gap = 0;
        else gap = rng.below(1 + ((hpa_slack - gap_sum < 4096) ? hpa_slack - gap_sum : 4096));
        gaps.push_back(gap);
        gap_sum += gap;
      end
      if (at_top) gaps[0] = hpa_slack - gap_sum;
      else gaps[0] = rng.below(hpa_slack - gap_sum + 1);
      cursor = 0;
      foreach (order[j]) begin
        dec[order[j]].base = cursor + gaps[j];
        cursor = dec[order[j]].base + dec[order[j]].size * dec[order[j]].ways();
      end
      return order[0];
    endfunction

    function int unsigned pick_enabled(pd_rng rng);
      int unsigned live[$];
      foreach (dec[i]) if (dec[i].en) live.push_back(i);
      return live[rng.below(live.size())];
    endfunction
  endclass

endpackage
