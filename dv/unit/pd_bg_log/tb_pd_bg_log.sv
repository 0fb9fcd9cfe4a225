// Bench functions are kept out of line to keep the build short. Those that
// drive the DUT ports stay inline so the scheduler sees their writes.
/* verilator lint_off IMPURE */
module tb_pd_bg_log;

  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int RID_W = PD_RID_W;
  localparam int CHANS = 2;
  localparam int HOSTS = 4;
  localparam int SRCS = 5;
  localparam int SRC_TO = 4;
  localparam int LOGS = 5;
  localparam int LOG_FM = 4;
  localparam int LOG_DEPTH = PD_ERRLOG_DEPTH;
  localparam int CAP_DEPTH = PD_ERRLOG_CAPQ_DEPTH;
  localparam int OVF_MAX = 16'hFFFF;
  localparam int BLOCKS = 2048;
  localparam int BLOCKS_PER_BURST = 1800;

  // error kinds
  localparam logic [2:0] KIND_SCRUB_CORR = 3'd1;
  localparam logic [2:0] KIND_SCRUB_UNCORR = 3'd2;
  localparam logic [2:0] KIND_READ_POISON = 3'd3;
  localparam logic [2:0] KIND_WRITE_ERR = 3'd4;
  localparam logic [2:0] KIND_SNP_TIMEOUT = 3'd5;
  localparam logic [2:0] KIND_MEM_PROTO = 3'd6;

  // router timing, in cycles from a pick or a grant
  localparam int PICK_TO_REPORT = 3;
  localparam int FM_ONLY_BUSY = 3;
  localparam int GRANT_TO_IDLE = 6;
  localparam int GRANT_TO_IDLE_HOSTS = 9;
  localparam int LOSS_TO_OVF = 2;
  localparam int REG_TIMEOUT = 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [            2:0] csr_chan_gran;
  logic [      CHANS-1:0] mem_r_vld;
  logic [CHANS*RID_W-1:0] mem_r_rid;
  logic [   CHANS*31-1:0] mem_r_line;
  logic [      CHANS-1:0] mem_r_poison;
  logic [      CHANS-1:0] mem_r_corr;
  logic [      CHANS-1:0] mem_r_drop;
  logic [      CHANS-1:0] mem_r_drop_id;
  logic [      CHANS-1:0] mem_r_drop_last;
  logic [      CHANS-1:0] mem_b_vld;
  logic [CHANS*RID_W-1:0] mem_b_rid;
  logic [   CHANS*31-1:0] mem_b_line;
  logic [      CHANS-1:0] mem_b_err;
  logic [      CHANS-1:0] mem_b_drop;
  logic                   sf_to_vld;
  logic [      HOSTS-1:0] sf_to_hosts;
  logic                   log_rev_req;
  logic [           10:0] log_rev_addr;
  logic                   log_rev_gnt;
  logic [           52:0] map_rev_rdata;
  logic                   bg_xlt_vld;
  logic [            1:0] bg_xlt_host;
  logic [           31:0] bg_xlt_dpa_line;
  logic                   dec_bg_xlt_vld;
  logic                   dec_bg_xlt_hit;
  logic [           45:0] dec_bg_xlt_line;
  logic [      HOSTS-1:0] bg_err_event;
  logic                   bg_fm_event;
  logic                   log_reg_req;
  logic                   log_reg_we;
  logic [            7:0] log_reg_addr;
  logic [           31:0] log_reg_wdata;
  logic [            3:0] log_reg_strb;
  logic                   log_reg_done;
  logic [           31:0] log_reg_rdata;
  logic                   log_reg_err;

  pd_bg_log u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_chan_gran  (csr_chan_gran),
      .mem_r_vld      (mem_r_vld),
      .mem_r_rid      (mem_r_rid),
      .mem_r_line     (mem_r_line),
      .mem_r_poison   (mem_r_poison),
      .mem_r_corr     (mem_r_corr),
      .mem_r_drop     (mem_r_drop),
      .mem_r_drop_id  (mem_r_drop_id),
      .mem_r_drop_last(mem_r_drop_last),
      .mem_b_vld      (mem_b_vld),
      .mem_b_rid      (mem_b_rid),
      .mem_b_line     (mem_b_line),
      .mem_b_err      (mem_b_err),
      .mem_b_drop     (mem_b_drop),
      .sf_to_vld      (sf_to_vld),
      .sf_to_hosts    (sf_to_hosts),
      .log_rev_req    (log_rev_req),
      .log_rev_addr   (log_rev_addr),
      .log_rev_gnt    (log_rev_gnt),
      .map_rev_rdata  (map_rev_rdata),
      .bg_xlt_vld     (bg_xlt_vld),
      .bg_xlt_host    (bg_xlt_host),
      .bg_xlt_dpa_line(bg_xlt_dpa_line),
      .dec_bg_xlt_vld (dec_bg_xlt_vld),
      .dec_bg_xlt_hit (dec_bg_xlt_hit),
      .dec_bg_xlt_line(dec_bg_xlt_line),
      .bg_err_event   (bg_err_event),
      .bg_fm_event    (bg_fm_event),
      .log_reg_req    (log_reg_req),
      .log_reg_we     (log_reg_we),
      .log_reg_addr   (log_reg_addr),
      .log_reg_wdata  (log_reg_wdata),
      .log_reg_strb   (log_reg_strb),
      .log_reg_done   (log_reg_done),
      .log_reg_rdata  (log_reg_rdata),
      .log_reg_err    (log_reg_err)
  );

  typedef struct {
    int          src;
    logic [2:0]  kind;
    logic [3:0]  info;
    logic [31:0] pool;
    int          t_in;
    int          t_req;
    int          t_pick;
    bit          lost;
  } event_t;

  typedef struct {
    logic [2:0]  kind;
    logic [3:0]  info;
    bit          avalid;
    logic [45:0] line;
  } entry_t;

  // events of the current burst
  event_t events[$];
  int src_events[SRCS][$];
  int block_event[int];
  bit block_used[BLOCKS];
  int blocks_taken;
  int route_order[$];
  int last_routed_pos[SRCS];
  int src_pos[int];
  int injected;
  int injected_src[SRCS];
  int injected_proto;
  int proto_src[SRCS];

  // time-outs and dropped beats come from one source, or from all with proto_all
  int fm_only_src;
  bit proto_all;
  int line_pulses;
  int req_starts;
  bit req_new;
  int proto_bursts;
  int proto_lost_total;
  int proto_routed_total;

  // capture and routing model: events wait a cycle in the registered stage,
  // then join their queue or are lost; the router picks one queue at a time
  int arriving[$];
  int cap_q[SRCS][$];
  int rr_last;
  int next_pick;
  int route_wait;
  int fm_due[$];
  int req_due[$];
  int req_due_event[$];
  int ovf_due[$];
  int contested_full;
  int lost_together;

  // reverse table and translation stand-ins
  logic [52:0] rev_table[BLOCKS];
  bit gnt_allow;
  bit rev_pending;
  logic [10:0] rev_pending_addr;
  bit xlt_pipe_vld[2];
  logic [1:0] xlt_pipe_host[2];
  logic [31:0] xlt_pipe_dpa[2];

  assign log_rev_gnt = log_rev_req && gnt_allow;

  // routing seen at the ports
  bit req_seen;
  int req_event;
  int cur_event;
  int cur_grant;
  logic [31:0] cur_dpa[HOSTS];
  logic [HOSTS-1:0] cur_left;

  // log model
  entry_t host_log[LOGS][$];
  entry_t pending[LOGS][$];
  bit pop_prev[LOGS];
  bit clear_prev[LOGS];
  bit answer_due;
  logic [7:0] answer_addr;
  bit answer_err;
  bit answer_check;
  logic [31:0] answer_data;
  int ovf_model[LOGS];
  int reports[HOSTS];
  int host_pulses[HOSTS];
  int fm_pulses;
  int grants;

  // knobs, written by the test program only
  int density[SRCS];
  int err_rate;
  int refuse_rate;
  bit stall;
  bit inject;
  bit noise_only;
  bit every_host;
  int proto_rate;

  int cycle;
  int grant_edge;
  int pulse_edge;
  int passed;
  int failed;
  int quiet;
  bit reg_busy;
  string phase;

  function automatic void check(bit ok, string what);
    // verilator no_inline_task
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("ERROR %s cycle %0d: %s", phase, cycle, what);
    end
  endfunction

  // pool line of a channel line: channel bit at 2 + granularity
  function automatic logic [31:0] pool_of(int chan, logic [30:0] cline, int gran);
    // verilator no_inline_task
    longint low_part = longint'(cline) & ((64'd1 << (2 + gran)) - 1);
    longint high_part = longint'(cline) >> (2 + gran);
    return 32'((high_part << (3 + gran)) | (longint'(chan) << (2 + gran)) | low_part);
  endfunction

  // translation stand-in: hit and host line from a hash of host and dpa line
  function automatic logic [31:0] xlt_hash(logic [1:0] host, logic [31:0] dpa);
    // verilator no_inline_task
    logic [31:0] x = dpa ^ {host, 30'h2545_F491};
    x = x ^ (x >> 13);
    x = x * 32'h5BD1_E995;
    return x ^ (x >> 15);
  endfunction

  function automatic bit xlt_hit(logic [1:0] host, logic [31:0] dpa);
    // verilator no_inline_task
    return xlt_hash(host, dpa) % 5 != 0;
  endfunction

  function automatic logic [45:0] xlt_line(logic [1:0] host, logic [31:0] dpa);
    // verilator no_inline_task
    logic [31:0] h = xlt_hash(host, dpa);
    return {host, h[27:16], dpa};
  endfunction

  function automatic logic [52:0] random_rev();
    // verilator no_inline_task
    logic [52:0] e;
    int pick = $urandom_range(0, 99);
    e = 53'({$urandom, $urandom});
    if (pick < 40) e[2:0] = PD_BLK_OWNED;
    else if (pick < 75) e[2:0] = PD_BLK_SHARED;
    else e[2:0] = 3'($urandom_range(0, 7));
    if (every_host) begin
      e[2:0] = PD_BLK_SHARED;
      e[8:5] = 4'hF;
    end
    return e;
  endfunction

  function automatic void new_round_tables();
    // verilator no_inline_task
    for (int b = 0; b < BLOCKS; b++) rev_table[b] = random_rev();
  endfunction

  function automatic void clear_burst();
    // verilator no_inline_task
    events.delete();
    route_order.delete();
    block_event.delete();
    src_pos.delete();
    for (int b = 0; b < BLOCKS; b++) block_used[b] = 0;
    blocks_taken  = 0;
    // a memory protocol event carries no line, so a wrong reverse read of it names block 0
    block_used[0] = 1;
    for (int s = 0; s < SRCS; s++) begin
      src_events[s].delete();
      last_routed_pos[s] = -1;
      injected_src[s] = 0;
      proto_src[s] = 0;
      cap_q[s].delete();
    end
    arriving.delete();
    route_wait = -1;
    fm_due.delete();
    req_due.delete();
    req_due_event.delete();
    ovf_due.delete();
    injected = 0;
    injected_proto = 0;
    fm_only_src = SRC_TO;
    line_pulses = 0;
    req_starts = 0;
    for (int h = 0; h < HOSTS; h++) begin
      reports[h] = 0;
      host_pulses[h] = 0;
    end
    fm_pulses = 0;
    grants = 0;
    cur_event = -1;
    cur_left = '0;
    req_seen = 0;
  endfunction

  function automatic void reset_model();
    // verilator no_inline_task
    clear_burst();
    for (int l = 0; l < LOGS; l++) begin
      host_log[l].delete();
      pending[l].delete();
      pop_prev[l]   = 0;
      clear_prev[l] = 0;
      ovf_model[l]  = 0;
    end
    answer_due = 0;
    // the pick pointer after reset is not specified, see new_events
    rr_last = -1;
    next_pick = 0;
    rev_pending = 0;
    for (int i = 0; i < 2; i++) xlt_pipe_vld[i] = 0;
  endfunction

  function automatic int add_sat(int a, int b);
    // verilator no_inline_task
    return (a + b > OVF_MAX) ? OVF_MAX : a + b;
  endfunction

  // an event presented in the next cycle
  function automatic int new_event(int src, logic [2:0] kind, logic [3:0] info, logic [31:0] pool);
    // verilator no_inline_task
    event_t e;
    e.src    = src;
    e.kind   = kind;
    e.info   = info;
    e.pool   = pool;
    e.t_in   = cycle + 1;
    e.t_req  = -1;
    e.t_pick = -1;
    e.lost   = 0;
    events.push_back(e);
    arriving.push_back(events.size() - 1);
    src_pos[events.size()-1] = src_events[src].size();
    src_events[src].push_back(events.size() - 1);
    injected++;
    injected_src[src]++;
    return events.size() - 1;
  endfunction

  // a new logged event with a block no other event of the burst uses
  function automatic void add_event(int src, logic [2:0] kind, logic [3:0] info, int chan,
                                    output logic [30:0] cline);
    // verilator no_inline_task
    int b;
    do b = $urandom_range(0, BLOCKS - 1); while (block_used[b]);
    block_used[b] = 1;
    blocks_taken++;
    cline = {11'(b), 20'($urandom)};
    block_event[b] = new_event(src, kind, info, pool_of(chan, cline, int'(csr_chan_gran)));
  endfunction

  // a beat dropped by pd_mem: fabric manager only, no address
  function automatic void add_proto(int src, logic [3:0] info);
    // verilator no_inline_task
    void'(new_event(src, KIND_MEM_PROTO, info, '0));
    injected_proto++;
    proto_src[src]++;
  endfunction

  function automatic bit can_log();
    // verilator no_inline_task
    return !noise_only && blocks_taken < BLOCKS_PER_BURST;
  endfunction

  function automatic bit proto_from(int src);
    // verilator no_inline_task
    return !noise_only && (proto_all || fm_only_src == src);
  endfunction

  // a dropped read beat with either reason or both, the return buses carrying noise
  task automatic drive_read_drop(int c);
    int why = $urandom_range(0, 2);
    bit unknown = why != 1;
    bit partial = why != 0;
    mem_r_drop[c] <= 1'b1;
    mem_r_drop_id[c] <= unknown;
    mem_r_drop_last[c] <= partial;
    mem_r_line[c*31+:31] <= 31'($urandom);
    add_proto(c, {partial, unknown, 1'b0, 1'(c)});
  endtask

  // one read return on a channel: host read or scrub read, logged or not
  task automatic drive_read(int c);
    logic [30:0] cline = 31'($urandom);
    logic [10:0] rid;
    bit scrub = $urandom_range(0, 2) == 0;
    bit poison = 0;
    bit corr = 1'($urandom_range(0, 1));
    bit logged = can_log() && $urandom_range(0, 99) < err_rate;
    logic [2:0] kind;
    if (proto_from(c) && $urandom_range(0, 99) < proto_rate) begin
      drive_read_drop(c);
      return;
    end
    if (scrub) rid = {PD_SRC_BG, 1'b1, 4'd0, 3'($urandom)};
    else rid = {1'b0, 2'($urandom), 8'($urandom)};
    if (logged) begin
      poison = scrub ? 1'($urandom_range(0, 1)) : 1'b1;
      if (scrub && !poison) corr = 1;
      kind = !scrub ? KIND_READ_POISON : poison ? KIND_SCRUB_UNCORR : KIND_SCRUB_CORR;
      add_event(c, kind, {1'b0, rid[10:8]}, c, cline);
    end else if (scrub) begin
      corr = 0;
    end
    mem_r_vld[c] <= 1'b1;
    mem_r_rid[c*RID_W+:RID_W] <= rid;
    mem_r_line[c*31+:31] <= cline;
    mem_r_poison[c] <= poison;
    mem_r_corr[c] <= corr;
  endtask

  // one write response: host write, sanitize write or scrub write-back
  task automatic drive_write(int c);
    logic [30:0] cline = 31'($urandom);
    logic [10:0] rid;
    bit logged = can_log() && $urandom_range(0, 99) < err_rate;
    if (proto_from(CHANS + c) && $urandom_range(0, 99) < proto_rate) begin
      mem_b_drop[c] <= 1'b1;
      mem_b_line[c*31+:31] <= cline;
      add_proto(CHANS + c, {2'b01, 1'b1, 1'(c)});
      return;
    end
    case ($urandom_range(
        0, 2
    ))
      0: rid = {PD_SRC_BG, 8'h00};
      1: rid = {PD_SRC_BG, 1'b1, 4'd0, 3'($urandom)};
      default: rid = {1'b0, 2'($urandom), 8'($urandom)};
    endcase
    if (logged) add_event(CHANS + c, KIND_WRITE_ERR, {1'b0, rid[10:8]}, c, cline);
    mem_b_vld[c] <= 1'b1;
    mem_b_rid[c*RID_W+:RID_W] <= rid;
    mem_b_line[c*31+:31] <= cline;
    mem_b_err[c] <= logged;
  endtask

  // reports of a routed line event, at its grant
  function automatic void route(int id);
    // verilator no_inline_task
    event_t e = events[id];
    logic [52:0] rev = rev_table[e.pool[31:21]];
    bit mapped = rev[2:0] == PD_BLK_OWNED || rev[2:0] == PD_BLK_SHARED;
    entry_t ent;
    cur_left = '0;
    for (int h = 0; h < HOSTS; h++) begin
      if (mapped && rev[PD_REV_HVALID_LSB+h]) begin
        cur_left[h] = 1'b1;
        cur_dpa[h] = {rev[PD_REV_HBLK_LSB+11*h+:11], e.pool[20:0]};
        ent.kind = e.kind;
        ent.info = e.info;
        ent.avalid = xlt_hit(2'(h), cur_dpa[h]);
        ent.line = ent.avalid ? xlt_line(2'(h), cur_dpa[h]) : '0;
        reports[h]++;
        pending[h].push_back(ent);
      end
    end
    route_order.push_back(id);
    grants++;
  endfunction

  // a reverse read starts: it must name the oldest pending event of a source
  function automatic void request_seen(logic [10:0] block);
    // verilator no_inline_task
    int id;
    int pos;
    if (!block_event.exists(int'(block))) begin
      check(0, $sformatf("reverse read of block %0d, which no event names", block));
      req_event = -1;
      return;
    end
    id  = block_event[int'(block)];
    pos = src_pos[id];
    check(events[id].t_req < 0, $sformatf("event of block %0d routed twice", block));
    check(pos > last_routed_pos[events[id].src], $sformatf(
          "source %0d routed out of order (position %0d after %0d)",
          events[id].src,
          pos,
          last_routed_pos[events[id].src]
          ));
    last_routed_pos[events[id].src] = pos;
    events[id].t_req = cycle;
    req_event = id;
  endfunction

  // A report is pushed two cycles before its pulse is sampled, and a pop one
  // cycle before its request is sampled, so pops wait one edge to line up.
  function automatic void logs_update();
    // verilator no_inline_task
    entry_t e;
    bit full;
    bit pulse;
    for (int l = 0; l < LOGS; l++) begin
      full  = host_log[l].size() == LOG_DEPTH;
      pulse = l == LOG_FM ? bg_fm_event : bg_err_event[l];
      if (pop_prev[l] && host_log[l].size() != 0) void'(host_log[l].pop_front());
      if (clear_prev[l]) ovf_model[l] = 0;
      if (pulse) begin
        if (l != LOG_FM) begin
          host_pulses[l]++;
          pulse_edge = cycle;
        end
        if (pending[l].size() == 0) begin
          check(0, $sformatf("report to log %0d with no event for it", l));
        end else begin
          e = pending[l].pop_front();
          if (!full || pop_prev[l]) host_log[l].push_back(e);
          else ovf_model[l] = add_sat(ovf_model[l], 1);
        end
      end
      pop_prev[l]   = 0;
      clear_prev[l] = 0;
    end

    // events lost in capture count in the fabric manager's OVERFLOW two cycles later
    while (ovf_due.size() != 0 && ovf_due[0] <= cycle) begin
      void'(ovf_due.pop_front());
      ovf_model[LOG_FM] = add_sat(ovf_model[LOG_FM], 1);
    end
  endfunction

  function automatic bit fm_only(logic [2:0] kind);
    // verilator no_inline_task
    return kind == KIND_SNP_TIMEOUT || kind == KIND_MEM_PROTO;
  endfunction

  // Round-robin pick among the capture queues, starting after the source
  // picked last. The pointer's value after reset is not specified, so until
  // the first pick the bench presents events of one source a cycle at most.
  function automatic int pick_source();
    // verilator no_inline_task
    int found = -1;
    int held = 0;
    if (rr_last < 0) begin
      for (int s = 0; s < SRCS; s++) begin
        if (cap_q[s].size() != 0) begin
          found = s;
          held++;
        end
      end
      check(held <= 1, $sformatf("first pick after reset among %0d queues", held));
      return found;
    end
    for (int i = 1; i <= SRCS; i++) begin
      found = (rr_last + i) % SRCS;
      if (cap_q[found].size() != 0) return found;
    end
    return -1;
  endfunction

  // Capture and routing model, one call per cycle after the reverse reads
  // of the cycle are seen. An event presented in cycle T is registered, and
  // at the end of T + 1 joins its queue or, with 4 places taken in that
  // cycle, is lost. An idle router picks in the cycle a queue holds an event,
  // and both the report to the fabric manager and a line event's reverse read
  // start three cycles after the pick. A time-out or dropped beat keeps the
  // router 3 cycles, and a line event until 6 cycles after its grant, or 9
  // plus one per reported host.
  function automatic void model_step();
    // verilator no_inline_task
    int id;
    int s;
    int hosts;
    int fm_only_in;
    int fm_only_lost;
    entry_t fm;

    // the pick of three cycles before, seen at the ports
    if (fm_due.size() != 0 && fm_due[0] == cycle) begin
      check(bg_fm_event, $sformatf(
            "no report to the fabric manager for the pick of cycle %0d", cycle - PICK_TO_REPORT));
      void'(fm_due.pop_front());
    end else begin
      check(!bg_fm_event, "report to the fabric manager with no pick three cycles before");
    end
    if (req_due.size() != 0 && req_due[0] == cycle) begin
      void'(req_due.pop_front());
      id = req_due_event.pop_front();
      check(req_new && req_event == id, $sformatf(
            "reverse read of block %0d (source %0d) not started three cycles after its pick",
            events[id].pool[31:21],
            events[id].src
            ));
    end else begin
      check(!req_new, "reverse read with no line event picked three cycles before");
    end

    // the router is free again a fixed time after the grant
    if (route_wait >= 0 && log_rev_req && log_rev_gnt) begin
      hosts = $countones(cur_left);
      next_pick = cycle + (hosts == 0 ? GRANT_TO_IDLE : GRANT_TO_IDLE_HOSTS + hosts);
      route_wait = -1;
    end

    if (route_wait < 0 && cycle >= next_pick) begin
      s = pick_source();
      if (s >= 0) begin
        id = cap_q[s].pop_front();
        rr_last = s;
        events[id].t_pick = cycle;
        fm.kind = events[id].kind;
        fm.info = events[id].info;
        fm.avalid = !fm_only(fm.kind);
        fm.line = fm.avalid ? {14'd0, events[id].pool} : '0;
        pending[LOG_FM].push_back(fm);
        fm_due.push_back(cycle + PICK_TO_REPORT);
        if (fm.avalid) begin
          req_due.push_back(cycle + PICK_TO_REPORT);
          req_due_event.push_back(id);
          route_wait = id;
        end else begin
          next_pick = cycle + FM_ONLY_BUSY;
        end
      end
    end

    // Captures of the events presented in the cycle before. The pick of this
    // cycle frees its place for them, as a pop does in the logs.
    fm_only_in   = 0;
    fm_only_lost = 0;
    while (arriving.size() != 0 && events[arriving[0]].t_in < cycle) begin
      id = arriving.pop_front();
      s  = events[id].src;
      check(events[id].t_in == cycle - 1, $sformatf(
            "event of cycle %0d not captured", events[id].t_in));
      fm_only_in += int'(fm_only(events[id].kind));
      if (cap_q[s].size() >= CAP_DEPTH) begin
        events[id].lost = 1;
        fm_only_lost += int'(fm_only(events[id].kind));
        ovf_due.push_back(cycle + LOSS_TO_OVF);
      end else begin
        cap_q[s].push_back(id);
      end
    end
    if (fm_only_in >= 2 && host_log[LOG_FM].size() == LOG_DEPTH) contested_full++;
    if (fm_only_lost >= 2) lost_together++;
  endfunction

  // until the first pick after reset, events of one source a cycle
  function automatic bit alone_ok(int events_before);
    // verilator no_inline_task
    return rr_last >= 0 || events.size() == events_before;
  endfunction

  // the bench's own decode of the region, and the host log state seen by the request
  function automatic void register_seen();
    // verilator no_inline_task
    int l = int'(log_reg_addr[7:4]) - 4;
    int index = int'(log_reg_addr[3:2]);
    bit mapped = l >= 0 && l <= LOG_FM && log_reg_addr[1:0] == 2'b00;
    entry_t e;
    bit held;
    answer_due   = 1;
    answer_addr  = log_reg_addr;
    answer_err   = !mapped || (log_reg_we != (index == 3));
    answer_data  = '0;
    answer_check = 1;
    if (answer_err) return;
    if (log_reg_we) begin
      if (log_reg_strb[0]) begin
        pop_prev[l]   = log_reg_wdata[0];
        clear_prev[l] = log_reg_wdata[1];
      end
      return;
    end
    held = host_log[l].size() != 0;
    if (held) e = host_log[l][0];
    else e = '{kind: 0, info: 0, avalid: 0, line: 0};
    case (index)
      0: answer_data = head_word(held, e, host_log[l].size(), ovf_model[l]);
      1: answer_data = {e.line[25:0], 6'd0};
      default: answer_data = {12'd0, e.line[45:26]};
    endcase
  endfunction

  // the cycle's ports, sampled at the edge
  logic [ 1:0] xhost;
  logic [31:0] xdpa;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      reg_busy = 0;
      dec_bg_xlt_vld <= 1'b0;
      mem_r_vld <= '0;
      mem_b_vld <= '0;
      mem_r_drop <= '0;
      mem_b_drop <= '0;
      sf_to_vld <= 1'b0;
      gnt_allow <= 1'b0;
    end else begin
      cycle++;

      // logs: pops of the cycle before the last, then that cycle's reports
      logs_update();
      fm_pulses += int'(bg_fm_event);

      // register answers, one per request
      if (log_reg_done) begin
        check(reg_busy, "register answer with no request");
        reg_busy = 0;
        if (answer_due) begin
          check(log_reg_err == answer_err, $sformatf(
                "register 0x%02x: error %0d, expected %0d", answer_addr, log_reg_err, answer_err));
          if (answer_check) begin
            check(
                log_reg_rdata == answer_data, $sformatf(
                "register 0x%02x: 0x%08x, expected 0x%08x", answer_addr, log_reg_rdata, answer_data
                ));
          end
        end
        answer_due = 0;
      end
      check(!log_reg_err || log_reg_done, "register error without an answer");
      if (log_reg_req) begin
        check(!reg_busy, "register request while one is open");
        reg_busy = 1;
        register_seen();
      end

      // reverse reads
      req_new = 0;
      if (log_rev_req && !req_seen) begin
        req_seen = 1;
        req_new  = 1;
        req_starts++;
        request_seen(log_rev_addr);
      end else if (log_rev_req) begin
        if (req_event >= 0) begin
          check(log_rev_addr == events[req_event].pool[31:21],
                "reverse read address changed while waiting");
        end
      end
      if (log_rev_req && log_rev_gnt) begin
        check(cur_left == '0, $sformatf("hosts 0x%0x of the last event never translated", cur_left
              ));
        req_seen   = 0;
        grant_edge = cycle;
        if (req_event >= 0) begin
          route(req_event);
          cur_event = req_event;
          cur_grant = cycle;
        end
      end

      // a line event's report to the fabric manager is pushed as its reverse read starts
      if (bg_fm_event && req_new) line_pulses++;
      model_step();

      // reverse data two cycles after the grant, other traffic on the bus otherwise
      if (rev_pending) map_rev_rdata <= rev_table[rev_pending_addr];
      else map_rev_rdata <= 53'({$urandom, $urandom});
      rev_pending = log_rev_req && log_rev_gnt;
      rev_pending_addr = log_rev_addr;
      gnt_allow <= !stall && $urandom_range(0, 99) >= refuse_rate;

      // translations: only hosts of the current event, each once, after its entry arrived
      if (bg_xlt_vld) begin
        xhost = bg_xlt_host;
        xdpa  = bg_xlt_dpa_line;
        check(cur_event >= 0 && cur_left[xhost], $sformatf(
              "translation for host %0d, which the event does not report to", xhost));
        if (cur_event >= 0 && cur_left[xhost]) begin
          check(xdpa == cur_dpa[xhost], $sformatf(
                "translation of dpa line 0x%08x for host %0d, expected 0x%08x",
                xdpa,
                xhost,
                cur_dpa[xhost]
                ));
          check(cycle >= cur_grant + 2, "translation before the reverse entry arrived");
          cur_left[xhost] = 1'b0;
        end
      end
      dec_bg_xlt_vld <= xlt_pipe_vld[1];
      if (xlt_pipe_vld[1]) begin
        dec_bg_xlt_hit  <= xlt_hit(xlt_pipe_host[1], xlt_pipe_dpa[1]);
        dec_bg_xlt_line <= xlt_line(xlt_pipe_host[1], xlt_pipe_dpa[1]);
      end else begin
        dec_bg_xlt_hit  <= 1'($urandom);
        dec_bg_xlt_line <= {14'($urandom), $urandom};
      end
      xlt_pipe_vld[1]  = xlt_pipe_vld[0];
      xlt_pipe_host[1] = xlt_pipe_host[0];
      xlt_pipe_dpa[1]  = xlt_pipe_dpa[0];
      xlt_pipe_vld[0]  = bg_xlt_vld;
      xlt_pipe_host[0] = bg_xlt_host;
      xlt_pipe_dpa[0]  = bg_xlt_dpa_line;

      // quiet cycles: no routing seen at the ports
      if (log_rev_req || bg_xlt_vld || dec_bg_xlt_vld || bg_err_event != '0 || bg_fm_event ||
          inject) begin
        quiet = 0;
      end else begin
        quiet++;
      end

      // new events
      mem_r_vld <= '0;
      mem_b_vld <= '0;
      mem_r_drop <= '0;
      mem_b_drop <= '0;
      mem_r_drop_id <= 2'($urandom);
      mem_r_drop_last <= 2'($urandom);
      sf_to_vld <= 1'b0;
      mem_r_rid <= {2{11'($urandom)}};
      mem_b_rid <= {2{11'($urandom)}};
      mem_r_poison <= 2'($urandom);
      mem_b_err <= 2'($urandom);
      sf_to_hosts <= 4'($urandom);
      if (inject) begin
        automatic int events_before = events.size();
        automatic bit timeout;
        for (int c = 0; c < CHANS; c++) begin
          if ($urandom_range(0, 99) < density[c] && alone_ok(events_before)) drive_read(c);
          if ($urandom_range(0, 99) < density[CHANS+c] && alone_ok(events_before)) drive_write(c);
        end
        timeout = $urandom_range(0, 99) < density[SRC_TO];
        if (timeout && proto_from(SRC_TO) && alone_ok(events_before)) begin
          automatic logic [3:0] hosts = 4'($urandom_range(1, 15));
          sf_to_vld   <= 1'b1;
          sf_to_hosts <= hosts;
          void'(new_event(SRC_TO, KIND_SNP_TIMEOUT, hosts, '0));
        end
      end
    end
  end

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  // one register access; the answer may take several cycles
  task automatic reg_access(bit we, logic [7:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    int wait_cycles = 0;
    log_reg_req   <= 1'b1;
    log_reg_we    <= we;
    log_reg_addr  <= addr;
    log_reg_wdata <= wdata;
    log_reg_strb  <= strb;
    @(posedge clk);
    log_reg_req   <= 1'b0;
    log_reg_addr  <= 8'($urandom);
    log_reg_wdata <= $urandom;
    do begin
      @(posedge clk);
      wait_cycles++;
    end while (!log_reg_done && wait_cycles < REG_TIMEOUT);
    check(log_reg_done, $sformatf("register 0x%02x not answered", addr));
    rdata = log_reg_rdata;
    err   = log_reg_err;
  endtask

  function automatic logic [7:0] log_base(int l);
    // verilator no_inline_task
    return 8'h40 + 8'(16 * l);
  endfunction

  // an access the unit must refuse, at any time
  task automatic bad_access();
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    bit we;
    logic [7:0] addr;
    case ($urandom_range(
        0, 4
    ))
      0: begin
        we   = 1;
        addr = log_base($urandom_range(0, 4)) + 8'(4 * $urandom_range(0, 2));
      end
      1: begin
        we   = 0;
        addr = log_base($urandom_range(0, 4)) + 8'hC;
      end
      2: begin
        we   = 1'($urandom_range(0, 1));
        addr = log_base($urandom_range(0, 4)) + 8'($urandom_range(1, 15));
        if (addr[1:0] == 2'b00) addr[0] = 1'b1;
      end
      3: begin
        we   = 1'($urandom_range(0, 1));
        addr = {2'($urandom), 4'($urandom), 2'b00} & 8'h3C;
      end
      default: begin
        we   = 1'($urandom_range(0, 1));
        addr = 8'h90 + 8'(4 * $urandom_range(0, 27));
      end
    endcase
    reg_access(we, addr, $urandom, 4'($urandom), d, err);
    check(err, $sformatf("%s of 0x%02x not refused", we ? "write" : "read", addr));
  endtask

  // an access during traffic, checked against the model of its request cycle
  task automatic live_access(bit pops);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    int l = $urandom_range(0, 4);
    int index = $urandom_range(0, 2);
    logic [31:0] action = $urandom_range(1, 3) | ($urandom & 32'hFFFF_FFFC);
    if (pops && l != LOG_FM && $urandom_range(0, 1) == 0) begin
      if (action[1] && $urandom_range(0, 3) != 0) action[1] = 1'b0;
      reg_access(1, log_base(l) + 8'hC, action, 4'($urandom), d, err);
      return;
    end
    reg_access(0, log_base(l) + 8'(4 * index), 0, 4'($urandom), d, err);
  endtask

  function automatic logic [31:0] head_word(bit vld, entry_t e, int count, int ovf);
    // verilator no_inline_task
    logic [31:0] w = '0;
    w[0] = vld;
    if (vld) begin
      w[3:1] = e.kind;
      w[7:4] = e.info;
      w[8]   = e.avalid;
    end
    w[15:12] = 4'(count);
    w[31:16] = 16'(ovf);
    return w;
  endfunction

  // drain one log through its registers, every answer checked as it arrives
  task automatic drain_log(int l, bit clear_ovf);
    // verilator no_inline_task
    logic [31:0] d;
    logic [31:0] lo;
    logic [31:0] hi;
    bit err;
    entry_t e;
    int count = host_log[l].size();
    int guard = 0;
    logic [7:0] base = log_base(l);
    logic [3:0] strb;
    while (guard < 3 * LOG_DEPTH) begin
      guard++;
      reg_access(0, base, 0, 4'($urandom), d, err);
      if (!d[0]) break;
      reg_access(0, base + 8'h4, 0, 4'hF, lo, err);
      reg_access(0, base + 8'h8, 0, 4'hF, hi, err);

      // a pop without the low strobe does nothing
      strb = 4'($urandom);
      if ($urandom_range(0, 3) != 0) strb[0] = 1'b1;
      reg_access(1, base + 8'hC, 32'h1, strb, d, err);
      if (strb[0]) count--;
    end
    check(count == 0, $sformatf("log %0d not drained, %0d entries left", l, count));

    // empty: a pop does nothing and the head shows only COUNT and OVERFLOW
    reg_access(1, base + 8'hC, 32'h1, 4'h1, d, err);
    reg_access(0, base, 0, 4'hF, d, err);
    check(d == head_word(0, e, 0, ovf_model[l]), $sformatf(
          "empty log %0d head 0x%08x, expected 0x%08x", l, d, head_word(0, e, 0, ovf_model[l])));
    reg_access(0, base + 8'h4, 0, 4'hF, lo, err);
    reg_access(0, base + 8'h8, 0, 4'hF, hi, err);
    check(lo == 0 && hi == 0, $sformatf("empty log %0d address 0x%08x_%08x", l, hi, lo));
    if (clear_ovf) begin
      reg_access(1, base + 8'hC, 32'h2 | $urandom & 32'hFFFF_FFFC, 4'h1, d, err);
      reg_access(0, base, 0, 4'hF, d, err);
      check(d == 32'd0, $sformatf("log %0d head 0x%08x after CLEAR_OVF", l, d));
    end
  endtask

  // every log and count after a burst has been routed
  task automatic check_burst(string name, bit clear_ovf);
    // verilator no_inline_task
    int routed_to;
    bit proto_kept;
    int lost_line = 0;
    int lost_other = 0;
    int order[$] = '{0, 1, 2, 3, 4};
    phase = name;
    check(cur_left == '0, $sformatf("hosts 0x%0x of the last event never translated", cur_left));
    check(!req_seen, "reverse read still open after the burst");
    for (int h = 0; h < HOSTS; h++) begin
      check(host_pulses[h] == reports[h] && pending[h].size() == 0, $sformatf(
            "host %0d: %0d event pulses, %0d reports expected", h, host_pulses[h], reports[h]));
    end
    routed_to = fm_pulses - grants;
    check(routed_to >= 0 && routed_to <= injected_src[SRC_TO] + injected_proto, $sformatf(
          "%0d fabric manager pulses for %0d routed line events, %0d time-outs and %0d dropped beats",
          fm_pulses,
          grants,
          injected_src[SRC_TO],
          injected_proto
          ));
    // a source that held at most its queue depth of events lost none
    proto_kept = 1;
    for (int s = 0; s < SRC_TO; s++)
      if (proto_src[s] != 0 && injected_src[s] > CAP_DEPTH) proto_kept = 0;
    if (injected_src[SRC_TO] <= 4 && proto_kept) begin
      check(routed_to == injected_src[SRC_TO] + injected_proto, $sformatf(
            "%0d of %0d time-outs and %0d dropped beats reported",
            routed_to,
            injected_src[SRC_TO],
            injected_proto
            ));
    end else if (injected_src[SRC_TO] <= 4) begin
      check(routed_to >= injected_src[SRC_TO], $sformatf(
            "%0d of %0d time-outs reported", routed_to, injected_src[SRC_TO]));
    end
    check(line_pulses == req_starts, $sformatf(
          "%0d reverse reads, %0d of them with the fabric manager's report", req_starts, line_pulses
          ));

    // every event lost in capture or picked, as the model has it
    check(arriving.size() == 0 && route_wait < 0 && fm_due.size() == 0 && ovf_due.size() == 0,
          "capture or routing still busy after the burst");
    for (int s = 0; s < SRCS; s++) begin
      check(cap_q[s].size() == 0, $sformatf(
            "source %0d: %0d events never picked", s, cap_q[s].size()));
    end
    foreach (events[i]) begin
      check(events[i].lost != (events[i].t_pick >= 0), $sformatf(
            "event %0d of source %0d: lost %0d, picked in cycle %0d",
            i,
            events[i].src,
            events[i].lost,
            events[i].t_pick
            ));
      if (!fm_only(events[i].kind)) begin
        check(events[i].lost == (events[i].t_req < 0), $sformatf(
              "line event %0d of source %0d: lost %0d, reverse read in cycle %0d",
              i,
              events[i].src,
              events[i].lost,
              events[i].t_req
              ));
      end
      if (events[i].kind == KIND_MEM_PROTO) begin
        proto_lost_total += int'(events[i].lost);
        proto_routed_total += int'(!events[i].lost);
      end
      if (fm_only(events[i].kind)) lost_other += int'(events[i].lost);
      else lost_line += int'(events[i].lost);
    end
    check(routed_to + grants == injected - lost_line - lost_other, $sformatf(
          "%0d reports to the fabric manager, %0d events kept",
          fm_pulses,
          injected - lost_line - lost_other
          ));

    order.shuffle();
    foreach (order[i]) drain_log(order[i], clear_ovf);
    $display(
        "%s: %0d events, %0d routed, %0d line events lost, %0d time-outs and dropped beats lost, %0d reports",
        name, injected, fm_pulses, lost_line, lost_other,
        reports[0] + reports[1] + reports[2] + reports[3]);
  endtask

  // one burst: traffic, then quiet with grants open, then the logs read back
  task automatic burst(string name, int cycles, int dens, int err, int refuse, bit stalls,
                       bit clear_ovf, bit pops);
    // verilator no_inline_task
    int t = 0;
    phase = name;
    clear_burst();
    if (proto_rate != 0) fm_only_src = proto_bursts++ % SRC_TO;
    new_round_tables();
    csr_chan_gran = 3'($urandom_range(0, 4));
    foreach (density[s]) density[s] = $urandom_range(dens / 2, dens);
    err_rate = err;
    refuse_rate = refuse;
    inject = 1;
    while (t < cycles) begin
      if (stalls && $urandom_range(0, 9) == 0) stall = !stall;
      case ($urandom_range(
          0, 9
      ))
        0: bad_access();
        1, 2: live_access(pops);
        default: run(4);
      endcase
      t += 4;
    end
    inject = 0;
    stall = 0;
    refuse_rate = refuse > 50 ? 50 : refuse;
    run(2);
    while (quiet < 64) run(1);
    check_burst(name, clear_ovf);
  endtask

  // wait for the next edge, after the monitor has run at it
  task automatic next_edge();
    // verilator no_inline_task
    @(posedge clk);
    #1;
  endtask

  task automatic one_event();
    // verilator no_inline_task
    int g = grants;
    next_edge();
    inject = 1;
    next_edge();
    inject = 0;
    while (grants == g) next_edge();
  endtask

  // A pop of a full host log in the cycle a report is pushed lets the report
  // in. The bench learns the grant-to-push distance from one report and then
  // aims each pop at that cycle.
  task automatic pop_at_push(int tries);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    int distance;
    int pop_edge;
    phase = "pop at push";
    clear_burst();
    for (int b = 0; b < BLOCKS; b++) begin
      rev_table[b] = random_rev();
      rev_table[b][8:0] = {4'b0001, 2'b00, PD_BLK_OWNED};
    end
    foreach (density[s]) density[s] = 0;
    density[0] = 100;
    err_rate = 100;
    refuse_rate = 0;
    for (int i = 0; i < LOG_DEPTH + 2; i++) begin
      one_event();
      while (quiet < 16) next_edge();
    end
    distance = pulse_edge - 2 - (grant_edge - 1);
    for (int i = 0; i < tries; i++) begin
      one_event();
      repeat (distance - 1) next_edge();
      pop_edge = cycle;
      reg_access(1, log_base(0) + 8'hC, 32'h1, 4'h1, d, err);
      while (quiet < 16) next_edge();
      check(pulse_edge - 2 == pop_edge, $sformatf(
            "pop in cycle %0d missed the report pushed in cycle %0d", pop_edge, pulse_edge - 2));
      reg_access(0, log_base(0), 0, 4'hF, d, err);
    end
    check_burst("pop at push", 1);
  endtask

  int seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    csr_chan_gran = 0;
    mem_r_vld = 0;
    mem_r_rid = 0;
    mem_r_line = 0;
    mem_r_poison = 0;
    mem_r_corr = 0;
    mem_b_vld = 0;
    mem_b_rid = 0;
    mem_b_line = 0;
    mem_b_err = 0;
    mem_r_drop = 0;
    mem_r_drop_id = 0;
    mem_r_drop_last = 0;
    mem_b_drop = 0;
    proto_rate = 0;
    proto_bursts = 0;
    proto_all = 0;
    contested_full = 0;
    lost_together = 0;
    proto_lost_total = 0;
    proto_routed_total = 0;
    sf_to_vld = 0;
    sf_to_hosts = 0;
    map_rev_rdata = 0;
    dec_bg_xlt_vld = 0;
    dec_bg_xlt_hit = 0;
    dec_bg_xlt_line = 0;
    log_reg_req = 0;
    log_reg_we = 0;
    log_reg_addr = 0;
    log_reg_wdata = 0;
    log_reg_strb = 0;
    inject = 0;
    stall = 0;
    noise_only = 0;
    every_host = 0;
    foreach (density[s]) density[s] = 0;
    phase = "reset";

    run(4);
    rst_n = 1;
    run(20);

    // sparse events: nothing lost, few reports, every routing seen alone
    for (int i = 0; i < 6; i++) begin
      burst($sformatf("sparse %0d", i), 400, 2, 30, 20, 0, 1'(i % 2), i >= 3);
    end

    // noise only: returns that are not errors are never logged
    noise_only = 1;
    burst("noise", 2000, 80, 0, 0, 0, 0, 0);
    noise_only = 0;

    // bursts that overflow the queues and the logs, with grant refusals and stalls
    for (int i = 0; i < 8; i++) begin
      burst($sformatf("flood %0d", i), 300 + 100 * i, 60, 50, 10 * i, i >= 3, i % 3 == 2,
            1'(i % 2));
    end

    // beats dropped by pd_mem: fabric manager only, with no address, alone and
    // among line events and time-outs
    for (int i = 0; i < 4; i++) begin
      proto_rate = 40;
      burst($sformatf("dropped beats sparse %0d", i), 400, 2, 30, 20, 0, 1'(i % 2), i >= 2);
    end
    proto_rate = 100;
    burst("dropped beats only", 600, 2, 0, 0, 0, 0, 0);
    for (int i = 0; i < 4; i++) begin
      proto_rate = 30;
      burst($sformatf("dropped beats flood %0d", i), 400 + 100 * i, 60, 50, 20 * i, i >= 2,
            1'(i % 2), 1'(i % 2));
    end
    proto_rate = 100;
    burst("dropped beats only flood", 800, 60, 0, 0, 0, 1, 0);

    // dropped beats on every channel and time-outs in the same cycles, the
    // fabric manager's log full and the queues overflowing
    proto_all = 1;
    for (int i = 0; i < 4; i++) begin
      proto_rate = 30 + 20 * i;
      burst($sformatf("dropped beats every source %0d", i), 600 + 100 * i, 60 + 10 * i, 50, 20 * i,
            i >= 2, 1'(i % 2), 1'(i % 2));
    end
    proto_rate = 100;
    burst("dropped beats every source only", 800, 100, 0, 0, 0, 1, 0);
    proto_all = 0;
    check(contested_full > 0 && lost_together > 0, $sformatf(
          "time-outs and dropped beats of several sources in one cycle: %0d with the log full, %0d with two or more lost",
          contested_full,
          lost_together
          ));
    $display(
        "time-outs and dropped beats of several sources in one cycle: %0d with the log full, %0d with two or more lost",
        contested_full, lost_together);
    proto_rate = 0;
    check(proto_lost_total > 0 && proto_routed_total > 0, $sformatf(
          "dropped beats: %0d lost and %0d routed over the bursts",
          proto_lost_total,
          proto_routed_total
          ));
    $display("dropped beats: %0d lost and %0d routed over the bursts", proto_lost_total,
             proto_routed_total);

    pop_at_push(6);

    // a reset in the middle of a burst clears queues, logs and counts
    clear_burst();
    inject = 1;
    foreach (density[s]) density[s] = 50;
    err_rate = 50;
    run(100 + $urandom_range(0, 50));
    inject = 0;
    rst_n  = 0;
    run(3);
    rst_n = 1;
    run(5);
    burst("after reset", 300, 20, 40, 30, 0, 0, 1);

    // time-out flood: OVERFLOW of the fabric manager's log saturates
    foreach (density[s]) density[s] = 0;
    clear_burst();
    density[SRC_TO] = 100;
    inject = 1;
    phase = "saturate";
    run(70000);
    inject = 0;
    while (quiet < 64) run(1);
    check_burst("saturate", 0);
    check(ovf_model[LOG_FM] == OVF_MAX, "fabric manager overflow model did not saturate");
    burst("after saturate", 400, 10, 50, 0, 0, 1, 1);

    // host logs: every block is shared by all four hosts and nothing is popped, so each routed
    // event drops one report per host once its log is full; OVERFLOW must stop at 0xFFFF
    every_host = 1;
    begin
      automatic int rounds = 0;
      automatic int low = 0;
      do begin
        burst($sformatf("host saturate %0d", rounds), 12000, 8, 100, 0, 0, 0, 0);
        low = OVF_MAX;
        for (int h = 0; h < HOSTS; h++) if (ovf_model[h] < low) low = ovf_model[h];
        rounds++;
      end while (low < OVF_MAX && rounds < 200);
      check(low == OVF_MAX, $sformatf("host OVERFLOW model at %0d after %0d bursts", low, rounds));
      burst("host held", 12000, 8, 100, 0, 0, 0, 0);
      for (int h = 0; h < HOSTS; h++)
      check(ovf_model[h] == OVF_MAX && reports[h] > LOG_DEPTH, $sformatf(
            "host %0d: OVERFLOW %0d with %0d reports after saturation", h, ovf_model[h], reports[h]
            ));
    end
    every_host = 0;
    burst("host clear", 400, 10, 50, 0, 0, 1, 1);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_bg_log unit test failed");
    $finish;
  end

endmodule
