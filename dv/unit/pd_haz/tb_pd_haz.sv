module tb_pd_haz;

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam longint WATCHDOG_CYCLES = 400_000;
  localparam int DRAIN_CYCLES = 5_000;
  localparam int HOT_LINES = 4;
  localparam int GROUP_LINES = 8;
  localparam int SETS = 256;
  localparam int WB_WAIT_BOUND = 3;

  typedef logic [PD_LD_W-1:0] desc_t;
  typedef logic [PD_CLINE_W-1:0] line_t;

  longint cycle;

  typedef struct {
    desc_t  desc;
    line_t  line;
    bit     issued;
    bit     retired;
    bit     written_back;
    int     hidx;
    longint grant_cycle;
    longint issue_cycle;
    longint wb_issue_cycle;
    longint retire_cycle;
  } request_t;

  // reference model of per-line order
  // every line keeps its unretired requests in grant order. A request may be
  // issued only from the head of its line, and only one entry index can be in
  // memory for one request at a time. A scrub read returned corrected stays at
  // the head of its line until the B of its write-back, which must issue on
  // the read's entry.
  class order_model;
    request_t requests[int];
    int       line_queue       [line_t][$];
    int       entry_owner[int];
    int       passed;
    int       failed;
    int       live;

    function automatic request_t get(int seq);
      return requests[seq];
    endfunction

    function automatic int seq_of(desc_t desc);
      return {desc[PD_LD_SLOT_LSB+:9], desc[PD_LD_RID_LSB+:PD_RID_W]};
    endfunction

    function automatic void check(bit ok, string what);
      if (ok) begin
        passed++;
      end else begin
        failed++;
        if (failed <= 20) $display("ERROR at cycle %0d: %s", cycle, what);
      end
    endfunction

    function automatic void grant(desc_t desc, longint now);
      int seq = seq_of(desc);
      request_t req;
      req.desc = desc;
      req.line = desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
      req.issued = 0;
      req.retired = 0;
      req.written_back = 0;
      req.hidx = -1;
      req.grant_cycle = now;
      req.issue_cycle = -1;
      req.wb_issue_cycle = -1;
      req.retire_cycle = -1;
      check(!requests.exists(seq), $sformatf("sequence %0d granted twice", seq));
      requests[seq] = req;
      line_queue[req.line].push_back(seq);
      live++;
    endfunction

    function automatic void issue(desc_t desc, int hidx, longint now);
      int seq = seq_of(desc);
      line_t line = desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
      bit ok;
      if (!requests.exists(seq) || requests[seq].issued) begin
        check(0, $sformatf("issue of %0d not granted or issued twice", seq));
        return;
      end
      ok = requests[seq].desc === desc;
      ok = ok && line_queue.exists(line) && line_queue[line].size() != 0;
      ok = ok && line_queue[line][0] == seq;
      ok = ok && !entry_owner.exists(hidx);
      check(ok, $sformatf(
            "issue of %0d line %h entry %0d at cycle %0d out of order or entry busy",
            seq,
            line,
            hidx,
            now
            ));
      requests[seq].issued = 1;
      requests[seq].hidx = hidx;
      requests[seq].issue_cycle = now;
      entry_owner[hidx] = seq;
    endfunction

    function automatic void issue_wb(desc_t desc, int hidx, longint now);
      int seq = seq_of(desc);
      desc_t read_desc;
      bit ok;
      if (!requests.exists(
              seq
          ) || !requests[seq].issued || requests[seq].retired || requests[seq].written_back) begin
        check(0, $sformatf("write-back of %0d without a held scrub read", seq));
        return;
      end
      read_desc = requests[seq].desc;
      read_desc[PD_LD_OP_LSB+:3] = PD_LOP_SCRUB_WB;
      ok = requests[seq].desc[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_RD && desc === read_desc;
      ok = ok && requests[seq].hidx == hidx && entry_owner.exists(hidx) && entry_owner[hidx] == seq;
      ok = ok && line_queue[requests[seq].line][0] == seq;
      check(ok, $sformatf(
            "write-back of %0d entry %0d at cycle %0d not on its read's entry", seq, hidx, now));
      requests[seq].written_back   = 1;
      requests[seq].wb_issue_cycle = now;
    endfunction

    function automatic void retire(int hidx, longint now);
      int seq;
      line_t line;
      if (!entry_owner.exists(hidx)) begin
        check(0, $sformatf("retire of idle entry %0d", hidx));
        return;
      end
      seq = entry_owner[hidx];
      entry_owner.delete(hidx);
      line = requests[seq].line;
      check(line_queue[line][0] == seq, $sformatf("retire of %0d not at the head", seq));
      void'(line_queue[line].pop_front());
      if (line_queue[line].size() == 0) line_queue.delete(line);
      requests[seq].retired = 1;
      requests[seq].retire_cycle = now;
      live--;
    endfunction
  endclass

  // memory side: retires issued requests after a random delay
  typedef struct {
    int     hidx;
    int     seq;
    bit     write;
    bit     corrected;
    longint due;
  } outstanding_t;

  typedef struct {
    desc_t desc;
    logic [PD_HAZ_W-1:0] hidx;
  } writeback_t;

  logic                        clk;
  logic                        rst_n;
  logic                        qos_gnt_vld;
  desc_t                       qos_gnt_desc;
  logic                        haz_stop;
  logic                        haz_iss_vld;
  desc_t                       haz_iss_desc;
  logic         [PD_HAZ_W-1:0] haz_iss_hidx;
  logic                        sf_stop;
  logic                        haz_nxt_vld;
  logic                        haz_nxt_shared;
  line_t                       haz_nxt_line;
  logic                        mem_r_vld;
  logic         [PD_HAZ_W-1:0] mem_r_hidx;
  logic                        mem_b_vld;
  logic         [PD_HAZ_W-1:0] mem_b_hidx;
  logic                        bg_wb_vld;
  desc_t                       bg_wb_desc;
  logic         [PD_HAZ_W-1:0] bg_wb_hidx;
  logic                        haz_wb_take;

  order_model                  model;
  int                          next_seq;
  outstanding_t                memory               [          $];
  bit                          hold                 [int];
  int                          delay_min;
  int                          delay_max;
  int                          sf_stop_pct;
  int                          issues_after_stop;
  longint                      release_due          [          $];
  bit                          full_slack;
  int                          lane;
  bit                          stop_seen;
  int                          slack_left;
  int                          lane_peak;
  int                          seen_takeover;
  int                          seen_join_promoted;
  int                          seen_set_full;
  int                          seen_queue_hit;
  int                          seen_recheck_park;
  int                          seen_wake;
  int                          seen_successor_go;
  int                          stop_cycles;
  int                          seen_double_retire;
  int                          seen_reinj_win;
  line_t                       hot                  [  HOT_LINES];
  line_t                       group                [GROUP_LINES];
  bit                          corrected            [int];
  longint                      return_cycle         [int];
  writeback_t                  wb_queue             [          $];
  bit                          sf_stop_force;
  int                          scrub_pct;
  int                          corr_pct;
  int                          wb_wait;
  int                          wb_wait_peak;
  int                          wb_takes;
  int                          wb_full_takes;
  int                          seen_wb_beats_holder;
  int                          seen_wb_behind_reinj;
  int                          seen_wb_stopped;
  int                          seen_wb_waiters;
  longint                      wb_take_cycle;
  int                          seen_reinj_busy;
  longint                      stop_fall_cycle;
  int                          wb_bound_takes;

  pd_haz u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .qos_gnt_vld   (qos_gnt_vld),
      .qos_gnt_desc  (qos_gnt_desc),
      .haz_stop      (haz_stop),
      .haz_iss_vld   (haz_iss_vld),
      .haz_iss_desc  (haz_iss_desc),
      .haz_iss_hidx  (haz_iss_hidx),
      .sf_stop       (sf_stop),
      .bg_wb_vld     (bg_wb_vld),
      .bg_wb_desc    (bg_wb_desc),
      .bg_wb_hidx    (bg_wb_hidx),
      .haz_wb_take   (haz_wb_take),
      .haz_nxt_vld   (haz_nxt_vld),
      .haz_nxt_shared(haz_nxt_shared),
      .haz_nxt_line  (haz_nxt_line),
      .mem_r_vld     (mem_r_vld),
      .mem_r_hidx    (mem_r_hidx),
      .mem_b_vld     (mem_b_vld),
      .mem_b_hidx    (mem_b_hidx)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= !rst_n ? 0 : cycle + 1;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: no finish after %0d cycles", cycle);
  end

  // monitor
  always @(posedge clk) begin
    if (rst_n) begin
      if (qos_gnt_vld) model.grant(qos_gnt_desc, cycle);
      if (mem_r_vld) model.retire(int'(mem_r_hidx), cycle);
      if (mem_b_vld) model.retire(int'(mem_b_hidx), cycle);
      if (haz_iss_vld && haz_iss_desc[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_WB) begin
        model.issue_wb(haz_iss_desc, int'(haz_iss_hidx), cycle);
      end else if (haz_iss_vld) begin
        model.issue(haz_iss_desc, int'(haz_iss_hidx), cycle);
      end
      if (haz_wb_take) begin
        wb_take_cycle <= cycle;
        if (wb_wait == WB_WAIT_BOUND) wb_bound_takes++;
        model.check(bg_wb_vld && !sf_stop, "write-back taken only when offered and sf_stop low");
        model.check(
            haz_nxt_vld && haz_nxt_shared == bg_wb_desc[PD_LD_SHARED] &&
                    haz_nxt_line == bg_wb_desc[PD_LD_CLINE_LSB+:PD_CLINE_W],
            "candidate names the write-back before it issues");
      end
      if (bg_wb_vld && !sf_stop && !haz_wb_take) begin
        model.check(wb_wait < WB_WAIT_BOUND, $sformatf(
                    "write-back taken within %0d cycles with sf_stop low", WB_WAIT_BOUND));
        wb_wait <= wb_wait + 1;
        if (wb_wait + 1 > wb_wait_peak) wb_wait_peak <= wb_wait + 1;
      end else if (haz_wb_take) begin
        wb_wait <= 0;
      end
      if (sf_stop && haz_iss_vld) begin
        model.check(issues_after_stop < PD_STOP_SLACK - 1, "issue slack after sf_stop");
      end
      issues_after_stop <= !sf_stop ? 0 : issues_after_stop + int'(haz_iss_vld);
      if (sf_stop) stop_fall_cycle <= cycle + 1;
    end else begin
      issues_after_stop <= 0;
      wb_wait <= 0;
    end
  end

  // events the random phases must reach
  always @(posedge clk) begin
    if (!rst_n) begin
      seen_takeover <= 0;
      seen_join_promoted <= 0;
      seen_set_full <= 0;
      seen_queue_hit <= 0;
      seen_recheck_park <= 0;
      seen_wake <= 0;
      seen_successor_go <= 0;
      stop_cycles <= 0;
      seen_double_retire <= 0;
      seen_reinj_win <= 0;
      wb_takes <= 0;
      wb_full_takes <= 0;
      seen_wb_beats_holder <= 0;
      seen_wb_behind_reinj <= 0;
      seen_wb_stopped <= 0;
      seen_wb_waiters <= 0;
      seen_reinj_busy <= 0;
    end else begin
      seen_takeover <= seen_takeover + int'(u_dut.takeover_s2);
      seen_join_promoted <= seen_join_promoted +
          int'(u_dut.join_s2 && |(u_dut.u_park.tail_hit &
                                  (u_dut.u_park.head_rd_hit | u_dut.u_park.head_wr_hit)));
      seen_set_full <= seen_set_full + int'(u_dut.enqueue_s2 && !u_dut.hit_s2);
      seen_queue_hit <= seen_queue_hit + int'(u_dut.enqueue_s2 && u_dut.hit_s2);
      seen_recheck_park <= seen_recheck_park + int'(u_dut.recheck_s2 && u_dut.park_vld);
      seen_wake <= seen_wake + int'(|u_dut.u_park.wake_hit);
      seen_successor_go <= seen_successor_go +
          int'(|u_dut.u_park.queue_successor && u_dut.u_park.unlink_room);
      stop_cycles <= stop_cycles + int'(haz_stop);
      seen_double_retire <= seen_double_retire + int'(mem_r_vld && mem_b_vld);
      seen_reinj_win <= seen_reinj_win + int'(u_dut.reinj_vld && u_dut.holder_s2);
      wb_takes <= wb_takes + int'(haz_wb_take);
      wb_full_takes <= wb_full_takes + int'(haz_wb_take && park_count() == PD_PARK_DEPTH);
      seen_wb_beats_holder <= seen_wb_beats_holder + int'(haz_wb_take && u_dut.holder_s2);
      seen_wb_behind_reinj <= seen_wb_behind_reinj + int'(bg_wb_vld && !sf_stop && u_dut.reinj_vld);
      seen_wb_stopped <= seen_wb_stopped + int'(bg_wb_vld && sf_stop);
      seen_wb_waiters <= seen_wb_waiters + int'(haz_wb_take && waiters_on(bg_wb_hidx) != 0);
      seen_reinj_busy <= seen_reinj_busy + int'(u_dut.reinj_vld);
    end
  end

  // memory responder, and the write-back side of pd_bg
  // a scrub read marked corrected returns to pd_bg only, as pd_top gates its R
  // away from pd_haz. Its write-back is offered from the next cycle and held
  // until taken, one at a time, as pd_bg's registered outputs are.
  always @(posedge clk) begin
    int picked_rd;
    int picked_wr;
    if (!rst_n) begin
      memory.delete();
      wb_queue.delete();
      mem_r_vld <= 1'b0;
      mem_b_vld <= 1'b0;
      sf_stop   <= 1'b0;
      bg_wb_vld <= 1'b0;
    end else begin
      if (haz_iss_vld) begin
        outstanding_t item;
        item.hidx = int'(haz_iss_hidx);
        item.seq = model.seq_of(haz_iss_desc);
        item.write = !(haz_iss_desc[PD_LD_OP_LSB+:3] inside {PD_LOP_RD, PD_LOP_SCRUB_RD});
        item.corrected = haz_iss_desc[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_RD &&
            corrected.exists(item.seq) && corrected[item.seq];
        item.due = cycle + longint'($urandom_range(delay_max, delay_min));
        memory.push_back(item);
      end
      if (haz_wb_take) void'(wb_queue.pop_front());
      picked_rd = -1;
      picked_wr = -1;
      foreach (memory[i]) begin
        if (memory[i].due <= cycle && !hold.exists(memory[i].seq)) begin
          if (!memory[i].write && picked_rd < 0) picked_rd = i;
          if (memory[i].write && picked_wr < 0) picked_wr = i;
        end
      end
      mem_r_vld <= picked_rd >= 0 && !memory[picked_rd].corrected;
      mem_b_vld <= picked_wr >= 0;
      if (picked_rd >= 0) return_cycle[memory[picked_rd].seq] = cycle + 1;
      if (picked_rd >= 0 && memory[picked_rd].corrected) begin
        writeback_t wb;
        wb.desc = model.get(memory[picked_rd].seq).desc;
        wb.desc[PD_LD_OP_LSB+:3] = PD_LOP_SCRUB_WB;
        wb.hidx = memory[picked_rd].hidx[PD_HAZ_W-1:0];
        wb_queue.push_back(wb);
      end
      if (picked_rd >= 0) mem_r_hidx <= memory[picked_rd].hidx[PD_HAZ_W-1:0];
      if (picked_wr >= 0) mem_b_hidx <= memory[picked_wr].hidx[PD_HAZ_W-1:0];
      if (picked_rd > picked_wr) begin
        memory.delete(picked_rd);
        if (picked_wr >= 0) memory.delete(picked_wr);
      end else begin
        if (picked_wr >= 0) memory.delete(picked_wr);
        if (picked_rd >= 0) memory.delete(picked_rd);
      end
      if (sf_stop_force) sf_stop <= 1'b1;
      else if (sf_stop_pct == 0) sf_stop <= 1'b0;
      else if ($urandom_range(99) < sf_stop_pct) sf_stop <= !sf_stop;
      bg_wb_vld <= wb_queue.size() != 0;
      if (wb_queue.size() != 0) begin
        bg_wb_desc <= wb_queue[0].desc;
        bg_wb_hidx <= wb_queue[0].hidx;
      end
    end
  end

  function automatic int park_count();
    return $countones(
        u_dut.u_park.slot_wait_q | u_dut.u_park.slot_ready_q | u_dut.u_park.slot_queue_q);
  endfunction

  function automatic int waiters_on(logic [PD_HAZ_W-1:0] hidx);
    int count = 0;
    for (int i = 0; i < PD_PARK_DEPTH; i++) begin
      if (u_dut.u_park.slot_wait_q[i] && u_dut.u_park.slot_hidx_q[i] == hidx) count++;
    end
    return count;
  endfunction

  // grant driver, standing in for pd_qos
  // grants change on the falling edge. The driver keeps at most PD_PARK_DEPTH
  // requests between grant and their release one to three cycles after issue,
  // as the snoop filter holds them, and sends at most PD_STOP_SLACK grants
  // from the cycle in which haz_stop rises.
  task automatic tick();
    @(negedge clk);
    if (qos_gnt_vld) lane++;
    if (haz_iss_vld && haz_iss_desc[PD_LD_OP_LSB+:3] != PD_LOP_SCRUB_WB) begin
      release_due.push_back(cycle + longint'($urandom_range(3, 1)));
    end
    while (release_due.size() != 0 && release_due[0] <= cycle) begin
      void'(release_due.pop_front());
      lane--;
    end
    if (lane > lane_peak) lane_peak = lane;
    if (haz_stop && !stop_seen) begin
      stop_seen  = 1;
      slack_left = full_slack ? PD_STOP_SLACK : $urandom_range(PD_STOP_SLACK);
    end else if (!haz_stop) begin
      stop_seen = 0;
    end
    qos_gnt_vld = 1'b0;
  endtask

  function automatic bit may_grant();
    return lane < PD_PARK_DEPTH && (!stop_seen || slack_left > 0);
  endfunction

  task automatic idle(int cycles);
    repeat (cycles) tick();
  endtask

  task automatic send(line_t line, logic [2:0] op, output int seq);
    desc_t desc;
    while (!may_grant()) tick();
    seq = next_seq++;
    desc = desc_t'({$urandom, $urandom, $urandom});
    desc[PD_LD_RID_LSB+:PD_RID_W] = seq[PD_RID_W-1:0];
    desc[PD_LD_SLOT_LSB+:9] = seq[PD_RID_W+:9];
    desc[PD_LD_OP_LSB+:3] = op;
    desc[PD_LD_CLINE_LSB+:PD_CLINE_W] = line;
    qos_gnt_vld = 1'b1;
    qos_gnt_desc = desc;
    if (stop_seen) slack_left--;
    tick();
  endtask

  task automatic send_scrub(line_t line, bit correct, output int seq);
    send(line, PD_LOP_SCRUB_RD, seq);
    corrected[seq] = correct;
  endtask

  function automatic logic [2:0] random_op();
    case ($urandom_range(
        2
    ))
      0: return PD_LOP_RD;
      1: return PD_LOP_WR;
      default: return PD_LOP_PWR;
    endcase
  endfunction

  function automatic line_t random_line();
    return line_t'($urandom);
  endfunction

  // set index: channel line bits folded in 8-bit fields
  function automatic int set_of(line_t line);
    return int'(line[7:0] ^ line[15:8] ^ line[23:16] ^ {1'b0, line[30:24]});
  endfunction

  function automatic line_t line_in_set(int set);
    line_t line = random_line();
    line[7:0] = 8'(set) ^ line[15:8] ^ line[23:16] ^ {1'b0, line[30:24]};
    return line;
  endfunction

  function automatic line_t other_line(int set);
    line_t line;
    do line = random_line(); while (set_of(line) == set);
    return line;
  endfunction

  task automatic drain(string phase);
    int waited = 0;
    while (model.live != 0 && waited < DRAIN_CYCLES) begin
      tick();
      waited++;
    end
    model.check(model.live == 0, {phase, ": every grant issued and retired"});
    idle(4);
    model.check(!haz_stop, {phase, ": haz_stop low when idle"});
  endtask

  // directed: same line back to back, and at one to four cycles apart
  task automatic test_forwarding();
    int first;
    int second;
    int other;
    line_t line;
    delay_min = 20;
    delay_max = 20;
    for (int gap = 0; gap <= 4; gap++) begin
      line = random_line();
      send(line, PD_LOP_WR, first);
      idle(gap);
      send(line, PD_LOP_RD, second);
      send(random_line(), PD_LOP_RD, other);
      idle(40);
      model.check(model.get(second).issue_cycle > model.get(first).retire_cycle, $sformatf(
                  "gap %0d: second waits for the first", gap));
      model.check(model.get(second).hidx == model.get(first).hidx, $sformatf(
                  "gap %0d: second takes over the entry", gap));
      model.check(model.get(other).issue_cycle == model.get(other).grant_cycle + 3, $sformatf(
                  "gap %0d: other line not held up", gap));
    end
    drain("forwarding");
  endtask

  // directed: a chain of waiters on one line is re-injected in order
  // a second chain runs under a stream of other lines, so its re-injections
  // compete with new requests for the issue port.
  task automatic test_park_reinject();
    int chain[8];
    int filler;
    line_t line;
    delay_min = 5;
    delay_max = 15;
    for (int round = 0; round < 2; round++) begin
      line = random_line();
      foreach (chain[i]) send(line, random_op(), chain[i]);
      if (round == 1) for (int i = 0; i < 120; i++) send(random_line(), random_op(), filler);
      drain("park");
      for (int i = 1; i < 8; i++) begin
        model.check(model.get(chain[i]).hidx == model.get(chain[0]).hidx, "waiter keeps the entry");
        if (round == 0) begin
          model.check(model.get(chain[i]).issue_cycle <= model.get(chain[i-1]).retire_cycle + 4,
                      $sformatf("waiter %0d re-injected within 4 cycles", i));
        end
      end
    end
  endtask

  // directed: requests to a full set queue on that set in arrival order
  // four held reads fill a set. A write and a read of two new lines, a read of
  // the first new line again and a read of a held line then queue on the set,
  // while lines of other sets keep passing in three cycles and haz_stop stays
  // low. The round's second half uses slow memory, so rechecks also wait on
  // entries that are still in memory.
  task automatic test_set_queue();
    int held[4];
    int queued[4];
    int filler[$];
    int seq;
    int set;
    line_t held_line[4];
    line_t first;
    int stops;
    for (int round = 0; round < 4; round++) begin
      delay_min = round < 2 ? 1 : 10;
      delay_max = round < 2 ? 1 : 30;
      set = $urandom_range(SETS - 1);
      filler.delete();
      for (int i = 0; i < 4; i++) begin
        held_line[i] = line_in_set(set);
        held[i] = next_seq;
        hold[held[i]] = 1;
        send(held_line[i], PD_LOP_RD, held[i]);
      end
      idle(6);
      foreach (held[i]) model.check(model.get(held[i]).issued, "ways of the set in use");
      stops = stop_cycles;
      first = line_in_set(set);
      send(first, PD_LOP_WR, queued[0]);
      send(other_line(set), random_op(), seq);
      filler.push_back(seq);
      send(line_in_set(set), PD_LOP_RD, queued[1]);
      send(first, PD_LOP_RD, queued[2]);
      send(held_line[2], PD_LOP_RD, queued[3]);
      for (int i = 0; i < 12; i++) begin
        send(other_line(set), random_op(), seq);
        filler.push_back(seq);
        if (round % 2 == 1) idle(i % 3);
      end
      idle(20);
      foreach (queued[i]) model.check(!model.get(queued[i]).issued, "request to a full set waits");
      foreach (filler[i]) begin
        model.check(model.get(filler[i]).issue_cycle == model.get(filler[i]).grant_cycle + 3,
                    "other sets keep passing while a set has a queue");
      end
      model.check(stop_cycles == stops, "a full set does not raise haz_stop");

      // one way frees: the queue drains behind it in arrival order
      hold.delete(held[1]);
      idle(200);
      model.check(model.get(queued[0]).issued && model.get(queued[0]).hidx == model.get(held[1]
                  ).hidx, "first queued request takes the freed way");
      model.check(model.get(queued[0]).issue_cycle == model.get(held[1]).retire_cycle + 7,
                  "first queued request issued seven cycles after the way frees");
      for (int i = 1; i < 3; i++) begin
        model.check(model.get(queued[i]).issued && model.get(queued[i]).issue_cycle > model.get(
                    queued[i-1]).issue_cycle, $sformatf(
                    "queued request %0d issued after the one ahead of it", i));
      end
      model.check(!model.get(queued[3]).issued, "queued read of a held line waits for it");
      hold.delete(held[2]);
      idle(60);
      model.check(model.get(queued[3]).issued && model.get(queued[3]).issue_cycle > model.get(
                  queued[2]).issue_cycle,
                  "queued read of a held line follows the queue and the held read");
      hold.delete();
      drain("set queue");
    end
  endtask

  // directed: a stride of 2^16 lines, which shared one set when only line bits
  // [15:0] were folded, interleaved with other lines
  // every line of the pass is in a set of its own or shares it with one other,
  // so every request must issue three cycles after its grant and haz_stop must
  // stay low.
  task automatic test_stride();
    int first;
    int seq;
    int late = 0;
    int stops = stop_cycles;
    line_t base = random_line();
    line_t other = line_t'({random_line() >> 8, 8'h00});
    longint pass_cycles;
    delay_min = 100;
    delay_max = 120;
    first = next_seq;
    for (int k = 0; k < 256; k++) begin
      line_t stride = base ^ line_t'(k << 16);
      send(stride, k % 3 == 0 ? PD_LOP_WR : PD_LOP_RD, seq);
      send(other + line_t'(k), random_op(), seq);
    end
    pass_cycles = model.get(seq).grant_cycle - model.get(first).grant_cycle;
    drain("stride");
    for (int s = first; s <= seq; s++) begin
      if (model.get(s).issue_cycle != model.get(s).grant_cycle + 3) late++;
    end
    model.check(late == 0, $sformatf("stride: %0d of 512 requests late", late));
    model.check(pass_cycles == 511, $sformatf("stride: 512 grants took %0d cycles", pass_cycles + 1
                ));
    model.check(stop_cycles == stops, "stride: haz_stop stays low");
  endtask

  // directed: distinct lines at one grant a cycle pass in three cycles each
  task automatic test_throughput();
    int first;
    int seq;
    int late = 0;
    delay_min = 30;
    delay_max = 30;
    first = next_seq;
    for (int i = 0; i < 2000; i++) send(line_t'(32'h0040_0000 + i), random_op(), seq);
    drain("throughput");
    for (int s = first; s <= seq; s++) begin
      if (model.get(s).issue_cycle != model.get(s).grant_cycle + 3) late++;
    end
    model.check(late == 0, $sformatf("throughput: %0d of 2000 requests late", late));
    model.check(model.get(seq).grant_cycle - model.get(first).grant_cycle == 1999,
                "throughput: one grant a cycle");
  endtask

  // directed: a scrub read returned corrected keeps its entry for the
  // write-back, and the requests parked behind it follow the write-back's B in
  // grant order. A scrub read returned clean retires at its R as before.
  task automatic test_scrub_writeback();
    int scrub;
    int waiter[4];
    int other;
    line_t line;
    delay_min = 20;
    delay_max = 20;
    for (int round = 0; round < 2; round++) begin
      line = random_line();
      send_scrub(line, round == 0, scrub);
      send(line, PD_LOP_PWR, waiter[0]);
      send(line, PD_LOP_RD, waiter[1]);
      send(random_line(), PD_LOP_RD, other);
      send(line, PD_LOP_WR, waiter[2]);
      send(line, PD_LOP_PWR, waiter[3]);
      idle(30);
      model.check(return_cycle.exists(scrub), "scrub read returned");
      if (round == 0) begin
        model.check(!model.get(scrub).retired, "corrected scrub read not retired at its R");
        foreach (waiter[i]) model.check(!model.get(waiter[i]).issued, "waiters held over the R");
      end
      drain("scrub write-back");
      if (round == 0) begin
        model.check(model.get(scrub).written_back, "write-back issued");
        model.check(model.get(scrub).wb_issue_cycle > return_cycle[scrub] && model.get(scrub
                    ).wb_issue_cycle <= return_cycle[scrub] + 3,
                    "write-back issued within two cycles of the offer on an idle lane");
      end else begin
        model.check(!model.get(scrub).written_back, "clean scrub read not written back");
      end
      model.check(model.get(waiter[0]).issue_cycle > model.get(scrub).retire_cycle && model.get(
                  waiter[0]).issue_cycle <= model.get(scrub).retire_cycle + 4,
                  "first waiter re-injected within 4 cycles of the retirement");
      for (int i = 1; i < 4; i++) begin
        model.check(model.get(waiter[i]).issue_cycle > model.get(waiter[i-1]).retire_cycle,
                    $sformatf("waiter %0d after the one ahead of it", i));
      end
      foreach (waiter[i]) begin
        model.check(model.get(waiter[i]).hidx == model.get(scrub).hidx, "waiter keeps the entry");
      end
      model.check(model.get(other).issue_cycle == model.get(other).grant_cycle + 3,
                  "other line not held up");
    end
  endtask

  // directed: the write-back is offered while new lines pass the check stage
  // every cycle, so it takes the issue port from a holder, which parks as
  // ready and issues a few cycles late. Waiters are parked on the scrub line.
  task automatic test_writeback_collision();
    int scrub;
    int waiter[2];
    int first;
    int seq;
    int late = 0;
    int beats = seen_wb_beats_holder;
    line_t line = random_line();
    delay_min = 10;
    delay_max = 10;
    send_scrub(line, 1, scrub);
    hold[scrub] = 1;
    send(line, PD_LOP_WR, waiter[0]);
    send(line, PD_LOP_RD, waiter[1]);
    idle(20);
    first = next_seq;
    for (int i = 0; i < 60; i++) begin
      if (i == 10) hold.delete(scrub);
      send(line_t'(32'h0060_0000 + i), PD_LOP_RD, seq);
    end
    drain("write-back collision");
    for (int s = first; s <= seq; s++) begin
      if (model.get(s).issue_cycle != model.get(s).grant_cycle + 3) begin
        late++;
        model.check(model.get(s).issue_cycle <= model.get(s).grant_cycle + 8,
                    "holder that lost to the write-back issues within 5 cycles");
      end
    end
    model.check(seen_wb_beats_holder > beats && late >= 1,
                "write-back took the issue port from the check stage");
    model.check(model.get(scrub).written_back, "write-back issued");
    model.check(model.get(waiter[0]).issue_cycle > model.get(scrub).retire_cycle,
                "waiter follows the write-back's B");
  endtask

  // directed: sf_stop holds the write-back, which issues once it falls
  task automatic test_writeback_stop();
    int scrub;
    int waiter;
    int takes;
    longint lowered;
    line_t line = random_line();
    delay_min = 5;
    delay_max = 5;
    send_scrub(line, 1, scrub);
    send(line, PD_LOP_RD, waiter);
    hold[scrub] = 1;
    idle(10);
    sf_stop_force = 1;
    hold.delete(scrub);
    takes = wb_takes;
    idle(40);
    model.check(bg_wb_vld && wb_takes == takes && !model.get(scrub).written_back,
                "write-back waits while sf_stop is high");
    sf_stop_force = 0;
    lowered = cycle;
    idle(10);
    model.check(model.get(scrub).written_back && model.get(scrub).wb_issue_cycle <= lowered + 4,
                "write-back issued once sf_stop falls");
    drain("write-back stop");
    model.check(model.get(waiter).issue_cycle > model.get(scrub).retire_cycle,
                "waiter follows the write-back's B");
  endtask

  // directed (R5): eight scrub reads are held while 64 requests to their lines
  // fill the park buffer. Every write-back must issue with the buffer full,
  // and the waiters of each line follow its B in grant order.
  task automatic test_writeback_full_park();
    int scrub[8];
    int waiter[8][8];
    int full_takes;
    line_t line[8];
    delay_min = 30;
    delay_max = 40;
    foreach (line[k]) begin
      line[k] = random_line();
      send_scrub(line[k], 1, scrub[k]);
      hold[scrub[k]] = 1;
    end
    for (int i = 0; i < 8; i++) begin
      foreach (line[k]) send(line[k], random_op(), waiter[k][i]);
    end
    idle(10);
    model.check(park_count() == PD_PARK_DEPTH, "park buffer full behind the scrub reads");
    model.check(!may_grant(), "grant driver out of park reservations");
    full_takes = wb_full_takes;
    hold.delete();
    idle(30);
    foreach (scrub[k]) model.check(model.get(scrub[k]).written_back, "write-back issued");
    model.check(wb_full_takes - full_takes == 8, $sformatf(
                "%0d of 8 write-backs taken with the park buffer full", wb_full_takes - full_takes
                ));
    drain("write-back full park");
    foreach (line[k]) begin
      model.check(model.get(waiter[k][0]).issue_cycle > model.get(scrub[k]).retire_cycle,
                  "first waiter follows the write-back's B");
      for (int i = 1; i < 8; i++) begin
        model.check(model.get(waiter[k][i]).issue_cycle > model.get(waiter[k][i-1]).issue_cycle,
                    "waiters in grant order");
      end
    end
  endtask

  // directed: a saturated lane, with a grant every cycle the reservations
  // allow on distinct lines and reads retiring 120 cycles after issue. Each
  // write-back displaces a check-stage holder, which re-injects three cycles
  // later and displaces the next one, so re-injections alone could fill the
  // issue port. Write-backs must still go within the bound, also after sf_stop
  // pulses of 3 and 4 cycles.
  task automatic flood(inout line_t line, input int cycles, input int scrub_every);
    int seq;
    for (int i = 0; i < cycles; i++) begin
      if (!may_grant()) tick();
      else if (scrub_every != 0 && i % scrub_every == 0) send_scrub(line++, 1, seq);
      else send(line++, PD_LOP_RD, seq);
    end
  endtask

  task automatic test_writeback_flood();
    int scrub;
    int held[2];
    int takes;
    int reinj_busy;
    longint start;
    longint after_fall;
    line_t line = line_t'(32'h0070_0000);
    delay_min = 120;
    delay_max = 120;
    foreach (held[k]) begin
      send_scrub(line++, 1, held[k]);
      hold[held[k]] = 1;
    end

    // write-backs one after another
    takes = wb_takes;
    reinj_busy = seen_reinj_busy;
    start = cycle;
    flood(line, 200, 0);
    flood(line, 6000, 16);
    flood(line, 200, 0);
    model.check(wb_takes - takes > 300, $sformatf("flood: %0d write-backs", wb_takes - takes));
    model.check(seen_reinj_busy - reinj_busy > 3000, $sformatf(
                "flood: re-injection busy in %0d cycles only", seen_reinj_busy - reinj_busy));
    $display("write-back flood: %0d cycles, re-injection in %0d, longest wait so far %0d",
             cycle - start, seen_reinj_busy - reinj_busy, wb_wait_peak);

    // sf_stop pulses under load, before a write-back and while one waits
    for (int k = 0; k < 2; k++) begin
      flood(line, 20, 0);
      sf_stop_force = 1;
      flood(line, 3 + k, 0);
      sf_stop_force = 0;
      flood(line, 300, 0);
      send_scrub(line++, 1, scrub);
      flood(line, 300, 0);
      model.check(model.get(scrub).written_back, $sformatf(
                  "write-back after a %0d-cycle sf_stop pulse issued", 3 + k));
      sf_stop_force = 1;
      hold.delete(held[k]);
      flood(line, 3 + k, 0);
      model.check(bg_wb_vld && !model.get(held[k]).written_back,
                  "write-back offered while sf_stop is high");
      sf_stop_force = 0;
      flood(line, 20, 0);
      after_fall = wb_take_cycle - stop_fall_cycle;
      model.check(model.get(held[k]).written_back && after_fall >= 0 && after_fall < WB_WAIT_BOUND,
                  $sformatf(
                  "write-back taken %0d cycles after a %0d-cycle sf_stop pulse", after_fall, 3 + k
                  ));
    end
    drain("write-back flood");
  endtask

  // random traffic over hot, grouped and cold lines
  task automatic test_random(string phase, int cycles, int hot_pct, int group_pct, int grant_pct,
                             int min_delay, int max_delay, int stop_pct);
    int seq;
    int pick;
    line_t line;
    delay_min   = min_delay;
    delay_max   = max_delay;
    sf_stop_pct = stop_pct;
    full_slack  = 1'($urandom_range(1));
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(99) < grant_pct && may_grant()) begin
        pick = $urandom_range(99);
        if (pick < hot_pct) line = hot[$urandom_range(HOT_LINES-1)];
        else if (pick < hot_pct + group_pct) line = group[$urandom_range(GROUP_LINES-1)];
        else line = random_line();
        if ($urandom_range(99) < scrub_pct) send_scrub(line, $urandom_range(99) < corr_pct, seq);
        else send(line, random_op(), seq);
      end else begin
        tick();
      end
    end
    sf_stop_pct = 0;
    drain(phase);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    model = new();
    next_seq = 0;
    lane = 0;
    lane_peak = 0;
    stop_seen = 0;
    slack_left = 0;
    full_slack = 1;
    delay_min = 1;
    delay_max = 1;
    sf_stop_pct = 0;
    sf_stop_force = 0;
    scrub_pct = 0;
    corr_pct = 0;
    stop_fall_cycle = 0;
    rst_n = 1'b0;
    qos_gnt_vld = 1'b0;
    qos_gnt_desc = '0;
    foreach (hot[i]) hot[i] = random_line();
    begin
      automatic int group_set = $urandom_range(SETS - 1);
      foreach (group[i]) group[i] = line_in_set(group_set);
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    test_forwarding();
    test_park_reinject();
    test_set_queue();
    test_stride();
    test_throughput();
    test_random("hot lines", 20000, 50, 0, 80, 1, 40, 5);
    test_random("full sets", 20000, 10, 40, 90, 1, 60, 2);
    test_random("park fill", 10000, 90, 5, 100, 50, 100, 0);
    test_random("memory stops", 20000, 30, 20, 90, 1, 30, 30);
    test_scrub_writeback();
    test_writeback_collision();
    test_writeback_stop();
    test_writeback_full_park();
    test_writeback_flood();
    scrub_pct = 20;
    corr_pct  = 50;
    test_random("scrub hot lines", 20000, 50, 10, 80, 1, 40, 5);
    test_random("scrub park fill", 10000, 90, 5, 100, 50, 100, 0);
    scrub_pct = 40;
    corr_pct  = 100;
    test_random("scrub stops", 20000, 30, 30, 90, 1, 30, 30);

    $display(
        "events: take-over %0d, append behind promoted tail %0d, full set %0d, queued on hit %0d",
        seen_takeover, seen_join_promoted, seen_set_full, seen_queue_hit);
    $display("events: recheck parked %0d, wake-up %0d, next queued sent %0d, two retires %0d",
             seen_recheck_park, seen_wake, seen_successor_go, seen_double_retire);
    $display("events: re-injection beats new %0d, lane peak %0d", seen_reinj_win, lane_peak);
    $display(
        "write-backs: %0d taken, %0d with the park buffer full, %0d beat a holder, %0d behind a re-injection",
        wb_takes, wb_full_takes, seen_wb_beats_holder, seen_wb_behind_reinj);
    $display("write-backs: %0d cycles held by sf_stop, %0d with waiters, longest wait %0d",
             seen_wb_stopped, seen_wb_waiters, wb_wait_peak);
    $display("write-backs taken after waiting %0d cycles: %0d", WB_WAIT_BOUND, wb_bound_takes);
    model.check(seen_takeover > 0, "take-over of a retiring entry exercised");
    model.check(seen_join_promoted > 0, "append behind a promoted tail exercised");
    model.check(seen_set_full > 0, "full set exercised");
    model.check(seen_queue_hit > 0, "hit queued behind a set queue exercised");
    model.check(seen_recheck_park > 0, "recheck parked again exercised");
    model.check(seen_wake > 0, "queue wake-up by a freed way exercised");
    model.check(seen_successor_go > 0, "next queued request sent on room exercised");
    model.check(seen_double_retire > 0, "read and write retire in one cycle exercised");
    model.check(seen_reinj_win > 0, "re-injection priority exercised");
    model.check(lane_peak == PD_PARK_DEPTH, "lane filled to PD_PARK_DEPTH");
    model.check(seen_wb_beats_holder > 0, "write-back beats the check stage exercised");
    model.check(seen_wb_behind_reinj > 0, "write-back behind a re-injection exercised");
    model.check(seen_wb_stopped > 0, "write-back held by sf_stop exercised");
    model.check(seen_wb_waiters > 0, "write-back with parked waiters exercised");
    model.check(wb_bound_takes > 0, "write-back wait reaches the bound");
    $display("%0d passed, %0d failed", model.passed, model.failed);
    if (model.failed != 0) $fatal(1, "pd_haz unit test failed");
    $finish;
  end

endmodule
