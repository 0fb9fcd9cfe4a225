// Bench functions and tasks are kept out of line, because inlining each call
// site multiplied the generated code and made the build take most of an hour.
// Functions that drive the DUT ports stay inline so the scheduler sees their
// writes, and the rest read and write the bench state directly.
/* verilator lint_off IMPURE */
module tb_pd_sf;

  import pd_sf_ref_pkg::*;

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam int LANES = PD_CHANS;
  localparam int HOSTS = PD_HOSTS;
  localparam int PIPES = PD_SF_XLT_PIPES;
  localparam longint WATCHDOG_CYCLES = 3_000_000;
  localparam int SWEEP_CYCLES = 2_100;
  localparam int DRAIN_CYCLES = 20_000;
  localparam int TIMEOUT_SLACK = 4;
  localparam int RELEASE_WINDOW = 400;
  localparam int MODEL_TRK_LIMIT = PD_TRK_ENTRIES * 5 / 8;
  localparam int CREDIT_CAP = 6;
  localparam int REQ_IDS = 1 << PD_TRK_W;

  localparam int ST_HAZ = 0;
  localparam int ST_SF = 1;
  localparam int ST_MEM = 2;
  localparam int ST_DONE = 3;

  localparam int PARK_NONE = 0;
  localparam int PARK_ENTRY = 1;
  localparam int PARK_FULL = 2;

  localparam int RESP_NONE = 0;
  localparam int RESP_GOOD = 1;
  localparam int RESP_BAD = 2;
  localparam int RESP_EITHER = 3;

  localparam logic [10:0] BLK_PLAIN = 11'h013;
  localparam logic [10:0] BLK_OMH = 11'h2a7;
  localparam logic [10:0] BLK_LOSSY = 11'h155;
  localparam logic [10:0] BLK_PART = 11'h3c9;

  typedef struct {
    int         seq;
    int         lane;
    int         host;
    bit         bg;
    logic [2:0] op;
    bit         write;
    bit         shared;
    bit         omh;
    int         owner;
    line_t      line;
    desc_t      desc;
    int         hidx;
    int         state;
    longint     arr;
    longint     iss;
    longint     ret;
    bit         snooped;
    bit         acked;
    int         park;
    bit         first_pass;
    bit         idle_arrival;
  } req_t;

  typedef struct {
    int          id;
    logic [45:0] hline;
    int          lane;
    line_t       line;
    longint      sent;
    longint      due;
    bit          to_maybe;
    bit          to_late;
    bit          late_bad;
  } snoop_t;

  typedef struct {
    longint      due;
    logic [10:0] block;
  } rev_t;

  typedef struct {
    longint      due;
    bit          hit;
    logic [45:0] hline;
  } xlt_t;

  typedef struct {
    int     seq;
    longint due;
  } mem_t;

  // ports
  logic                         clk;
  logic                         rst_n;
  logic [            LANES-1:0] haz_nxt_vld;
  logic [            LANES-1:0] haz_nxt_shared;
  logic [ LANES*PD_CLINE_W-1:0] haz_nxt_line;
  logic [            LANES-1:0] haz_iss_vld;
  logic [    LANES*PD_LD_W-1:0] haz_iss_desc;
  logic [   LANES*PD_HAZ_W-1:0] haz_iss_hidx;
  logic [            LANES-1:0] sf_stop;
  logic [            LANES-1:0] sf_iss_vld;
  logic [    LANES*PD_LD_W-1:0] sf_iss_desc;
  logic [   LANES*PD_HAZ_W-1:0] sf_iss_hidx;
  logic [            LANES-1:0] mem_stop;
  logic [            LANES-1:0] sf_pass_vld;
  logic [   LANES*PD_SRC_W-1:0] sf_pass_src;
  logic [            HOSTS-1:0] sf_snp_vld;
  logic [HOSTS*PD_SNP_ID_W-1:0] sf_snp_id;
  logic [ HOSTS*PD_HLINE_W-1:0] sf_snp_line;
  logic [            HOSTS-1:0] sf_snp_take;
  logic [            HOSTS-1:0] hin_snp_cdt_ok;
  logic [            HOSTS-1:0] hin_port_rst;
  logic [            HOSTS-1:0] port_rst_n;
  logic [            HOSTS-1:0] host_ready;
  logic [            HOSTS-1:0] hin_srsp_vld;
  logic [HOSTS*PD_SNP_ID_W-1:0] hin_srsp_id;
  logic [            HOSTS-1:0] sf_srsp_bad;
  logic [HOSTS*PD_SNP_ID_W-1:0] sf_srsp_bad_id;
  logic [            PIPES-1:0] sf_rev_req;
  logic [   PIPES*PD_BLK_W-1:0] sf_rev_addr;
  logic [            PIPES-1:0] map_rev_gnt;
  logic [   PIPES*PD_REV_W-1:0] map_rev_rdata;
  logic [            PIPES-1:0] sf_xlt_vld;
  logic [  PIPES*PD_HOST_W-1:0] sf_xlt_host;
  logic [ PIPES*PD_PLINE_W-1:0] sf_xlt_dpa_line;
  logic [            PIPES-1:0] dec_xlt_vld;
  logic [            PIPES-1:0] dec_xlt_hit;
  logic [ PIPES*PD_HLINE_W-1:0] dec_xlt_line;
  logic [        PD_GRAN_W-1:0] csr_chan_gran;
  logic [     PD_SF_TICK_W-1:0] csr_sf_tick;
  logic                         sf_to_vld;
  logic [            HOSTS-1:0] sf_to_hosts;
  logic [        PD_TRK_ID_W:0] sf_trk_count;
  logic                         rcfg_sw_vld;
  logic [         PD_BLK_W-1:0] rcfg_sw_block;
  logic                         rcfg_sw_host_only;
  logic [        PD_HOST_W-1:0] rcfg_sw_host;
  logic                         sf_sw_busy;
  logic                         sf_sw_done;

  pd_sf u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .haz_nxt_vld      (haz_nxt_vld),
      .haz_nxt_shared   (haz_nxt_shared),
      .haz_nxt_line     (haz_nxt_line),
      .haz_iss_vld      (haz_iss_vld),
      .haz_iss_desc     (haz_iss_desc),
      .haz_iss_hidx     (haz_iss_hidx),
      .sf_stop          (sf_stop),
      .sf_iss_vld       (sf_iss_vld),
      .sf_iss_desc      (sf_iss_desc),
      .sf_iss_hidx      (sf_iss_hidx),
      .mem_stop         (mem_stop),
      .sf_pass_vld      (sf_pass_vld),
      .sf_pass_src      (sf_pass_src),
      .sf_snp_vld       (sf_snp_vld),
      .sf_snp_id        (sf_snp_id),
      .sf_snp_line      (sf_snp_line),
      .sf_snp_take      (sf_snp_take),
      .hin_snp_cdt_ok   (hin_snp_cdt_ok),
      .hin_port_rst     (hin_port_rst),
      .host_ready       (host_ready),
      .hin_srsp_vld     (hin_srsp_vld),
      .hin_srsp_id      (hin_srsp_id),
      .sf_srsp_bad      (sf_srsp_bad),
      .sf_srsp_bad_id   (sf_srsp_bad_id),
      .sf_rev_req       (sf_rev_req),
      .sf_rev_addr      (sf_rev_addr),
      .map_rev_gnt      (map_rev_gnt),
      .map_rev_rdata    (map_rev_rdata),
      .sf_xlt_vld       (sf_xlt_vld),
      .sf_xlt_host      (sf_xlt_host),
      .sf_xlt_dpa_line  (sf_xlt_dpa_line),
      .dec_xlt_vld      (dec_xlt_vld),
      .dec_xlt_hit      (dec_xlt_hit),
      .dec_xlt_line     (dec_xlt_line),
      .csr_chan_gran    (csr_chan_gran),
      .csr_sf_tick      (csr_sf_tick),
      .sf_to_vld        (sf_to_vld),
      .sf_to_hosts      (sf_to_hosts),
      .sf_trk_count     (sf_trk_count),
      .rcfg_sw_vld      (rcfg_sw_vld),
      .rcfg_sw_block    (rcfg_sw_block),
      .rcfg_sw_host_only(rcfg_sw_host_only),
      .rcfg_sw_host     (rcfg_sw_host),
      .sf_sw_busy       (sf_sw_busy),
      .sf_sw_done       (sf_sw_done)
  );

  // filter rows as written, for comparison with the reference at quiet times
  logic [PD_SF_ROW_W-1:0] dut_rows[LANES][PD_SF_SETS];

  always @(posedge clk) begin
    if (u_dut.g_lane[0].u_lane.u_filter.we)
      dut_rows[0][u_dut.g_lane[0].u_lane.u_filter.waddr] <= u_dut.g_lane[0].u_lane.u_filter.wdata;
    if (u_dut.g_lane[1].u_lane.u_filter.we)
      dut_rows[1][u_dut.g_lane[1].u_lane.u_filter.waddr] <= u_dut.g_lane[1].u_lane.u_filter.wdata;
  end

  initial clk = 1'b0;
  always #1 clk = !clk;

  // bench state
  longint cycle;
  longint total_cycles;
  bit stop_hist[LANES][1024];
  longint to_cycle;
  logic [HOSTS-1:0] to_hosts_seen;
  int snoop_count[longint];
  int force_id[HOSTS];
  typedef struct {
    int     host;
    int     id;
    longint seen;
  } suspect_t;
  suspect_t suspect[$];
  bit ids_seen[HOSTS][int];
  int passed;
  int failed;
  string phase;
  sf_space space;
  sf_filter model;
  bit exact;
  bit set_serial;

  req_t reqs[int];
  int key_seq[int];
  int rid_next[PD_REQS];
  int verbose;
  int next_seq;
  int hq[LANES][$];
  int line_busy[longint];
  int set_busy[int];
  bit hidx_used[LANES][int];
  int resv[LANES];
  int in_sf[LANES];
  bit plan_vld[LANES];
  int plan_seq[LANES];
  int stop_cnt[LANES];
  int stop_slack[LANES];
  bit stop_armed[LANES];
  bit full_slack;
  int haz_rate[LANES];
  int nxt_noise_pct;
  mem_t mem_q[LANES][$];
  int mem_min;
  int mem_max;
  int mem_stop_pct;
  bit iss_d1[LANES];
  logic [2:0] iss_src_d1[LANES];
  int private_due[LANES][$];
  int shared_due[longint];

  // pd_hin closes the port with the synchronized reset, a cycle before hin_port_rst
  assign host_ready = port_rst_n & ~hin_port_rst;

  // hosts
  int credits[HOSTS];
  int credit_pct[HOSTS];
  int resp_min[HOSTS];
  int resp_max[HOSTS];
  int silent_pct[HOSTS];
  int bad_pct[HOSTS];
  bit withhold[HOSTS];
  bit rst_req[HOSTS];
  bit take_d1[HOSTS];
  bit crossed[HOSTS];
  snoop_t outst[HOSTS][int];
  int resp_cur_kind[HOSTS];
  int resp_cur_id[HOSTS];
  int resp_prev_kind[HOSTS];
  int resp_prev_id[HOSTS];
  longint last_to[HOSTS];
  longint rst_rise[HOSTS];
  longint holds[HOSTS][longint];
  int pend_rd[HOSTS][longint];
  bit [HOSTS-1:0] may_pres[longint];
  longint last_ack[longint];

  // reverse table and translation, per pipe
  logic [PIPES-1:0] rev_busy;
  rev_t rev_q[PIPES][$];
  xlt_t xlt_q[PIPES][$];

  // counts of events the tests must reach
  int n_private_fast;
  int n_private_late;
  int n_shared_fast;
  int n_evict;
  int n_snoops;
  int n_bad;
  int n_timeouts;
  int n_block_ack_xlt;
  int n_full64;
  int n_parked_write;
  int n_idle_checks;
  int n_sweeps;
  int n_walk_blocked;
  int walk_blocked_lane[LANES];
  int n_snp_held;
  int n_snp_held_first;
  int n_crossed;
  int snp_seen[HOSTS];
  int n_xlt_start[PIPES];
  int n_xlt_two;
  bit random_run;

  // sweep in progress, as the bench started it
  bit sweep_on;
  bit sweep_done_seen;
  logic [10:0] sweep_block;
  bit [HOSTS-1:0] sweep_hosts;
  longint sweep_start;
  longint sweep_done_cycle;
  longint sweep_foreign_write[longint];
  bit sweep_beside[longint];

  function automatic void check(bit ok, string what);
    // verilator no_inline_task
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 300) $display("ERROR %s cycle %0d: %s", phase, cycle, what);
    end
  endfunction

  // address and descriptor helpers
  function automatic line_t block_line(int lane, logic [10:0] block, logic [20:0] offset);
    // verilator no_inline_task
    logic [31:0] pool = {block, offset};
    pool[2+space.gran] = lane[0];
    return cline_of_pool(pool, space.gran);
  endfunction

  function automatic line_t set_line(int lane, logic [10:0] block, int set, int index);
    // verilator no_inline_task
    localparam int S = PD_SF_SET_W;
    localparam int MID_W = PD_CLINE_W - PD_BLK_W - S;
    line_t line;
    line[PD_CLINE_W-1-:PD_BLK_W] = block;
    line[S+:MID_W] = MID_W'(index);
    line[S-1:0] = S'(set) ^ line[S+:S] ^ line[2*S+:S] ^ S'(line[PD_CLINE_W-1]);
    return line;
  endfunction

  function automatic logic [10:0] block_of(line_t line);
    // verilator no_inline_task
    return line[30:20];
  endfunction

  // the request id names a live request, as the tag tracker index does
  function automatic int seq_key(desc_t desc);
    // verilator no_inline_task
    return int'(desc[PD_LD_RID_LSB+:PD_RID_W]);
  endfunction

  function automatic int new_req(int lane, int host, logic [2:0] op, line_t line, bit shared);
    // verilator no_inline_task
    req_t r;
    desc_t desc;
    int seq;
    int b = int'(block_of(line));
    int hidx;
    int src = host >= HOSTS ? int'(PD_SRC_BG) : host;
    int index = -1;
    // ids from the whole index field, because pd_sf keeps nothing per tag and the
    // tests send more than a reduced tag tracker holds
    for (int i = 0; i < REQ_IDS; i++) begin
      int candidate = (rid_next[src] + i) % REQ_IDS;
      if (!key_seq.exists((src << PD_TRK_W) + candidate)) begin
        index = candidate;
        break;
      end
    end
    if (index < 0) begin
      check(0, $sformatf("no free request id for source %0d", src));
      return -1;
    end
    rid_next[src] = (index + 1) % REQ_IDS;
    seq = next_seq++;
    r.seq = seq;
    r.lane = lane;
    r.host = host;
    r.bg = host >= HOSTS;
    r.op = op;
    r.write = !(op inside {PD_LOP_RD, PD_LOP_SCRUB_RD});
    r.shared = shared;
    r.omh = shared && space.omh.exists(b) && space.omh[b];
    r.owner = space.owner.exists(b) ? space.owner[b] : 0;
    r.line = line;
    desc = desc_t'({$urandom, $urandom, $urandom});
    desc[PD_LD_IDX_LSB+:8] = 8'(index);
    desc[PD_LD_SRC_LSB+:PD_SRC_W] = r.bg ? PD_SRC_BG : 3'(host);
    desc[PD_LD_OP_LSB+:3] = op;
    desc[PD_LD_CLINE_LSB+:PD_CLINE_W] = line;
    desc[PD_LD_SHARED] = shared;
    desc[PD_LD_OMH] = r.omh;
    if (shared && !r.bg) desc[PD_LD_HBLK_LSB+:11] = space.hblk(host, block_of(line));
    desc[PD_LD_OWNER_LSB+:2] = 2'(r.owner);
    r.desc = desc;
    do hidx = $urandom_range(PD_HAZ_LINES - 1); while (hidx_used[lane].exists(hidx));
    hidx_used[lane][hidx] = 1;
    r.hidx = hidx;
    r.state = ST_HAZ;
    r.arr = -1;
    r.iss = -1;
    r.ret = -1;
    r.snooped = 0;
    r.acked = 0;
    r.park = PARK_NONE;
    r.first_pass = 0;
    r.idle_arrival = 0;
    reqs[seq] = r;
    key_seq[seq_key(desc)] = seq;
    hq[lane].push_back(seq);
    return seq;
  endfunction

  function automatic int send(int lane, int host, logic [2:0] op, line_t line);
    // verilator no_inline_task
    int b = int'(block_of(line));
    return new_req(lane, host, op, line, space.shared_block.exists(b));
  endfunction

  function automatic bit is_write(logic [2:0] op);
    // verilator no_inline_task
    return !(op inside {PD_LOP_RD, PD_LOP_SCRUB_RD});
  endfunction

  // reference model: a filter step and the wake-up of waiters
  function automatic void model_decide(int seq);
    // verilator no_inline_task
    sf_entry entry;
    decision_e result;
    req_t r = reqs[seq];
    if (!exact || !r.shared || r.bg) begin
      reqs[seq].park = PARK_NONE;
      return;
    end
    result = model.decide(seq, r.lane, r.line, r.host, r.write, r.omh, r.owner, r.acked, cycle + 1,
                          entry);
    if (verbose > 0) begin
      $display("%0d model %0d %s line %h set %0d: %s%s", cycle, seq, r.write ? "write" : "read",
               r.line, set_of(r.line), result.name(), entry == null ? "" : $sformatf
               (" entry line %h mask %b send %b", entry.line, entry.mask, entry.sendset));
      foreach (model.active[i]) begin
        if (model.active[i].alloc == cycle + 1 && !model.active[i].wr)
          $display(
              "%0d model eviction line %h mask %b",
              cycle,
              model.active[i].line,
              model.active[i].mask
          );
      end
    end
    case (result)
      DEC_PASS: reqs[seq].park = PARK_NONE;
      DEC_PARK_ENTRY: begin
        reqs[seq].park = PARK_ENTRY;
        if (r.write && entry.wr && entry.line == r.line) n_parked_write++;
      end
      default:  reqs[seq].park = PARK_FULL;
    endcase
  endfunction

  function automatic void model_settle();
    // verilator no_inline_task
    bit again = 1;
    while (again) begin
      int woken[$];
      again = 0;
      for (int i = 0; i < model.active.size(); i++) begin
        sf_entry entry = model.active[i];
        if (entry.open == 0) begin
          foreach (entry.waiters[w]) begin
            int s = entry.waiters[w];
            if (reqs[s].write && entry.wr && entry.line == reqs[s].line) reqs[s].acked = 1;
            woken.push_back(s);
          end
          entry.waiters.delete();
          model.retire_entry(entry);
          again = 1;
          break;
        end
      end
      if (again) begin
        foreach (model.full_waiters[i]) woken.push_back(model.full_waiters[i]);
        model.full_waiters.delete();
        foreach (woken[i]) if (reqs[woken[i]].state == ST_SF) model_decide(woken[i]);
      end
    end
  endfunction

  // an entry leaves the reference list once the block must have released it
  function automatic void prune_done(bit all);
    // verilator no_inline_task
    // entries of a sweep stay until it ends, because its walk may translate
    // their lines long after the reference resolved them
    while (model.done.size() != 0 && (all || (model.done[0].resolved < cycle - RELEASE_WINDOW &&
                                              !(model.done[0].sweep && sweep_on)))) begin
      sf_entry entry = model.done.pop_front();
      bit [HOSTS-1:0] missing = entry.sendset & ~entry.sent;
      for (int h = 0; h < HOSTS; h++) begin
        if (missing[h] && last_to[h] < entry.alloc && rst_rise[h] < entry.alloc) begin
          check(0, $sformatf(
                "snoop of lane %0d line %h to host %0d never sent (allocated %0d)",
                entry.lane,
                entry.line,
                h,
                entry.alloc
                ));
        end
      end
    end
  endfunction

  function automatic bit recently_released(int lane, line_t line);
    // verilator no_inline_task
    foreach (model.done[i]) if (model.done[i].lane == lane && model.done[i].line == line) return 1;
    return 0;
  endfunction

  function automatic sf_entry model_entry_of(int lane, line_t line);
    // verilator no_inline_task
    return model.entry_of_line(lane, line);
  endfunction

  // a host stops owing one snoop (answer, block acknowledgment, reset, time-out)
  function automatic void model_resolve(int lane, line_t line, int host);
    // verilator no_inline_task
    sf_entry entry;
    if (!exact) return;
    entry = model_entry_of(lane, line);
    if (entry == null || !entry.open[host]) return;
    void'(model.resolve(entry, host, cycle));
    model_settle();
  endfunction

  // monitor, in the order the block would see the events of one cycle
  function automatic void monitor();
    // verilator no_inline_task
    monitor_clear_steps();
    monitor_arrivals();
    monitor_timeouts();
    monitor_issues();
    monitor_snoops();
    monitor_responses();
    monitor_tables();
    monitor_tracker();
    monitor_sweep();
    prune_done(0);
    settle_suspects();
  endfunction

  always @(posedge clk) begin
    if (total_cycles > WATCHDOG_CYCLES) begin
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog: no finish after %0d cycles", total_cycles);
    end
  end

  // A clear step at f2 decides before the requests that arrive in the same
  // cycle, which reach f2 a cycle later. The block chooses when its walk
  // reaches a set, so the reference takes each step as it happens.
  function automatic void monitor_clear_steps();
    // verilator no_inline_task
    for (int c = 0; c < LANES; c++) begin
      bit step;
      logic [PD_SF_WALK_W-1:0] kind;
      int set;
      bit [HOSTS-1:0] hosts;
      bit [HOSTS-1:0] extra;
      if (c == 0) begin
        kind  = u_dut.g_lane[0].u_lane.walk_kind;
        step  = u_dut.g_lane[0].u_lane.walk_s2 && kind == PD_SF_WALK_CLEAR;
        set   = int'(u_dut.g_lane[0].u_lane.set_s2);
        hosts = u_dut.g_lane[0].u_lane.walk_hosts_now;
      end else begin
        kind  = u_dut.g_lane[1].u_lane.walk_kind;
        step  = u_dut.g_lane[1].u_lane.walk_s2 && kind == PD_SF_WALK_CLEAR;
        set   = int'(u_dut.g_lane[1].u_lane.set_s2);
        hosts = u_dut.g_lane[1].u_lane.walk_hosts_now;
      end
      if (!step || !exact) continue;
      extra = model.clear_step(c, set, hosts);
      check(extra == 0, $sformatf(
            "presence clear of lane %0d set %0d for hosts %b with no clear due", c, set, extra));
    end
  endfunction

  function automatic bit lane_empty(int lane);
    // verilator no_inline_task
    return in_sf[lane] == 0;
  endfunction

  function automatic void monitor_arrivals();
    // verilator no_inline_task
    for (int c = 0; c < LANES; c++) begin
      desc_t desc;
      int seq;
      if (!haz_iss_vld[c]) continue;
      desc = haz_iss_desc[c*PD_LD_W+:PD_LD_W];
      seq = key_seq[seq_key(desc)];
      reqs[seq].idle_arrival = lane_empty(c) && model.count() < MODEL_TRK_LIMIT;
      if (reqs[seq].shared) reqs[seq].idle_arrival &= !recently_released(c, reqs[seq].line);
      reqs[seq].state = ST_SF;
      reqs[seq].arr   = cycle;
      if (verbose > 0)
        $display(
            "%0d lane %0d arrive %0d host %0d %s line %h shared %0b",
            cycle,
            c,
            seq,
            reqs[seq].host,
            reqs[seq].write ? "write" : "read",
            reqs[seq].line,
            reqs[seq].shared
        );
      in_sf[c]++;
      if (reqs[seq].op != PD_LOP_SCRUB_WB) resv[c]++;
      if (reqs[seq].shared) begin
        longint lk = line_key(c, reqs[seq].line);
        if (!reqs[seq].bg) begin
          if (!may_pres.exists(lk)) may_pres[lk] = '0;
          if (!reqs[seq].write) may_pres[lk][reqs[seq].host] = 1'b1;
          if (reqs[seq].omh) may_pres[lk][reqs[seq].owner] = 1'b1;
          if (!reqs[seq].write && !hin_port_rst[reqs[seq].host]) pend_rd[reqs[seq].host][lk] = seq;
        end
        if (sweep_on && !reqs[seq].bg && reqs[seq].write && !sweep_hosts[reqs[seq].host]) begin
          bit in_block = block_of(reqs[seq].line) == sweep_block;
          if (in_block && !sweep_foreign_write.exists(lk)) sweep_foreign_write[lk] = cycle;
        end
        model_decide(seq);
        reqs[seq].first_pass = reqs[seq].park == PARK_NONE;
        if (exact) model_settle();
      end else begin
        private_due[c].push_back(seq);
      end
    end
  endfunction

  // a snoop of this line to another host that is sent and unanswered
  function automatic int open_snoop(int lane, line_t line, int except_host, longint sent_before);
    // verilator no_inline_task
    for (int h = 0; h < HOSTS; h++) begin
      if (h == except_host) continue;
      foreach (outst[h][id]) begin
        if (outst[h][id].lane == lane && outst[h][id].line == line && !outst[h][id].to_maybe
            && outst[h][id].sent < sent_before)
          return h;
      end
    end
    return -1;
  endfunction

  function automatic void check_write_rule(int seq);
    // verilator no_inline_task
    req_t r = reqs[seq];
    longint lk = line_key(r.lane, r.line);
    int k;
    for (int h = 0; h < HOSTS; h++) begin
      if (h == r.host || !holds[h].exists(lk)) continue;
      if (!space.snoopable(h, r.lane, r.line)) continue;
      if (holds[h][lk] < last_to[h]) continue;
      if (last_to[h] >= r.arr) continue;
      check(0, $sformatf(
            "write %0d of host %0d lane %0d line %h issued while host %0d holds the line (read retired at %0d), arrived %0d",
            seq,
            r.host,
            r.lane,
            r.line,
            h,
            holds[h][lk],
            r.arr
            ));
    end
    k = open_snoop(r.lane, r.line, r.host, cycle + 1);
    if (k >= 0) begin
      check(0, $sformatf(
            "write %0d of host %0d lane %0d line %h issued while a snoop to host %0d is unanswered",
            seq,
            r.host,
            r.lane,
            r.line,
            k
            ));
    end
  endfunction

  function automatic void monitor_issues();
    // verilator no_inline_task
    for (int c = 0; c < LANES; c++) begin
      desc_t desc;
      int seq;
      int key;
      bit pass_expect = iss_d1[c];
      // pass one cycle after each issue
      if (pass_expect || sf_pass_vld[c]) begin
        check(pass_expect && sf_pass_vld[c] && sf_pass_src[c*PD_SRC_W+:PD_SRC_W] == iss_src_d1[c],
              $sformatf(
              "lane %0d: sf_pass %0b src %0d, issue a cycle earlier %0b src %0d",
              c,
              sf_pass_vld[c],
              sf_pass_src[c*PD_SRC_W+:PD_SRC_W],
              pass_expect,
              iss_src_d1[c]
              ));
        if (sf_pass_vld[c]) resv[c]--;
      end
      iss_d1[c] = sf_iss_vld[c] && (sf_iss_desc[c*PD_LD_W+PD_LD_OP_LSB+:3] != PD_LOP_SCRUB_WB);
      iss_src_d1[c] = sf_iss_desc[c*PD_LD_W+PD_LD_SRC_LSB+:PD_SRC_W];
      stop_hist[c][cycle%1024] = mem_stop[c];

      seq = -1;
      if (sf_iss_vld[c]) begin
        desc = sf_iss_desc[c*PD_LD_W+:PD_LD_W];
        key  = seq_key(desc);
        check(!mem_stop[c], $sformatf("lane %0d: sf_iss_vld while mem_stop", c));
        if (!key_seq.exists(key) || reqs[key_seq[key]].state != ST_SF) begin
          check(0, $sformatf("lane %0d: issue of a request not waiting in pd_sf (key %h)", c, key));
        end else begin
          seq = key_seq[key];
          issue(seq, c, desc, int'(sf_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W]));
        end
      end

      // private requests on an empty lane leave in their arrival cycle
      while (private_due[c].size() != 0) begin
        int p = private_due[c][0];
        if (reqs[p].state != ST_SF) begin
          void'(private_due[c].pop_front());
          continue;
        end
        if (reqs[p].arr == cycle && !mem_stop[c] && reqs[p].idle_arrival) begin
          check(sf_iss_vld[c], $sformatf(
                "lane %0d: private request %0d arrived on an empty lane and did not pass", c, p));
        end
        if (reqs[p].arr == cycle && !mem_stop[c] && !sf_iss_vld[c]) n_private_late++;
        void'(private_due[c].pop_front());
      end
    end
  endfunction

  function automatic void issue(int seq, int c, desc_t desc, int hidx);
    // verilator no_inline_task
    req_t r = reqs[seq];
    mem_t m;
    check(r.lane == c, $sformatf("request %0d issued on lane %0d, arrived on %0d", seq, c, r.lane));
    check(desc === r.desc, $sformatf(
          "request %0d descriptor changed: %h, sent %h", seq, desc, r.desc));
    check(hidx == r.hidx, $sformatf("request %0d hazard index %0d, sent %0d", seq, hidx, r.hidx));
    reqs[seq].state = ST_MEM;
    reqs[seq].iss   = cycle;
    if (verbose > 0) $display("%0d lane %0d issue %0d park %0d", cycle, c, seq, r.park);
    in_sf[r.lane]--;
    if (r.shared) begin
      int set = set_key(r.lane, set_of(r.line));
      set_busy[set]--;
    end
    if (!r.shared && r.arr == cycle) n_private_fast++;

    if (r.shared && !r.bg) begin
      int k = open_snoop(r.lane, r.line, -1, r.arr);
      if (k >= 0) begin
        check(0, $sformatf(
              "request %0d lane %0d line %h issued while the eviction snoop to host %0d sent before its arrival is unanswered",
              seq,
              r.lane,
              r.line,
              k
              ));
      end
      if (r.write) check_write_rule(seq);
      if (exact) begin
        check(r.park == PARK_NONE, $sformatf(
              "request %0d (host %0d %s line %h) issued at %0d while the reference has it parked (%0d)",
              seq,
              r.host,
              r.write ? "write" : "read",
              r.line,
              cycle,
              r.park
              ));
      end
      if (exact && r.first_pass && r.idle_arrival && cycle >= r.arr + 2 &&
          cycle < r.arr + 1000 && !stop_hist[r.lane][(r.arr+2)%1024]) begin
        n_idle_checks++;
        check(cycle == r.arr + 2, $sformatf(
              "shared request %0d passing the filter on an idle lane issued %0d cycles after arrival, expected 2",
              seq,
              cycle - r.arr
              ));
        if (!r.write && cycle == r.arr + 2) n_shared_fast++;
      end
    end

    m.seq = seq;
    m.due = cycle + longint'($urandom_range(mem_max, mem_min));
    mem_q[c].push_back(m);
  endfunction

  // snoop channel
  function automatic void monitor_snoops();
    // verilator no_inline_task
    for (int h = 0; h < HOSTS; h++) begin
      bit take = sf_snp_take[h];
      if (take) begin
        check(credits[h] > 0 && hin_snp_cdt_ok[h], $sformatf(
              "host %0d: snoop taken without credit", h));
        check(!hin_port_rst[h], $sformatf("host %0d: snoop taken while the port is in reset", h));
        credits[h]--;
      end
      // a snoop taken before the reset is held back from its first cycle and answered by the block
      if (port_rst_n[h] && !hin_port_rst[h]) begin
        check(sf_snp_vld[h] == take_d1[h], $sformatf(
              "host %0d: sf_snp_vld %0b, sf_snp_take a cycle earlier %0b",
              h,
              sf_snp_vld[h],
              take_d1[h]
              ));
      end else begin
        check(!sf_snp_vld[h], $sformatf("host %0d: snoop presented while the port is in reset", h));
        if (take_d1[h]) begin
          n_snp_held++;
          if (!hin_port_rst[h]) n_snp_held_first++;
        end
      end
      take_d1[h] = take;
      if (sf_snp_vld[h]) receive_snoop(h);
    end
  endfunction

  function automatic void receive_snoop(int h);
    // verilator no_inline_task
    int id = int'(sf_snp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W]);
    logic [45:0] hline = sf_snp_line[h*PD_HLINE_W+:PD_HLINE_W];
    logic [31:0] pool;
    int lane;
    line_t line;
    longint lk;
    snoop_t s;
    n_snoops++;
    snp_seen[h]++;
    if (verbose > 0) $display("%0d host %0d snoop id %0d line %h", cycle, h, id, hline);
    if (!space.trace(h, hline, pool)) begin
      check(0, $sformatf(
            "host %0d: snoop id %0d line %h is no translation of a shared line", h, id, hline));
      return;
    end
    lane = lane_of_pool(pool, space.gran);
    line = cline_of_pool(pool, space.gran);
    lk = line_key(lane, line);
    ids_seen[h][id] = 1;
    snoop_count[lk*4+h] = snoop_count.exists(lk * 4 + h) ? snoop_count[lk*4+h] + 1 : 1;
    holds[h].delete(lk);
    if (pend_rd[h].exists(lk)) reqs[pend_rd[h][lk]].snooped = 1;
    if (hin_port_rst[h]) begin
      model_resolve(lane, line, h);
      return;
    end
    check(space.snoopable(h, lane, line), $sformatf(
          "host %0d: snoop id %0d lane %0d line %h sent although the reverse entry or decoders miss",
          h,
          id,
          lane,
          line
          ));
    if (outst[h].exists(id)) begin
      check(outst[h][id].to_maybe, $sformatf(
            "host %0d: snoop id %0d reused while the snoop of lane %0d line %h is unanswered",
            h,
            id,
            outst[h][id].lane,
            outst[h][id].line
            ));
    end
    for (int k = 0; k < HOSTS; k++) begin
      if (k == h || !outst[k].exists(id) || outst[k][id].to_maybe) continue;
      check(outst[k][id].lane == lane && outst[k][id].line == line, $sformatf(
            "snoop id %0d to host %0d for lane %0d line %h while host %0d has it for line %h",
            id,
            h,
            lane,
            line,
            k,
            outst[k][id].line
            ));
    end

    // what the model expects
    if (exact) begin
      sf_entry entry = model_entry_of(lane, line);
      if (entry == null || !entry.sendset[h] || entry.sent[h]) begin
        check(0, $sformatf(
              "host %0d: unexpected snoop id %0d lane %0d line %h (set %0d)",
              h,
              id,
              lane,
              line,
              set_of(
                  line
              )
              ));
      end else begin
        entry.sent[h] = 1'b1;
        if (entry.id < 0) entry.id = id;
        check(entry.id == id, $sformatf(
              "host %0d: snoop of lane %0d line %h has id %0d, the same invalidation used %0d",
              h,
              lane,
              line,
              id,
              entry.id
              ));
        if (!entry.wr) n_evict++;
      end
    end else begin
      check(
          may_pres.exists(lk) && may_pres[lk][h], $sformatf(
          "host %0d: snoop id %0d for lane %0d line %h that the host never read", h, id, lane, line
          ));
    end

    // A late answer given while the next snoop with its id is presented is
    // taken by the block as the answer to that snoop.
    if (crossed[h] && resp_cur_id[h] == id) begin
      n_crossed++;
      last_ack[lk] = cycle;
      model_resolve(lane, line, h);
      return;
    end

    s.id = id;
    s.hline = hline;
    s.lane = lane;
    s.line = line;
    s.sent = cycle;
    s.due = cycle + 1 + longint'($urandom_range(resp_max[h], resp_min[h]));
    if (silent_pct[h] != 0 && $urandom_range(99) < silent_pct[h]) s.due = 64'h7fff_ffff_ffff;
    s.to_maybe = 0;
    s.to_late = 0;
    s.late_bad = 0;
    outst[h][id] = s;
  endfunction

  function automatic void monitor_responses();
    // verilator no_inline_task
    for (int h = 0; h < HOSTS; h++) begin
      bit bad = sf_srsp_bad[h];
      int bad_id = int'(sf_srsp_bad_id[h*PD_SNP_ID_W+:PD_SNP_ID_W]);
      case (resp_prev_kind[h])
        RESP_NONE:
        check(!bad, $sformatf("host %0d: sf_srsp_bad id %0d with no response", h, bad_id));
        RESP_GOOD: if (bad) suspect.push_back('{h, resp_prev_id[h], cycle});
        RESP_BAD: begin
          check(bad && bad_id == resp_prev_id[h], $sformatf(
                "host %0d: bad response id %0d, sf_srsp_bad %0b id %0d",
                h,
                resp_prev_id[h],
                bad,
                bad_id
                ));
          if (bad) n_bad++;
        end
        default:
        if (bad)
          check(bad_id == resp_prev_id[h], $sformatf(
                "host %0d: late response id %0d reported with id %0d", h, resp_prev_id[h], bad_id));
      endcase
      resp_prev_kind[h] = resp_cur_kind[h];
      resp_prev_id[h]   = resp_cur_id[h];
    end
  endfunction

  // reverse table, translation and time-out
  function automatic void monitor_tables();
    // verilator no_inline_task
    monitor_starts();
    for (int p = 0; p < PIPES; p++) begin
      logic [PD_BLK_W-1:0] rev_addr = sf_rev_addr[p*PD_BLK_W+:PD_BLK_W];
      int host = int'(sf_xlt_host[p*PD_HOST_W+:PD_HOST_W]);
      logic [PD_PLINE_W-1:0] dpa = sf_xlt_dpa_line[p*PD_PLINE_W+:PD_PLINE_W];
      if (sf_rev_req[p] && map_rev_gnt[p]) begin
        rev_t item;
        check(space.shared_block.exists(int'(rev_addr)), $sformatf(
              "pipe %0d: reverse read of pool block %h, not a shared block", p, rev_addr));
        item.due   = cycle + 2;
        item.block = rev_addr;
        rev_q[p].push_back(item);
      end
      if (sf_xlt_vld[p]) begin
        xlt_t item;
        logic [10:0] block = space.hblk(host, dpa[31:21]);
        logic [31:0] pool = {block, dpa[20:0]};
        check(space.shared_block.exists(int'(block)), $sformatf(
              "pipe %0d: translation of host %0d dpa line %h, not in a shared block", p, host, dpa
              ));
        if (exact && space.shared_block.exists(int'(block))) begin
          sf_entry entry = model_entry_of(
              lane_of_pool(pool, space.gran), cline_of_pool(pool, space.gran)
          );
          if (entry == null) begin
            foreach (model.done[i]) begin
              if (model.done[i].lane == lane_of_pool(
                      pool, space.gran
                  ) && model.done[i].line == cline_of_pool(
                      pool, space.gran
                  ) && (model.done[i].resolved > cycle - RELEASE_WINDOW || model.done[i].sweep))
                entry = model.done[i];
            end
          end
          check(entry != null && entry.mask[host], $sformatf(
                "pipe %0d: translation of host %0d pool line %h with no invalidation of it",
                p,
                host,
                pool
                ));
        end
        item.due = cycle + 3;
        item.hit = space.translate(host, dpa, item.hline);
        if (!item.hit) n_block_ack_xlt++;
        xlt_q[p].push_back(item);
      end
    end
  endfunction

  // translation starts, as the pick hands them to the tracker
  function automatic void monitor_starts();
    // verilator no_inline_task
    logic [PIPES-1:0] start = u_dut.u_trk.snp_xlt_start;
    int pair[PIPES];
    for (int p = 0; p < PIPES; p++) begin
      pair[p] = int'(u_dut.u_trk.snp_xlt_start_host[p*PD_HOST_W+:PD_HOST_W]) * PD_TRK_ENTRIES +
          int'(u_dut.u_trk.snp_xlt_start_id[p*PD_TRK_ID_W+:PD_TRK_ID_W]);
      if (start[p]) n_xlt_start[p]++;
    end
    for (int p = 0; p < PIPES; p++) begin
      for (int q = p + 1; q < PIPES; q++) begin
        if (start[p] && start[q])
          check(pair[p] != pair[q], $sformatf(
                "pipes %0d and %0d start host %0d entry %0d in the same cycle",
                p,
                q,
                pair[p] / PD_TRK_ENTRIES,
                pair[p] % PD_TRK_ENTRIES
                ));
      end
    end
    if (random_run && $countones(start) > 1) n_xlt_two++;
  endfunction

  function automatic void monitor_timeouts();
    // verilator no_inline_task
    if (sf_to_vld) begin
      n_timeouts++;
      if (verbose > 0) $display("%0d time-out hosts %b", cycle, sf_to_hosts);
      to_cycle = cycle;
      to_hosts_seen = sf_to_hosts;
      check(csr_sf_tick != 0, "time-out with the tick at zero");
      check(sf_to_hosts != 0, "time-out pulse with no host");
      for (int h = 0; h < HOSTS; h++) begin
        if (!sf_to_hosts[h]) continue;
        last_to[h] = cycle;
        foreach (outst[h][id]) outst[h][id].to_maybe = 1;
        if (exact) begin
          for (int i = 0; i < model.active.size(); i++) begin
            sf_entry entry = model.active[i];
            if (entry.open[h] && entry.alloc <= cycle - 3 * longint'(csr_sf_tick) + 1)
              void'(model.resolve(entry, h, cycle));
          end
          model_settle();
        end
      end
    end
  endfunction

  // a good answer that crossed a time-out of its snoop is a late answer
  function automatic void settle_suspects();
    // verilator no_inline_task
    int i = 0;
    while (i < suspect.size()) begin
      bit crossed_timeout = to_cycle >= suspect[i].seen - 3 && to_hosts_seen[suspect[i].host];
      if (crossed_timeout || cycle > suspect[i].seen + 3) begin
        check(crossed_timeout, $sformatf(
              "host %0d: good response id %0d reported bad at %0d",
              suspect[i].host,
              suspect[i].id,
              suspect[i].seen
              ));
        suspect.delete(i);
      end else i++;
    end
  endfunction

  // a sweep is done only once every copy it had to remove is invalidated
  function automatic void monitor_sweep();
    // verilator no_inline_task
    if (u_dut.g_lane[0].u_lane.walk_s2 && u_dut.g_lane[0].u_lane.walk_blocked)
      walk_blocked_lane[0]++;
    if (u_dut.g_lane[1].u_lane.walk_s2 && u_dut.g_lane[1].u_lane.walk_blocked)
      walk_blocked_lane[1]++;
    n_walk_blocked = walk_blocked_lane[0] + walk_blocked_lane[1];
    if (sweep_on && cycle > sweep_start) check(sf_sw_busy || sf_sw_done, "sweep: busy dropped");
    if (!sf_sw_done) return;
    check(sweep_on && !sweep_done_seen, "sweep: done with no sweep started");
    if (!sweep_on) return;
    sweep_done_seen = 1;
    sweep_done_cycle = cycle;
    sweep_on = 0;
    n_sweeps++;
    for (int h = 0; h < HOSTS; h++) begin
      if (!sweep_hosts[h]) continue;
      foreach (holds[h][lk]) begin
        int lane = int'(lk >> 32);
        line_t line = line_t'(lk);
        if (block_of(line) != sweep_block || !space.snoopable(h, lane, line)) continue;
        if (last_to[h] >= sweep_start || rst_rise[h] >= sweep_start) continue;
        // a line read beside the sweep is not swept
        if (sweep_beside.exists(lk)) continue;
        check(0, $sformatf(
              "sweep of block %h done while host %0d holds lane %0d line %h",
              sweep_block,
              h,
              lane,
              line
              ));
      end
      // a write of a host the sweep leaves alone snoops the swept host for itself
      foreach (outst[h][id]) begin
        longint lk = line_key(outst[h][id].lane, outst[h][id].line);
        if (sweep_foreign_write.exists(lk) && outst[h][id].sent > sweep_foreign_write[lk]) continue;
        if (block_of(outst[h][id].line) == sweep_block && !outst[h][id].to_maybe)
          check(0, $sformatf(
                "sweep of block %h done with the snoop of line %h to host %0d unanswered",
                sweep_block,
                outst[h][id].line,
                h
                ));
      end
    end
    if (exact) begin
      foreach (model.active[i]) begin
        if (model.active[i].sweep && model.active[i].open != 0)
          check(0, $sformatf(
                "sweep done while the reference waits on line %h for hosts %b",
                model.active[i].line,
                model.active[i].open
                ));
      end
    end
  endfunction

  // start a sweep, wait for its end
  task automatic sweep_begin(logic [10:0] block, bit host_only, int host);
    // verilator no_inline_task
    check(!sf_sw_busy, "sweep: busy before the start");
    sweep_block = block;
    sweep_hosts = host_only ? HOSTS'(1 << host) : '1;
    sweep_start = cycle;
    sweep_foreign_write.delete();
    sweep_beside.delete();
    sweep_on = 1;
    sweep_done_seen = 0;
    rcfg_sw_vld = 1'b1;
    rcfg_sw_block = block;
    rcfg_sw_host_only = host_only;
    rcfg_sw_host = PD_HOST_W'(host);
    if (exact) begin
      for (int c = 0; c < LANES; c++)
        model.walk(c, host_only ? WALK_HOST : WALK_BLOCK, block, sweep_hosts, cycle + 1);
      model_settle();
    end
    tick();
    rcfg_sw_vld = 1'b0;
  endtask

  task automatic sweep_wait(int limit);
    // verilator no_inline_task
    int waited = 0;
    while (!sweep_done_seen && waited < limit) begin
      tick();
      waited++;
    end
    check(sweep_done_seen, $sformatf(
          "sweep of block %h not done after %0d cycles", sweep_block, limit));
  endtask

  task automatic sweep(logic [10:0] block, bit host_only, int host, int limit);
    // verilator no_inline_task
    sweep_begin(block, host_only, host);
    sweep_wait(limit);
  endtask

  // every filter row against the reference
  function automatic void compare_rows(string what);
    // verilator no_inline_task
    int bad = 0;
    int left = model.clear_left(model.in_reset);
    check(left == 0, $sformatf("%s: the presence clear has not reached %0d sets", what, left));
    for (int c = 0; c < LANES; c++) begin
      for (int s = 0; s < PD_SF_SETS; s++) begin
        int key = set_key(c, s);
        logic [PD_SF_ROW_W-1:0] row = dut_rows[c][s];
        bit known = model.tags.exists(key);
        for (int w = 0; w < PD_SF_WAYS; w++) begin
          logic [HOSTS-1:0] pres = row[w*PD_SF_WAY_BITS+PD_SF_TAG_W+:HOSTS];
          logic [PD_SF_TAG_W-1:0] tag = row[w*PD_SF_WAY_BITS+:PD_SF_TAG_W];
          logic [HOSTS-1:0] ref_pres = known ? model.pres[key][w] : '0;
          logic [PD_SF_TAG_W-1:0] ref_tag = known ? model.tags[key][w] : '0;
          if (pres != ref_pres || (pres != 0 && tag != ref_tag)) begin
            bad++;
            if (bad <= 8)
              $display(
                  "  lane %0d set %0d way %0d: tag %h presence %b, reference %h %b",
                  c,
                  s,
                  w,
                  tag,
                  pres,
                  ref_tag,
                  ref_pres
              );
          end
        end
        if (known && row[PD_SF_WAYS*PD_SF_WAY_BITS+:PD_SF_PLRU_W] != model.plru[key]) begin
          bad++;
          if (bad <= 8)
            $display(
                "  lane %0d set %0d: pseudo-LRU %b, reference %b",
                c,
                s,
                row[PD_SF_WAYS*PD_SF_WAY_BITS+:PD_SF_PLRU_W],
                model.plru[key]
            );
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d filter ways differ from the reference", what, bad));
  endfunction

  // no way of the block with a bit of these hosts, as the rows were written
  function automatic void check_rows_clear(string what, logic [10:0] block, bit any_block,
                                           bit [HOSTS-1:0] hosts, bit allowed[longint]);
    // verilator no_inline_task
    int bad = 0;
    for (int c = 0; c < LANES; c++) begin
      for (int s = 0; s < PD_SF_SETS; s++) begin
        logic [PD_SF_ROW_W-1:0] row = dut_rows[c][s];
        for (int w = 0; w < PD_SF_WAYS; w++) begin
          logic [HOSTS-1:0] pres = row[w*PD_SF_WAY_BITS+PD_SF_TAG_W+:HOSTS];
          logic [PD_SF_TAG_W-1:0] tag = row[w*PD_SF_WAY_BITS+:PD_SF_TAG_W];
          line_t line = line_of(tag, s);
          if ((pres & hosts) == 0) continue;
          if (!any_block && block_of(line) != block) continue;
          if (allowed.exists(line_key(c, line))) continue;
          bad++;
          if (bad <= 8) $display("  lane %0d line %h presence %b", c, line, pres);
        end
      end
    end
    check(bad == 0, $sformatf("%s: %0d lines keep presence that was to be cleared", what, bad));
  endfunction

  function automatic void monitor_tracker();
    // verilator no_inline_task
    int open_ids[int];
    int lower;
    int upper;
    check(sf_trk_count <= PD_TRK_ENTRIES, $sformatf(
          "sf_trk_count %0d above %0d", sf_trk_count, PD_TRK_ENTRIES));
    if (sf_trk_count == PD_TRK_ENTRIES) n_full64++;

    // every snoop sent and unanswered for three cycles holds an entry
    for (int h = 0; h < HOSTS; h++) begin
      foreach (outst[h][id])
      if (!outst[h][id].to_maybe && outst[h][id].sent <= cycle - 3) open_ids[id] = 1;
    end
    check(int'(sf_trk_count) >= open_ids.size(), $sformatf(
          "sf_trk_count %0d with %0d snoop ids unanswered", sf_trk_count, open_ids.size()));
    if (exact) begin
      lower = 0;
      foreach (model.active[i]) begin
        if ((model.active[i].open & model.active[i].sent) != 0) lower++;
      end
      upper = model.active.size();
      // a sweep entry may wait for its translation long after the reference resolved it
      foreach (model.done[i])
        if (model.done[i].resolved > cycle - RELEASE_WINDOW || (model.done[i].sweep && sweep_on))
          upper++;
      check(int'(sf_trk_count) >= lower && int'(sf_trk_count) <= upper, $sformatf(
            "sf_trk_count %0d, reference between %0d and %0d", sf_trk_count, lower, upper));
    end

    // time-out within four ticks of the start
    if (csr_sf_tick != 0) begin
      longint limit = 4 * longint'(csr_sf_tick) + TIMEOUT_SLACK;
      for (int h = 0; h < HOSTS; h++) begin
        foreach (outst[h][id]) begin
          if (!outst[h][id].to_maybe && !outst[h][id].to_late && cycle > outst[h][id].sent + limit)
          begin
            check(0, $sformatf(
                  "host %0d: snoop id %0d line %h unanswered %0d cycles and not timed out (tick %0d)",
                  h,
                  id,
                  outst[h][id].line,
                  cycle - outst[h][id].sent,
                  csr_sf_tick
                  ));
            outst[h][id].to_late = 1;
          end
        end
      end
      if (exact) begin
        foreach (model.active[i]) begin
          if (model.active[i].open != 0 && cycle == model.active[i].alloc + limit + 1) begin
            check(0, $sformatf(
                  "invalidation of lane %0d line %h allocated at %0d not timed out",
                  model.active[i].lane,
                  model.active[i].line,
                  model.active[i].alloc
                  ));
          end
        end
      end
    end
  endfunction

  // drivers, applied on the falling edge
  task automatic tick();
    // verilator no_inline_task
    @(posedge clk);
    if (rst_n) begin
      monitor();
      cycle++;
    end
    total_cycles++;
    @(negedge clk);
    drive();
  endtask

  task automatic idle(int cycles);
    // verilator no_inline_task
    repeat (cycles) tick();
  endtask

  function automatic void drive();
    drive_memory();
    drive_ports();
    drive_hosts();
    drive_tables();
    drive_haz();
  endfunction

  function automatic void drive_memory();
    for (int c = 0; c < LANES; c++) begin
      int i;
      i = 0;
      while (i < mem_q[c].size()) begin
        if (mem_q[c][i].due <= cycle) begin
          retire(mem_q[c][i].seq);
          mem_q[c].delete(i);
        end else i++;
      end
      if (mem_stop_pct == 0) mem_stop[c] = 1'b0;
      else if ($urandom_range(99) < mem_stop_pct) mem_stop[c] = !mem_stop[c];
    end
  endfunction

  function automatic void retire(int seq);
    // verilator no_inline_task
    req_t   r = reqs[seq];
    longint lk = line_key(r.lane, r.line);
    reqs[seq].state = ST_DONE;
    reqs[seq].ret   = cycle;
    line_busy.delete(lk);
    hidx_used[r.lane].delete(r.hidx);
    key_seq.delete(seq_key(r.desc));
    if (r.shared && !r.bg && !r.write && pend_rd[r.host].exists(
            lk
        ) && pend_rd[r.host][lk] == seq) begin
      pend_rd[r.host].delete(lk);
      if (!r.snooped && !hin_port_rst[r.host] && rst_rise[r.host] < r.arr)
        holds[r.host][lk] = cycle;
    end
    if (r.shared && !r.bg && r.write) begin
      // the writer keeps only a copy it held and that no snoop met
      for (int h = 0; h < HOSTS; h++) if (h != r.host) holds[h].delete(lk);
    end
  endfunction

  function automatic void drive_ports();
    for (int h = 0; h < HOSTS; h++) begin
      if (rst_req[h] && port_rst_n[h]) begin
        // first cycle of the reset, hin_port_rst follows in the next
        port_rst_n[h] = 1'b0;
      end else if (!port_rst_n[h] && !hin_port_rst[h]) begin
        // requests woken by the answers below decide with the host in reset
        model.in_reset[h] = 1'b1;
        rst_rise[h] = cycle;
        holds[h].delete();
        foreach (pend_rd[h][lk]) reqs[pend_rd[h][lk]].snooped = 1;
        foreach (outst[h][id]) model_resolve(outst[h][id].lane, outst[h][id].line, h);
        outst[h].delete();
        credits[h] = 0;
        if (exact) begin
          for (int i = 0; i < model.active.size(); i++) begin
            if (model.active[i].open[h]) void'(model.resolve(model.active[i], h, cycle));
          end
          model_settle();
          model.clear_begin(HOSTS'(1 << h));
        end
        hin_port_rst[h] = 1'b1;
      end else if (!rst_req[h]) begin
        if (exact && hin_port_rst[h]) model.clear_end(HOSTS'(1 << h));
        port_rst_n[h]   = 1'b1;
        hin_port_rst[h] = 1'b0;
      end
    end
    model.in_reset = hin_port_rst;
  endfunction

  function automatic void drive_hosts();
    int visible_id[HOSTS];
    for (int h = 0; h < HOSTS; h++)
      visible_id[h] = sf_snp_vld[h] ? int'(sf_snp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W]) : -1;
    for (int h = 0; h < HOSTS; h++) begin
      int pick = -1;
      crossed[h] = 0;
      resp_cur_kind[h] = RESP_NONE;
      resp_cur_id[h] = 0;
      hin_srsp_vld[h] = 1'b0;
      hin_srsp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W] = 6'($urandom);

      // credits
      if (port_rst_n[h] && !hin_port_rst[h] && !withhold[h] && credits[h] < CREDIT_CAP &&
          $urandom_range(
              99
          ) < credit_pct[h])
        credits[h] += $urandom_range(3, 1);
      hin_snp_cdt_ok[h] = credits[h] > 0 && !hin_port_rst[h];
      if (hin_port_rst[h]) continue;

      // a response chosen by the test: good when that id is unanswered here
      if (force_id[h] >= 0) begin
        int id = force_id[h];
        force_id[h] = -1;
        hin_srsp_vld[h] = 1'b1;
        hin_srsp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W] = 6'(id);
        resp_cur_id[h] = id;
        if (outst[h].exists(id)) begin
          snoop_t s = outst[h][id];
          resp_cur_kind[h] = s.late_bad ? RESP_BAD : s.to_maybe ? RESP_EITHER : RESP_GOOD;
          last_ack[line_key(s.lane, s.line)] = cycle;
          outst[h].delete(id);
          if (!s.to_maybe) model_resolve(s.lane, s.line, h);
        end else begin
          resp_cur_kind[h] = RESP_BAD;
        end
        continue;
      end

      // answers, oldest due first
      foreach (outst[h][id]) begin
        if (outst[h][id].due <= cycle && (pick < 0 || outst[h][id].due < outst[h][pick].due))
          pick = id;
      end
      if (pick >= 0) begin
        snoop_t s = outst[h][pick];
        hin_srsp_vld[h] = 1'b1;
        hin_srsp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W] = 6'(pick);
        resp_cur_kind[h] = s.late_bad ? RESP_BAD : s.to_maybe ? RESP_EITHER : RESP_GOOD;
        resp_cur_id[h] = pick;
        crossed[h] = s.to_maybe && !s.late_bad && pick == visible_id[h];
        last_ack[line_key(s.lane, s.line)] = cycle;
        outst[h].delete(pick);
        if (!s.to_maybe) model_resolve(s.lane, s.line, h);
        continue;
      end

      // a response that matches nothing, while no snoop can be taken
      if (bad_pct[h] != 0 && !hin_snp_cdt_ok[h] && !take_d1[h] && $urandom_range(
              99
          ) < bad_pct[h]) begin
        int id;
        int tries = 0;
        do begin
          id = $urandom_range(PD_TRK_ENTRIES - 1);
          tries++;
        end while ((outst[h].exists(
            id
        ) || id == visible_id[h]) && tries < 64);
        if (!outst[h].exists(id) && id != visible_id[h]) begin
          hin_srsp_vld[h] = 1'b1;
          hin_srsp_id[h*PD_SNP_ID_W+:PD_SNP_ID_W] = 6'(id);
          resp_cur_kind[h] = RESP_BAD;
          resp_cur_id[h] = id;
        end
      end
    end
  endfunction

  // A pd_rcfg write holds off both pipes and a pd_bg read only pipe 0.
  function automatic void drive_tables();
    bit rcfg_write = $urandom_range(99) < 10;
    for (int p = 0; p < PIPES; p++) begin
      rev_busy[p] = rcfg_write || (p == 0 && $urandom_range(99) < 22);
      map_rev_rdata[p*PD_REV_W+:PD_REV_W] = PD_REV_W'({$urandom, $urandom});
      while (rev_q[p].size() != 0 && rev_q[p][0].due < cycle) void'(rev_q[p].pop_front());
      if (rev_q[p].size() != 0 && rev_q[p][0].due == cycle)
        map_rev_rdata[p*PD_REV_W+:PD_REV_W] = space.rev_entry(rev_q[p].pop_front().block);
      dec_xlt_vld[p] = 1'b0;
      dec_xlt_hit[p] = 1'($urandom);
      dec_xlt_line[p*PD_HLINE_W+:PD_HLINE_W] = PD_HLINE_W'({$urandom, $urandom});
      while (xlt_q[p].size() != 0 && xlt_q[p][0].due < cycle) void'(xlt_q[p].pop_front());
      if (xlt_q[p].size() != 0 && xlt_q[p][0].due == cycle) begin
        xlt_t item = xlt_q[p].pop_front();
        dec_xlt_vld[p] = 1'b1;
        dec_xlt_hit[p] = item.hit;
        dec_xlt_line[p*PD_HLINE_W+:PD_HLINE_W] = item.hline;
      end
    end
  endfunction

  assign map_rev_gnt = sf_rev_req & ~rev_busy;

  // pd_haz stand-in: one candidate a cycle, same-line requests one at a time
  function automatic void drive_haz();
    for (int c = 0; c < LANES; c++) begin
      bit issuing = plan_vld[c];
      haz_iss_vld[c] = plan_vld[c];
      if (plan_vld[c]) begin
        haz_iss_desc[c*PD_LD_W+:PD_LD_W]   = reqs[plan_seq[c]].desc;
        haz_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W] = PD_HAZ_W'(reqs[plan_seq[c]].hidx);
      end else begin
        haz_iss_desc[c*PD_LD_W+:PD_LD_W]   = PD_LD_W'({$urandom, $urandom, $urandom});
        haz_iss_hidx[c*PD_HAZ_W+:PD_HAZ_W] = PD_HAZ_W'($urandom);
      end

      // issues after sf_stop rises
      if (!sf_stop[c]) begin
        stop_armed[c] = 0;
        stop_cnt[c]   = 0;
      end else begin
        if (!stop_armed[c]) begin
          stop_armed[c] = 1;
          stop_slack[c] = full_slack ? 3 : $urandom_range(3);
        end
        stop_cnt[c] += int'(issuing);
      end

      plan_vld[c] = 0;
      if ((!sf_stop[c] || stop_cnt[c] < stop_slack[c]) && resv[c] + int'(issuing) < PD_SF_PARK_DEPTH
          && $urandom_range(
              99
          ) < haz_rate[c]) begin
        int seen[longint];
        foreach (hq[c][i]) begin
          int s = hq[c][i];
          longint lk = line_key(c, reqs[s].line);
          int sk = set_key(c, set_of(reqs[s].line));
          bit blocked = line_busy.exists(lk) || seen.exists(lk);
          if (set_serial && reqs[s].shared && (seen.exists(
                  longint'(sk) | 64'h1_0000_0000_0000
              ) || (set_busy.exists(
                  sk
              ) && set_busy[sk] != 0)))
            blocked = 1;
          if (set_serial && reqs[s].shared && model.count() >= MODEL_TRK_LIMIT) blocked = 1;
          seen[lk] = 1;
          if (reqs[s].shared) seen[longint'(sk)|64'h1_0000_0000_0000] = 1;
          if (blocked) continue;
          plan_vld[c]   = 1;
          plan_seq[c]   = s;
          line_busy[lk] = s;
          if (reqs[s].shared) set_busy[sk] = set_busy.exists(sk) ? set_busy[sk] + 1 : 1;
          hq[c].delete(i);
          break;
        end
      end
      if (plan_vld[c]) begin
        haz_nxt_vld[c] = 1'b1;
        haz_nxt_shared[c] = reqs[plan_seq[c]].shared;
        haz_nxt_line[c*PD_CLINE_W+:PD_CLINE_W] = reqs[plan_seq[c]].line;
      end else if (nxt_noise_pct != 0 && $urandom_range(99) < nxt_noise_pct) begin
        haz_nxt_vld[c] = 1'b1;
        haz_nxt_shared[c] = 1'($urandom);
        haz_nxt_line[c*PD_CLINE_W+:PD_CLINE_W] = PD_CLINE_W'($urandom);
      end else begin
        haz_nxt_vld[c] = 1'b0;
        haz_nxt_shared[c] = 1'($urandom);
        haz_nxt_line[c*PD_CLINE_W+:PD_CLINE_W] = PD_CLINE_W'($urandom);
      end
    end
  endfunction

  // test control
  function automatic void host_mode(int h, int credit, int rmin, int rmax, int silent, int bad);
    credit_pct[h] = credit;
    resp_min[h] = rmin;
    resp_max[h] = rmax;
    silent_pct[h] = silent;
    bad_pct[h] = bad;
    withhold[h] = credit == 0;
    // a withholding host is one that has given no credit for a while
    if (credit == 0) begin
      credits[h] = 0;
      hin_snp_cdt_ok[h] = 1'b0;
    end
  endfunction

  // the host answers every open snoop within the given cycles, and new ones as fast
  function automatic void host_answer(int h, int cycles);
    // verilator no_inline_task
    host_mode(h, 80, 1, cycles, 0, 0);
    foreach (outst[h][id]) if (outst[h][id].due > cycle + cycles) outst[h][id].due = cycle + cycles;
  endfunction

  function automatic void default_modes();
    for (int h = 0; h < HOSTS; h++) host_mode(h, 60, 1, 12, 0, 0);
    for (int c = 0; c < LANES; c++) haz_rate[c] = 100;
    mem_min = 20;
    mem_max = 40;
    mem_stop_pct = 0;
    nxt_noise_pct = 0;
    full_slack = 1;
    set_serial = 0;
  endfunction

  task automatic reset_dut(int gran, int tick_cycles, bit exact_mode);
    // verilator no_inline_task
    @(negedge clk);
    rst_n = 1'b0;
    cycle = 0;
    reqs.delete();
    key_seq.delete();
    line_busy.delete();
    set_busy.delete();
    may_pres.delete();
    snoop_count.delete();
    to_cycle = -1;
    to_hosts_seen = '0;
    last_ack.delete();
    for (int p = 0; p < PIPES; p++) begin
      rev_q[p].delete();
      xlt_q[p].delete();
    end
    random_run = 0;
    for (int c = 0; c < LANES; c++) begin
      hq[c].delete();
      hidx_used[c].delete();
      mem_q[c].delete();
      private_due[c].delete();
      resv[c] = 0;
      in_sf[c] = 0;
      plan_vld[c] = 0;
      stop_cnt[c] = 0;
      stop_armed[c] = 0;
      stop_slack[c] = 3;
      iss_d1[c] = 0;
      iss_src_d1[c] = 0;
    end
    for (int h = 0; h < HOSTS; h++) begin
      credits[h]  = 0;
      rst_req[h]  = 0;
      force_id[h] = -1;
      ids_seen[h].delete();
      take_d1[h] = 0;
      outst[h].delete();
      holds[h].delete();
      pend_rd[h].delete();
      resp_cur_kind[h] = RESP_NONE;
      resp_prev_kind[h] = RESP_NONE;
      resp_cur_id[h] = 0;
      resp_prev_id[h] = 0;
      last_to[h] = -1;
      rst_rise[h] = -1;
    end
    rcfg_sw_vld = 1'b0;
    sweep_on = 0;
    sweep_done_seen = 0;
    haz_nxt_vld = '0;
    haz_iss_vld = '0;
    mem_stop = '0;
    hin_port_rst = '0;
    port_rst_n = '1;
    hin_snp_cdt_ok = '0;
    hin_srsp_vld = '0;
    dec_xlt_vld = '0;
    space.gran = gran;
    csr_chan_gran = 3'(gran);
    csr_sf_tick = 16'(tick_cycles);
    model = new(space);
    exact = exact_mode;
    default_modes();
    for (int h = 0; h < HOSTS; h++) host_mode(h, 0, 1, 12, 0, 0);
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(SWEEP_CYCLES);
    for (int h = 0; h < HOSTS; h++) host_mode(h, 60, 1, 12, 0, 0);
  endtask

  function automatic int live();
    // verilator no_inline_task
    int n = 0;
    foreach (reqs[s]) if (reqs[s].state != ST_DONE) n++;
    return n;
  endfunction

  function automatic int open_snoops();
    // verilator no_inline_task
    int n = 0;
    for (int h = 0; h < HOSTS; h++) n += outst[h].size();
    return n;
  endfunction

  task automatic wait_done(int seq, int limit);
    // verilator no_inline_task
    int waited = 0;
    while (reqs[seq].state != ST_DONE && waited < limit) begin
      tick();
      waited++;
    end
  endtask

  task automatic wait_issued(int seq, int limit);
    // verilator no_inline_task
    int waited = 0;
    while (reqs[seq].state < ST_MEM && waited < limit) begin
      tick();
      waited++;
    end
  endtask

  // every request retired, every snoop answered, the tracker empty
  task automatic drain(string what);
    // verilator no_inline_task
    int waited = 0;
    for (int h = 0; h < HOSTS; h++) begin
      rst_req[h] = 0;
      host_answer(h, 8);
    end
    mem_stop_pct = 0;
    for (int c = 0; c < LANES; c++) haz_rate[c] = 100;
    while ((live() != 0 || open_snoops() != 0) && waited < DRAIN_CYCLES) begin
      tick();
      waited++;
    end
    check(live() == 0, $sformatf("%s: %0d requests not retired", what, live()));
    check(open_snoops() == 0, $sformatf("%s: %0d snoops unanswered", what, open_snoops()));
    if (live() != 0) begin
      int shown = 0;
      foreach (reqs[s]) begin
        if (reqs[s].state != ST_DONE && shown < 6) begin
          $display(
              "  stuck: request %0d host %0d lane %0d line %h %s state %0d arrived %0d park %0d",
              s, reqs[s].host, reqs[s].lane, reqs[s].line, reqs[s].write ? "write" : "read",
              reqs[s].state, reqs[s].arr, reqs[s].park);
          shown++;
        end
      end
    end
    waited = 0;
    while (sf_trk_count != 0 && waited < 2000) begin
      tick();
      waited++;
    end
    idle(8);
    check(sf_trk_count == 0, $sformatf("%s: sf_trk_count %0d when idle", what, sf_trk_count));
    check(sf_stop == 0, $sformatf("%s: sf_stop %b when idle", what, sf_stop));
    if (exact) begin
      check(model.active.size() == 0, $sformatf(
            "%s: reference holds %0d invalidations", what, model.active.size()));
      prune_done(1);
    end
  endtask

  // lines
  function automatic logic [20:0] rand_offset();
    // verilator no_inline_task
    return 21'($urandom);
  endfunction

  function automatic line_t private_line(int lane);
    // verilator no_inline_task
    logic [10:0] block;
    do block = 11'($urandom); while (space.shared_block.exists(int'(block)));
    return block_line(lane, block, rand_offset());
  endfunction

  // read a line by each host of a mask and wait for the reads to retire
  task automatic read_by(int lane, line_t line, bit [HOSTS-1:0] hosts);
    // verilator no_inline_task
    int last = -1;
    for (int h = 0; h < HOSTS; h++) if (hosts[h]) last = send(lane, h, PD_LOP_RD, line);
    if (last >= 0) wait_done(last, 4000);
  endtask

  task automatic wait_all(int limit);
    // verilator no_inline_task
    int waited = 0;
    while (live() != 0 && waited < limit) begin
      tick();
      waited++;
    end
  endtask

  string only;
  int bench_seed;

  function automatic bit run(string name);
    // verilator no_inline_task
    return only == "" || only == name;
  endfunction

  `include "tb_pd_sf_tests.svh"

  initial begin
    int seed;
    int base_fail;
    automatic int seeds[4] = '{11, 29, 47, 83};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    bench_seed = seed;
    if (!$value$plusargs("verbose=%d", verbose)) verbose = 0;
    foreach (rid_next[i]) rid_next[i] = 0;
    process::self().srandom(seed);
    passed = 0;
    failed = 0;
    next_seq = 0;
    phase = "reset";
    space = new();
    setup_space();
    rst_n = 1'b0;
    mem_stop = '0;
    csr_chan_gran = '0;
    csr_sf_tick = '0;
    haz_nxt_vld = '0;
    haz_nxt_shared = '0;
    haz_nxt_line = '0;
    haz_iss_vld = '0;
    haz_iss_desc = '0;
    haz_iss_hidx = '0;
    hin_snp_cdt_ok = '0;
    hin_port_rst = '0;
    port_rst_n = '1;
    hin_srsp_vld = '0;
    hin_srsp_id = '0;
    rcfg_sw_vld = 1'b0;
    rcfg_sw_block = '0;
    rcfg_sw_host_only = 1'b0;
    rcfg_sw_host = '0;
    rev_busy = '0;
    map_rev_rdata = '0;
    dec_xlt_vld = '0;
    dec_xlt_hit = '0;
    dec_xlt_line = '0;
    n_xlt_start = '{default: 0};
    n_xlt_two = 0;
    random_run = 0;
    cycle = 0;
    total_cycles = 0;
    for (int h = 0; h < HOSTS; h++) force_id[h] = -1;

    if (!$value$plusargs("test=%s", only)) only = "";
    if (run("latency")) test_latency();
    if (run("set_bypass")) test_set_bypass();
    if (run("tracker_full")) test_tracker_full();
    if (run("full_other_lane")) test_full_other_lane();
    if (run("evict_all_held")) test_evict_all_held();
    if (run("timeout")) test_timeout();
    if (run("timeout_port_reset")) test_timeout_port_reset();
    if (run("evict_parked_write")) test_evict_parked_write();
    if (run("owner_may_hold")) test_owner_may_hold();
    if (run("own_entry_wake")) test_own_entry_wake();
    if (run("port_reset")) test_port_reset();
    if (run("port_reset_offsets")) test_port_reset_offsets();
    if (run("bad_responses")) test_bad_responses();
    if (run("sweep_block")) test_sweep_block();
    if (run("sweep_host")) test_sweep_host();
    if (run("reset_clear")) test_reset_clear();
    if (run("sweep_parked_write")) test_sweep_parked_write();
    if (run("sweep_full_tracker")) test_sweep_full_tracker();
    if (run("sweep_starved")) test_sweep_starved();
    foreach (seeds[i]) begin
      base_fail = failed;
      if (run("random_exact")) test_random_exact(seeds[i] + seed - 1);
      if (run("random_mixed")) test_random_mixed(seeds[i] + seed - 1);
      if (run("random_sweep")) test_random_sweep(seeds[i] + seed - 1);
      $display("seed %0d: %0d failed", seeds[i] + seed - 1, failed - base_fail);
    end

    $display(
        "events: private same cycle %0d, private delayed behind the input queue %0d, shared read at two cycles %0d, idle checks %0d, eviction snoops %0d, snoops %0d, bad responses %0d, time-outs %0d, translation misses %0d, tracker full cycles %0d, writes parked on their entry %0d",
        n_private_fast, n_private_late, n_shared_fast, n_idle_checks, n_evict, n_snoops, n_bad,
        n_timeouts, n_block_ack_xlt, n_full64, n_parked_write);
    $display("sweeps %0d, walk steps behind a pending write %0d", n_sweeps, n_walk_blocked);
    $display("snoops held back by a port reset %0d, in its first cycle %0d", n_snp_held,
             n_snp_held_first);
    $display("late answers taken for the next snoop of their id %0d", n_crossed);
    $display("translation starts of pipe 0 %0d, of pipe 1 %0d, random cycles with two starts %0d",
             n_xlt_start[0], n_xlt_start[PIPES-1], n_xlt_two);
    if (only == "")
      check(n_private_fast > 0 && n_shared_fast > 0 && n_evict > 0 && n_bad > 0 && n_timeouts > 0,
            "every event class reached");
    if (only == "")
      check(n_block_ack_xlt > 0 && n_full64 > 0 && n_parked_write > 0, "every event class reached");
    if (only == "") check(n_sweeps >= 10 && n_walk_blocked > 0, "every sweep case reached");
    if (only == "") check(n_xlt_two > 0, "two translation starts in one cycle reached");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_sf unit test failed");
    $finish;
  end

endmodule
