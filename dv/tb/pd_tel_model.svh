// telemetry registers
localparam bit [15:0] R_TEL_CMD = 16'h0400;
localparam bit [15:0] R_TEL_STATUS = 16'h0404;
localparam bit [15:0] R_CM_THRESH = 16'h0408;
localparam bit [15:0] R_CM_DECAY_INT = 16'h040C;
localparam bit [15:0] R_CM_QUERY = 16'h0410;
localparam bit [15:0] R_CM_EST = 16'h0414;
localparam bit [15:0] R_TEL_HOST = 16'h0500;
localparam bit [15:0] R_HOT_PAGE = 16'h0600;

localparam int TEL_ROWS = PD_TEL_ROWS;
localparam int TEL_COLS = PD_TEL_LANES * PD_TEL_WORDS;
localparam int TEL_HOT = 4;
localparam int unsigned TEL_CMAX = 65535;

// per-host counters in register order
localparam int TC_RD = 0;
localparam int TC_WR = 1;
localparam int TC_PWR = 2;
localparam int TC_ERR = 3;
localparam int TC_POISON = 4;
localparam int TC_LINES = 5;
localparam int TC_HELD_PEAK = 6;
localparam int TC_HELD_SUST = 7;
localparam int TC_LAT_SUM = 8;
localparam int TC_LAT_MAX = 9;
localparam int TC_N = 10;

// a counter sees the events of a cycle four cycles later, and a launch comes two
// cycles after the port accepts a request when the ingress queue is empty
localparam int TEL_SNAP_LAG = 5;
localparam int TEL_LAUNCH = 2;

// cycles of counter history kept, and cycles an AXI request waits before the model counts it
localparam int TEL_HIST = 4096;
localparam int TEL_LAG = 40;

function automatic string tel_counter_name(int i);
  case (i)
    TC_RD: return "RD_CNT";
    TC_WR: return "WR_CNT";
    TC_PWR: return "PWR_CNT";
    TC_ERR: return "ERR_CNT";
    TC_POISON: return "POISON_CNT";
    TC_LINES: return "RD_LINES";
    TC_HELD_PEAK: return "PEAK_HELD";
    TC_HELD_SUST: return "SUST_HELD";
    TC_LAT_SUM: return "LAT_SUM";
    default: return "LAT_MAX";
  endcase
endfunction

function automatic int unsigned tel_sat(longint v);
  return v > longint'(TEL_CMAX) ? TEL_CMAX : int'(v);
endfunction

// count-min of both channels; each counter is held as a range, which stays a single value
// unless a clear or halving met traffic
class pd_tel_sketch;
  // verilog_format: off
  static bit [9:0] salt[4][25] = '{
      '{10'h2A6, 10'h3B9, 10'h1EA, 10'h3FB, 10'h0FF, 10'h0F9, 10'h21C, 10'h25B, 10'h27A, 10'h310, 10'h3FA, 10'h12B,
        10'h385, 10'h0CB, 10'h20E, 10'h13C, 10'h369, 10'h380, 10'h375, 10'h018, 10'h146, 10'h2C7, 10'h3EB, 10'h0A0,
        10'h271},
      '{10'h221, 10'h309, 10'h165, 10'h095, 10'h277, 10'h2AE, 10'h3B7, 10'h2D8, 10'h0AB, 10'h04E, 10'h2F6, 10'h08F,
        10'h11D, 10'h118, 10'h0D2, 10'h0B5, 10'h233, 10'h1D4, 10'h2AF, 10'h116, 10'h29D, 10'h069, 10'h081, 10'h0D8,
        10'h1E8},
      '{10'h250, 10'h031, 10'h390, 10'h156, 10'h313, 10'h139, 10'h104, 10'h1CA, 10'h3CD, 10'h323, 10'h091, 10'h26D,
        10'h19A, 10'h296, 10'h037, 10'h0ED, 10'h2F6, 10'h361, 10'h371, 10'h1CE, 10'h151, 10'h112, 10'h146, 10'h12A,
        10'h0F5},
      '{10'h3C6, 10'h08A, 10'h187, 10'h075, 10'h34B, 10'h209, 10'h139, 10'h066, 10'h03B, 10'h3EC, 10'h1D8, 10'h2DF,
        10'h243, 10'h10A, 10'h29A, 10'h2F4, 10'h2C8, 10'h1EA, 10'h2BB, 10'h32B, 10'h3A1, 10'h0B8, 10'h225, 10'h019,
        10'h149}
  };
  // verilog_format: on

  int unsigned lo[CHANS][TEL_ROWS][TEL_COLS];
  int unsigned hi[CHANS][TEL_ROWS][TEL_COLS];
  int unsigned during[CHANS][TEL_ROWS][TEL_COLS];
  bit walking;
  bit walk_decay;
  longint walk_updates;

  // true counts per page since the last clear that met no traffic, while no halving has run
  longint count[bit [25:0]];
  bit counts_valid = 1;
  longint n_updates;

  function new();
    reset();
  endfunction

  static function bit [9:0] index(int r, bit [24:0] page);
    bit [9:0] v = 0;
    for (int j = 0; j < 25; j++) if (page[j]) v ^= salt[r][j];
    return 10'(v % TEL_COLS);
  endfunction

  function void reset();
    for (int c = 0; c < CHANS; c++)
      for (int r = 0; r < TEL_ROWS; r++)
        for (int i = 0; i < TEL_COLS; i++) begin
          lo[c][r][i] = 0;
          hi[c][r][i] = 0;
          during[c][r][i] = 0;
        end
    walking = 0;
    count.delete();
    counts_valid = 1;
  endfunction

  function void update(int c, bit [24:0] page);
    n_updates++;
    if (count.exists({1'(c), page})) count[{1'(c), page}]++;
    else count[{1'(c), page}] = 1;
    for (int r = 0; r < TEL_ROWS; r++) begin
      int i = int'(index(r, page));
      if (walking) during[c][r][i]++;
      else begin
        lo[c][r][i] = tel_sat(longint'(lo[c][r][i]) + 1);
        hi[c][r][i] = tel_sat(longint'(hi[c][r][i]) + 1);
      end
    end
    if (walking) walk_updates++;
  endfunction

  function void walk_open(bit decay);
    walking = 1;
    walk_decay = decay;
    walk_updates = 0;
    for (int c = 0; c < CHANS; c++)
    for (int r = 0; r < TEL_ROWS; r++) for (int i = 0; i < TEL_COLS; i++) during[c][r][i] = 0;
  endfunction

  // An update that met the operation was counted either before it or after it, so the
  // counter ends between the two orders.
  function void walk_close();
    for (int c = 0; c < CHANS; c++)
      for (int r = 0; r < TEL_ROWS; r++)
        for (int i = 0; i < TEL_COLS; i++) begin
          longint w = during[c][r][i];
          if (walk_decay) begin
            lo[c][r][i] = tel_sat(longint'(lo[c][r][i]) + w) >> 1;
            hi[c][r][i] = tel_sat(longint'(hi[c][r][i] >> 1) + w);
          end else begin
            lo[c][r][i] = 0;
            hi[c][r][i] = tel_sat(w);
          end
        end
    if (walk_decay) counts_valid = 0;
    else begin
      count.delete();
      counts_valid = walk_updates == 0;
    end
    walking = 0;
  endfunction

  // range of the estimate of a page now; a running clear or halving counts as finished
  function void bounds(int c, bit [24:0] page, output int unsigned est_lo, output int unsigned est_hi);
    est_lo = TEL_CMAX;
    est_hi = TEL_CMAX;
    for (int r = 0; r < TEL_ROWS; r++) begin
      int i = int'(index(r, page));
      int unsigned l = lo[c][r][i];
      int unsigned h = hi[c][r][i];
      if (walking) begin
        longint w = during[c][r][i];
        l = walk_decay ? tel_sat(longint'(l) + w) >> 1 : 0;
        h = walk_decay ? tel_sat(longint'(h >> 1) + w) : tel_sat(w);
      end
      if (l < est_lo) est_lo = l;
      if (h < est_hi) est_hi = h;
    end
  endfunction

  // range of one row's counter of a page now, with a running operation as finished
  function void row_bounds(int c, bit [24:0] page, int r, output int unsigned l, output int unsigned h);
    int i = int'(index(r, page));
    l = lo[c][r][i];
    h = hi[c][r][i];
    if (walking) begin
      longint w = during[c][r][i];
      l = walk_decay ? tel_sat(longint'(l) + w) >> 1 : 0;
      h = walk_decay ? tel_sat(longint'(h >> 1) + w) : tel_sat(w);
    end
  endfunction

  function longint true_count(int c, bit [24:0] page);
    return count.exists({1'(c), page}) ? count[{1'(c), page}] : 0;
  endfunction

  // counters rebuilt from the true counts, a second computation of the same state
  function int rebuild_check();
    int bad = 0;
    longint sum[CHANS][TEL_ROWS][TEL_COLS];
    bit [25:0] k;
    if (!counts_valid || walking) return 0;
    if (count.first(k))
      do for (int r = 0; r < TEL_ROWS; r++) sum[k[25]][r][index(r, k[24:0])] += count[k]; while (count.next(k));
    for (int c = 0; c < CHANS; c++)
      for (int r = 0; r < TEL_ROWS; r++)
        for (int i = 0; i < TEL_COLS; i++) if (lo[c][r][i] != tel_sat(sum[c][r][i]) || hi[c][r][i] != lo[c][r][i]) bad++;
    return bad;
  endfunction
endclass

// hot-page list of one channel
class pd_tel_hot;
  bit valid[TEL_HOT];
  bit [24:0] page[TEL_HOT];
  int unsigned est[TEL_HOT];

  function void clear();
    for (int i = 0; i < TEL_HOT; i++) begin
      valid[i] = 0;
      page[i]  = 0;
      est[i]   = 0;
    end
  endfunction

  function void halve();
    for (int i = 0; i < TEL_HOT; i++) est[i] = est[i] >> 1;
  endfunction

  function void update(bit [24:0] p, int unsigned e, int unsigned thr);
    int low = -1;
    if (thr == 0 || e < thr) return;
    for (int i = 0; i < TEL_HOT; i++)
      if (valid[i] && page[i] == p) begin
        est[i] = e;
        return;
      end
    for (int i = 0; i < TEL_HOT; i++)
      if (!valid[i]) begin
        valid[i] = 1;
        page[i]  = p;
        est[i]   = e;
        return;
      end
    for (int i = 0; i < TEL_HOT; i++) if (low < 0 || est[i] < est[low]) low = i;
    if (e > est[low]) begin
      page[low] = p;
      est[low]  = e;
    end
  endfunction
endclass

// telemetry as seen at the ports, fed by its own monitor of the host ports, AXI and APB
class pd_tel_model;
  virtual pd_top_if vif;
  pd_env env;
  pd_tel_sketch sketch;
  pd_tel_hot hot[CHANS];
  bit enable = 1;
  longint now;

  // totals over the run from port events, and their history by cycle
  longint total[HOSTS][TC_N];
  longint hist[TEL_HIST][HOSTS][TC_N];

  // reads in flight by host and tag: cycle accepted at the port
  longint rd_sent[HOSTS][int];

  // data completions with a latency: cycle at the port and latency from launch
  longint dc_cycle[HOSTS][$];
  int dc_lat[HOSTS][$];

  // last cycle in which each regulator of a host was on
  longint peak_on_cycle[HOSTS];
  longint sust_on_cycle[HOSTS];

  // A request leaves the filter at most this many cycles before its AXI handshake
  // when memory does not stall, which bounds the cycles in which a clear, halving or
  // query may or may not include it.
  int axi_slack = 64;

  // AXI requests wait here so that a clear or halving found a few cycles later still
  // claims the ones it may have met
  longint ev_cycle[$];
  int ev_chan[$];
  bit [24:0] ev_page[$];
  bit ev_write[$];
  longint n_axi[CHANS];
  longint n_axi_wr[CHANS];

  // clears and halvings: requests on AXI from open_at to close_at may fall on either side
  longint op_open[$];
  longint op_close[$];
  bit op_decay[$];
  longint win_close;
  bit win_events[CHANS];

  // hot lists are modelled exactly while every counter is exact and each channel's
  // requests reach AXI in the order they were counted (reads only)
  int unsigned thr;
  bit hot_known[CHANS];

  // operations and snapshots seen on APB (PREADY cycle)
  longint cmd_cycle[$];
  bit [2:0] cmd_bits[$];
  longint snap_cycle[$];
  longint decay_int_cycle = -1;
  bit [31:0] decay_int;

  // Queries read under traffic are checked as the model passes them. The estimate
  // must not be below the model at cycle from, and must not be above each row's
  // counter at cycle to plus one for every request on that counter that reaches
  // AXI within axi_slack after it. Clears and halvings only lower counters, so
  // that bound holds whatever starts later.
  int lq_chan[$];
  bit [24:0] lq_page[$];
  longint lq_from[$];
  longint lq_to[$];
  int unsigned lq_est[$];
  int unsigned lq_lo[$];
  bit lq_lo_set[$];
  bit lq_hi_set[$];
  bit lq_no_hi[$];
  bit [TEL_ROWS-1:0][16:0] lq_hi[$];
  longint processed_to = -1;
  int n_live_checked;
  int n_live_no_lo;
  int n_live_no_hi;

  // cycles in which a channel took no request at AXI while watched
  bit watch_idle;
  longint watched;
  longint idle_cycles[CHANS][$];

  function new(virtual pd_top_if top_if, pd_env environment);
    vif = top_if;
    env = environment;
    sketch   = new();
    for (int c = 0; c < CHANS; c++) begin
      hot[c] = new();
      hot[c].clear();
      hot_known[c] = 1;
    end
    for (int h = 0; h < HOSTS; h++) begin
      for (int i = 0; i < TC_N; i++) total[h][i] = 0;
      peak_on_cycle[h] = -1;
      sust_on_cycle[h] = -1;
    end
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      #2;
      if (enable) sample ();
    end
  endtask

  function void sample ();
    now = env.now;
    if (vif.rst_n !== 1'b1) begin
      for (int h = 0; h < HOSTS; h++) rd_sent[h].delete();
      keep_history();
      return;
    end
    for (int h = 0; h < HOSTS; h++) sample_host(h);
    for (int c = 0; c < CHANS; c++) begin
      bit took = 0;
      if (vif.axi_arvalid[c] && vif.axi_arready[c]) begin
        axi_request(c, vif.axi_araddr[c*40+:40], 0);
        took = 1;
      end
      if (vif.axi_awvalid[c] && vif.axi_awready[c]) begin
        axi_request(c, vif.axi_awaddr[c*40+:40], 1);
        took = 1;
      end
      if (watch_idle && !took) idle_cycles[c].push_back(now);
    end
    if (watch_idle) watched++;
    for (int h = 0; h < HOSTS; h++) begin
      if (env.peak_int[h] != 0) peak_on_cycle[h] = now;
      if (env.sust_int[h] != 0) sust_on_cycle[h] = now;
    end
    if (vif.apb_psel && vif.apb_penable && vif.apb_pready === 1'b1 && vif.apb_pwrite && !vif.apb_pslverr)
      apb_write(vif.apb_paddr, vif.apb_pwdata, vif.apb_pstrb);
    keep_history();
    process(now - TEL_LAG);
  endfunction

  function void sample_host(int h);
    if (vif.host_ready[h] !== 1'b1) begin
      rd_sent[h].delete();
      return;
    end

    // requests at the port
    if (vif.host_req_vld[h]) begin
      case (vif.host_req_op[h*2+:2])
        OP_RD: begin
          total[h][TC_RD]++;
          rd_sent[h][int'(vif.host_req_tag[h*16+:16])] = now;
        end
        OP_WR:   total[h][TC_WR]++;
        OP_PWR:  total[h][TC_PWR]++;
        default: ;
      endcase
    end

    // completions at the port
    if (vif.host_ndc_vld[h]) begin
      if (vif.host_ndc_status[h*2+:2] != ST_OK) total[h][TC_ERR]++;
      rd_sent[h].delete(int'(vif.host_ndc_tag[h*16+:16]));
    end
    if (vif.host_dc_vld[h]) begin
      int tag = int'(vif.host_dc_tag[h*16+:16]);
      total[h][TC_LINES]++;
      if (vif.host_dc_poison[h]) total[h][TC_POISON]++;
      if (rd_sent[h].exists(tag)) begin
        int lat = int'(now - rd_sent[h][tag]) - TEL_LAUNCH;
        total[h][TC_LAT_SUM] += lat;
        if (lat > total[h][TC_LAT_MAX]) total[h][TC_LAT_MAX] = lat;
        dc_cycle[h].push_back(now);
        dc_lat[h].push_back(lat);
        rd_sent[h].delete(tag);
      end else pd_log::err($sformatf("telemetry monitor: host%0d data completion tag %h with no read sent", h, tag));
    end
  endfunction

  function void apb_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    if (addr == R_TEL_CMD && strb[0]) begin
      cmd_cycle.push_back(now);
      cmd_bits.push_back(data[2:0]);
      if (data[1] || data[2]) add_op(now - 2, now - 3 + axi_slack, !data[1]);
      if (data[0]) snap_cycle.push_back(now);
    end
    if (addr == R_CM_THRESH) begin
      process(now);
      if (strb[0]) thr[7:0] = data[7:0];
      if (strb[1]) thr[15:8] = data[15:8];
    end
    if (addr == R_CM_DECAY_INT) begin
      for (int b = 0; b < 4; b++) if (strb[b]) decay_int[8*b+:8] = data[8*b+:8];
      decay_int_cycle = now;
    end
  endfunction

  // a clear or halving whose start is known to lie in a range of cycles
  function void add_op(longint open_at, longint close_at, bit decay);
    op_open.push_back(open_at);
    op_close.push_back(close_at);
    op_decay.push_back(decay);
  endfunction

  function void axi_request(int c, bit [39:0] addr, bit write);
    ev_cycle.push_back(now);
    ev_chan.push_back(c);
    ev_page.push_back(addr[36:12]);
    ev_write.push_back(write);
  endfunction

  // apply every AXI request up to cycle t, opening and closing operation windows on the way
  function void process(longint t);
    while (ev_cycle.size() != 0 && ev_cycle[0] <= t) begin
      settle_queries(ev_cycle[0]);
      step_ops(ev_cycle[0]);
      query_hits(ev_cycle[0], ev_chan[0], ev_page[0]);
      apply(ev_chan[0], ev_page[0], ev_write[0]);
      void'(ev_cycle.pop_front());
      void'(ev_chan.pop_front());
      void'(ev_page.pop_front());
      void'(ev_write.pop_front());
    end
    settle_queries(t + 1);
    step_ops(t);
    if (t > processed_to) processed_to = t;
  endfunction

  // an estimate read under traffic; the model has not yet passed its cycles unless it is late
  function void add_query(int c, bit [24:0] page, longint from, longint to, int unsigned est, bit no_hi = 0);
    lq_chan.push_back(c);
    lq_page.push_back(page);
    lq_from.push_back(from);
    lq_to.push_back(to);
    lq_est.push_back(est);
    lq_lo.push_back(0);
    lq_lo_set.push_back(from <= processed_to);
    lq_hi_set.push_back(to <= processed_to);
    lq_no_hi.push_back(no_hi || to <= processed_to);
    lq_hi.push_back({TEL_ROWS{17'(TEL_CMAX)}});
    if (from <= processed_to) n_live_no_lo++;
  endfunction

  // a clear or halving that may have started after queries answered from cycle t on
  function void no_hi_from(longint t);
    foreach (lq_to[i]) if (lq_to[i] >= t) lq_no_hi[i] = 1;
  endfunction

  // lower bounds before the first request at or after a query's cycle, row counters at its
  // end, and the check once its slack has passed; requests come in cycle order
  function void settle_queries(longint e);
    foreach (lq_chan[i]) begin
      if (!lq_lo_set[i] && lq_from[i] < e) begin
        int unsigned h;
        step_ops(lq_from[i]);
        bounds(lq_chan[i], lq_page[i], lq_lo[i], h);
        lq_lo_set[i] = 1;
      end
      if (!lq_hi_set[i] && lq_to[i] < e) begin
        step_ops(lq_to[i]);
        for (int r = 0; r < TEL_ROWS; r++) begin
          int unsigned l, h;
          sketch.row_bounds(lq_chan[i], lq_page[i], r, l, h);
          lq_hi[i][r] = 17'(h);
        end
        lq_hi_set[i] = 1;
      end
    end
    while (lq_chan.size() != 0 && lq_hi_set[0] && lq_to[0] + axi_slack < e) begin
      int unsigned h = TEL_CMAX;
      for (int r = 0; r < TEL_ROWS; r++) if (int'(lq_hi[0][r]) < h) h = lq_hi[0][r];
      if (lq_est[0] < lq_lo[0])
        pd_log::err($sformatf(
                    "channel %0d page %h read at cycle %0d: estimate %0d below the model's %0d",
                    lq_chan[0],
                    lq_page[0],
                    lq_to[0],
                    lq_est[0],
                    lq_lo[0]
                    ));
      else if (!lq_no_hi[0] && lq_est[0] > h)
        pd_log::err($sformatf(
                    "channel %0d page %h read at cycle %0d: estimate %0d above the model's %0d",
                    lq_chan[0],
                    lq_page[0],
                    lq_to[0],
                    lq_est[0],
                    h
                    ));
      else pd_log::ok();
      n_live_checked++;
      if (lq_no_hi[0]) n_live_no_hi++;
      void'(lq_chan.pop_front());
      void'(lq_page.pop_front());
      void'(lq_from.pop_front());
      void'(lq_to.pop_front());
      void'(lq_est.pop_front());
      void'(lq_lo.pop_front());
      void'(lq_lo_set.pop_front());
      void'(lq_hi_set.pop_front());
      void'(lq_no_hi.pop_front());
      void'(lq_hi.pop_front());
    end
  endfunction

  // a request within a query's slack adds at most one to each row counter it hits
  function void query_hits(longint e, int c, bit [24:0] page);
    foreach (lq_chan[i])
    if (lq_hi_set[i] && lq_chan[i] == c && e <= lq_to[i] + axi_slack)
      for (int r = 0; r < TEL_ROWS; r++)
      if (pd_tel_sketch::index(r, page) == pd_tel_sketch::index(r, lq_page[i]) && lq_hi[i][r] < TEL_CMAX)
        lq_hi[i][r] = lq_hi[i][r] + 17'd1;
  endfunction

  function void bounds(int c, bit [24:0] page, output int unsigned l, output int unsigned h);
    sketch.bounds(c, page, l, h);
  endfunction

  function void step_ops(longint t);
    forever begin
      if (sketch.walking && t > win_close) begin
        sketch.walk_close();
        for (int c = 0; c < CHANS; c++) begin
          if (sketch.walk_decay) hot[c].halve();
          else begin
            hot[c].clear();
            if (!win_events[c]) hot_known[c] = 1;
          end
        end
      end else if (!sketch.walking && op_open.size() != 0 && op_open[0] <= t) begin
        sketch.walk_open(op_decay[0]);
        win_close  = op_close[0];
        win_events = '{0, 0};
        void'(op_open.pop_front());
        void'(op_close.pop_front());
        void'(op_decay.pop_front());
      end else break;
    end
  endfunction

  function void apply(int c, bit [24:0] page, bit write);
    int unsigned l, h;
    n_axi[c]++;
    if (write) begin
      n_axi_wr[c]++;
      hot_known[c] = 0;
    end
    sketch.update(c, page);
    if (sketch.walking) begin
      win_events[c] = 1;
      hot_known[c]  = 0;
      return;
    end
    sketch.bounds(c, page, l, h);
    if (l != h) hot_known[c] = 0;
    if (hot_known[c]) hot[c].update(page, l, thr);
  endfunction

  function void keep_history();
    for (int h = 0; h < HOSTS; h++) for (int i = 0; i < TC_N; i++) hist[now%TEL_HIST][h][i] = total[h][i];
  endfunction

  // totals as they were at the end of cycle t, within the kept history
  function longint total_at(int h, int i, longint t);
    if (t >= now) return total[h][i];
    if (t < 0) return 0;
    if (now - t >= TEL_HIST) begin
      pd_log::err($sformatf("telemetry model: cycle %0d is past the kept history", t));
      return 0;
    end
    return hist[t%TEL_HIST][h][i];
  endfunction

  // largest latency of the data completions at the port in cycles from..to
  function int lat_max_in(int h, longint from, longint to);
    int m = 0;
    foreach (dc_cycle[h][i]) if (dc_cycle[h][i] >= from && dc_cycle[h][i] <= to && dc_lat[h][i] > m) m = dc_lat[h][i];
    return m;
  endfunction

  function int lat_min_in(int h, longint from, longint to);
    int m = -1;
    foreach (dc_cycle[h][i])
      if (dc_cycle[h][i] >= from && dc_cycle[h][i] <= to && (m < 0 || dc_lat[h][i] < m)) m = dc_lat[h][i];
    return m;
  endfunction
endclass
