  // shared blocks: plain, owner-may-hold, lossy translation, host 3 not mapped
  function automatic void setup_space();
    // verilator no_inline_task
    space.shared_block[int'(BLK_PLAIN)] = 1;
    space.shared_block[int'(BLK_OMH)] = 1;
    space.shared_block[int'(BLK_LOSSY)] = 1;
    space.shared_block[int'(BLK_PART)] = 1;
    space.hvalid[int'(BLK_PLAIN)] = 4'b1111;
    space.hvalid[int'(BLK_OMH)] = 4'b1111;
    space.hvalid[int'(BLK_LOSSY)] = 4'b1111;
    space.hvalid[int'(BLK_PART)] = 4'b0111;
    space.owner[int'(BLK_PLAIN)] = 0;
    space.owner[int'(BLK_OMH)] = 1;
    space.owner[int'(BLK_LOSSY)] = 2;
    space.owner[int'(BLK_PART)] = 0;
    space.omh[int'(BLK_OMH)] = 1;
    space.lossy[int'(BLK_LOSSY)] = 1;
  endfunction

  function automatic int snoops_of(int host, int lane, line_t line);
    // verilator no_inline_task
    longint k = line_key(lane, line) * 4 + host;
    return snoop_count.exists(k) ? snoop_count[k] : 0;
  endfunction

  function automatic longint ack_of(int lane, line_t line);
    // verilator no_inline_task
    longint lk = line_key(lane, line);
    return last_ack.exists(lk) ? last_ack[lk] : -1;
  endfunction

  function automatic logic [2:0] random_op();
    // verilator no_inline_task
    int pick = $urandom_range(99);
    if (pick < 55) return PD_LOP_RD;
    if (pick < 85) return PD_LOP_WR;
    return PD_LOP_PWR;
  endfunction

  function automatic logic [2:0] random_bg_op();
    // verilator no_inline_task
    case ($urandom_range(
        2
    ))
      0: return PD_LOP_SCRUB_RD;
      1: return PD_LOP_SAN_WR;
      default: return PD_LOP_SCRUB_WB;
    endcase
  endfunction

  // directed: private traffic passes in its arrival cycle, shared traffic two later
  task automatic test_latency();
    // verilator no_inline_task
    int seq;
    line_t line;
    int start_count;
    phase = "latency";
    reset_dut(1, 0, 1);
    start_count = n_private_fast;
    for (int i = 0; i < 300; i++) begin
      for (int c = 0; c < LANES; c++) seq = send(c, $urandom_range(3), random_op(), private_line(c));
      if (i % 3 == 0) tick();
    end
    wait_all(4000);
    check(n_private_fast - start_count == 600, $sformatf(
          "latency: %0d of 600 private requests issued in their arrival cycle",
          n_private_fast - start_count
          ));

    start_count = n_idle_checks;
    for (int i = 0; i < 24; i++) begin
      int c = i % LANES;
      int h = $urandom_range(3);
      line = block_line(c, BLK_PLAIN, rand_offset());
      seq  = send(c, h, PD_LOP_RD, line);
      wait_done(seq, 400);
      seq = send(c, (h + 1) % HOSTS, PD_LOP_RD, line);
      wait_done(seq, 400);
      seq = send(c, h, PD_LOP_WR, block_line(c, BLK_PLAIN, rand_offset()));
      wait_done(seq, 400);
      line = block_line(c, BLK_PLAIN, rand_offset());
      seq  = send(c, h, PD_LOP_RD, line);
      wait_done(seq, 400);
      seq = send(c, h, PD_LOP_PWR, line);
      wait_done(seq, 400);
      idle(2);
    end
    check(n_idle_checks - start_count == 120, $sformatf(
          "latency: %0d of 120 shared requests on an idle lane checked", n_idle_checks - start_count
          ));

    // private requests around shared ones
    for (int i = 0; i < 400; i++) begin
      int c = $urandom_range(1);
      if ($urandom_range(1) != 0) seq = send(c, $urandom_range(3), random_op(), private_line(c));
      else seq = send(c, $urandom_range(3), random_op(), block_line(c, BLK_PLAIN, rand_offset()));
      if ($urandom_range(1) != 0) tick();
    end
    drain("latency");
  endtask

  // directed: reads of different lines of one set in consecutive cycles keep
  // every reader, so a third host's writes snoop each of them
  task automatic test_set_bypass();
    // verilator no_inline_task
    int seq;
    line_t lines[4];
    int readers[4] = '{0, 1, 3, 0};
    phase = "set bypass";
    reset_dut(0, 0, 1);
    for (int gap = 0; gap < 4; gap++) begin
      for (int c = 0; c < LANES; c++) begin
        int set = $urandom_range(PD_SF_SETS - 1);
        int start_count = model.lines_in_set(c, set);
        foreach (lines[i]) lines[i] = set_line(c, BLK_PLAIN, set, 16 * gap + i + 1);
        // the fourth read hits the first line
        lines[3] = lines[0];
        for (int i = 0; i < 3; i++) begin
          seq = send(c, readers[i], PD_LOP_RD, lines[i]);
          idle(gap);
        end
        wait_all(2000);
        seq = send(c, readers[3], PD_LOP_RD, lines[3]);
        seq = send(c, 1, PD_LOP_RD, set_line(c, BLK_PLAIN, set, 16 * gap + 9));
        wait_all(2000);
        check(model.lines_in_set(c, set) == start_count + 4, $sformatf(
              "set bypass: reference holds %0d lines in set %0d, %0d before",
              model.lines_in_set(
                  c, set
              ),
              set,
              start_count
              ));
        for (int i = 0; i < 3; i++) seq = send(c, 2, i == 1 ? PD_LOP_PWR : PD_LOP_WR, lines[i]);
        wait_all(4000);
        check(snoops_of(0, c, lines[0]) == 1 && snoops_of(1, c, lines[1]) == 1 && snoops_of(
              3, c, lines[2]) == 1, $sformatf(
              "set bypass gap %0d lane %0d: each reader snooped once (%0d %0d %0d)",
              gap,
              c,
              snoops_of(
                  0, c, lines[0]
              ),
              snoops_of(
                  1, c, lines[1]
              ),
              snoops_of(
                  3, c, lines[2]
              )
              ));
      end
    end
    drain("set bypass");
  endtask

  // directed: writes hold every tracker entry while host 3 withholds its credits
  task automatic test_tracker_full();
    // verilator no_inline_task
    line_t lane1[70];
    line_t lane0[5];
    line_t fill[9];
    int writes[$];
    int late[$];
    int reader;
    int set;
    int peak;
    phase = "tracker full";
    reset_dut(2, 0, 0);
    host_mode(3, 0, 1, 10, 0, 0);
    foreach (lane1[i]) lane1[i] = block_line(1, BLK_PLAIN, 21'(i * 4099 + 7));
    foreach (lane0[i]) lane0[i] = block_line(0, BLK_PLAIN, 21'(i * 8191 + 3));
    set = 77;
    foreach (fill[i]) fill[i] = set_line(0, BLK_PLAIN, set, 300 + i);
    foreach (lane1[i]) void'(send(1, 3, PD_LOP_RD, lane1[i]));
    foreach (lane0[i]) void'(send(0, 3, PD_LOP_RD, lane0[i]));
    for (int i = 0; i < 8; i++) void'(send(0, 2, PD_LOP_RD, fill[i]));
    wait_all(4000);

    foreach (lane1[i]) writes.push_back(send(1, 0, PD_LOP_WR, lane1[i]));
    idle(300);
    check(sf_trk_count == PD_TRK_ENTRIES - 1, $sformatf(
          "tracker full: lane 1 alone holds %0d entries, expected %0d", sf_trk_count,
          PD_TRK_ENTRIES - 1));
    foreach (lane0[i]) late.push_back(send(0, 1, PD_LOP_WR, lane0[i]));
    idle(300);
    check(sf_trk_count == PD_TRK_ENTRIES, $sformatf(
          "tracker full: %0d entries with lane 0 writing, expected %0d", sf_trk_count,
          PD_TRK_ENTRIES));
    reader = send(0, 1, PD_LOP_RD, fill[8]);
    idle(300);
    check(sf_trk_count == PD_TRK_ENTRIES, "tracker full: count stays at the entry count");
    peak = 0;
    foreach (writes[i]) begin
      check(reqs[writes[i]].state <= ST_SF, $sformatf(
            "tracker full: write %0d waits for host 3 (state %0d arrived %0d issued %0d)",
            i,
            reqs[writes[i]].state,
            reqs[writes[i]].arr,
            reqs[writes[i]].iss
            ));
      peak += int'(reqs[writes[i]].state == ST_SF);
    end
    check(peak == PD_SF_PARK_DEPTH, $sformatf(
          "tracker full: %0d lane 1 writes held in pd_sf, expected the %0d reserved", peak,
          PD_SF_PARK_DEPTH));
    foreach (late[i]) check(reqs[late[i]].state == ST_SF, "tracker full: write waits for an entry");
    check(reqs[reader].state == ST_SF, "tracker full: a read that must evict waits for an entry");

    peak = 0;
    host_mode(3, 90, 1, 10, 0, 0);
    while (live() != 0 && peak < 20000) begin
      tick();
      peak++;
    end
    check(ids_seen[3].size() == PD_TRK_ENTRIES, $sformatf(
          "tracker full: %0d distinct snoop ids to host 3, expected %0d", ids_seen[3].size(),
          PD_TRK_ENTRIES));
    drain("tracker full");
  endtask

  // directed: lane 0 holds every tracker entry and a lane 1 write waits on the
  // full tracker; the releases of lane 0 must wake it
  task automatic test_full_other_lane();
    // verilator no_inline_task
    line_t lane0[PD_TRK_ENTRIES];
    line_t target;
    int writes[$];
    int waiter;
    phase = "full by the other lane";
    reset_dut(2, 0, 0);
    host_mode(3, 0, 1, 10, 0, 0);
    foreach (lane0[i]) lane0[i] = set_line(0, BLK_PLAIN, i, 900);
    target = set_line(1, BLK_PLAIN, 5, 900);
    foreach (lane0[i]) void'(send(0, 3, PD_LOP_RD, lane0[i]));
    void'(send(1, 3, PD_LOP_RD, target));
    wait_all(4000);

    foreach (lane0[i]) writes.push_back(send(0, 0, PD_LOP_WR, lane0[i]));
    idle(300);
    check(sf_trk_count == PD_TRK_ENTRIES, $sformatf(
          "full by the other lane: lane 0 holds %0d entries, expected %0d", sf_trk_count,
          PD_TRK_ENTRIES));
    waiter = send(1, 2, PD_LOP_WR, target);
    idle(100);
    check(reqs[waiter].state == ST_SF, "full by the other lane: the lane 1 write waits");
    check(snoops_of(3, 1, target) == 0, "full by the other lane: no entry for the lane 1 write");

    host_mode(3, 90, 1, 10, 0, 0);
    wait_issued(waiter, 4000);
    check(reqs[waiter].state >= ST_MEM, $sformatf(
          "full by the other lane: lane 1 write not issued %0d cycles after host 3 answers",
          4000));
    check(snoops_of(3, 1, target) == 1 && ack_of(1, target) >= 0 &&
          reqs[waiter].iss > ack_of(1, target), $sformatf(
          "full by the other lane: write issued at %0d, host 3 snooped %0d times, answered at %0d",
          reqs[waiter].iss,
          snoops_of(
              3, 1, target
          ),
          ack_of(
              1, target
          )
          ));
    wait_all(4000);
    foreach (writes[i])
      check(reqs[writes[i]].state == ST_DONE, $sformatf(
            "full by the other lane: lane 0 write %0d not done", i));
    drain("full by the other lane");
  endtask

  // directed: victims of a full set in pseudo-LRU order, then a set whose ways
  // all have pending writes
  task automatic test_evict_all_held();
    // verilator no_inline_task
    line_t lines[8];
    line_t fresh[6];
    line_t victims[6];
    int seq;
    int set;
    int reader;
    int writes[8];
    int first;
    phase = "eviction";
    reset_dut(3, 0, 1);
    for (int c = 0; c < LANES; c++) begin
      set = $urandom_range(PD_SF_SETS - 1);
      for (int i = 0; i < 8; i++) begin
        lines[i] = set_line(c, BLK_PLAIN, set, 40 + i);
        read_by(c, lines[i], 4'b0001);
      end
      read_by(c, lines[2], 4'b0010);
      read_by(c, lines[5], 4'b0010);
      for (int h = 0; h < HOSTS; h++) host_mode(h, 60, 100, 150, 0, 0);
      foreach (fresh[i]) begin
        fresh[i] = set_line(c, BLK_PLAIN, set, 60 + i);
        victims[i] = model.victim_line(c, set);
        seq = send(c, i % HOSTS, PD_LOP_RD, fresh[i]);
        wait_issued(seq, 400);
        check(reqs[seq].iss == reqs[seq].arr + 2, $sformatf(
              "eviction: read causing eviction %0d issued %0d cycles after arrival, expected 2",
              i,
              reqs[seq].iss - reqs[seq].arr
              ));
      end
      // a read of a victim waits for its eviction acknowledgments
      seq = send(c, 3, PD_LOP_RD, victims[0]);
      wait_issued(seq, 1000);
      check(ack_of(c, victims[0]) >= 0 && reqs[seq].iss > ack_of(c, victims[0]), $sformatf(
            "eviction: read of victim line %h issued at %0d, eviction acknowledged at %0d",
            victims[0],
            reqs[seq].iss,
            ack_of(
                c, victims[0]
            )
            ));
      for (int h = 0; h < HOSTS; h++) host_mode(h, 60, 1, 12, 0, 0);
      drain("eviction");
    end

    // every way under a pending write: the read waits for a release
    phase = "every way held";
    set   = $urandom_range(PD_SF_SETS - 1);
    for (int i = 0; i < 8; i++) begin
      lines[i] = set_line(0, BLK_PLAIN, set, 80 + i);
      read_by(0, lines[i], 4'b1001);
    end
    host_mode(3, 0, 1, 4, 0, 0);
    for (int i = 0; i < 8; i++) writes[i] = send(0, 0, PD_LOP_WR, lines[i]);
    idle(60);
    reader = send(0, 1, PD_LOP_RD, set_line(0, BLK_PLAIN, set, 99));
    idle(200);
    check(reqs[reader].state == ST_SF, "every way held: the read waits");
    foreach (writes[i]) check(reqs[writes[i]].state == ST_SF, "every way held: writes wait");
    credits[3] = 1;
    idle(300);
    first = -1;
    foreach (writes[i]) if (reqs[writes[i]].state != ST_SF) first = i;
    check(first >= 0 && reqs[reader].state != ST_SF, "every way held: one release lets the read in");
    if (first >= 0) begin
      check(snoops_of(0, 0, lines[first]) == 1, $sformatf(
            "every way held: the read evicts the released way (line %h, snoops to host 0 %0d)",
            lines[first],
            snoops_of(
                0, 0, lines[first]
            )
            ));
    end
    drain("every way held");
  endtask

  // directed: time-out after three to four ticks, late answers are bad
  task automatic test_timeout();
    // verilator no_inline_task
    localparam int TICK = 40;
    line_t line;
    int seq;
    longint alloc;
    sf_entry entry;
    int id;
    phase = "time-out";
    reset_dut(0, TICK, 1);
    for (int round = 0; round < 3; round++) begin
      int silent = round == 2 ? 2 : 1;
      line = block_line(round % LANES, BLK_PLAIN, rand_offset());
      read_by(round % LANES, line, round == 2 ? 4'b1100 : 4'b0010);
      if (round == 1) host_mode(silent, 0, 1, 4, 0, 0);
      else host_mode(silent, 80, 1, 4, 100, 0);
      to_cycle = -1;
      seq = send(round % LANES, 0, PD_LOP_WR, line);
      wait_issued(seq, 8 * TICK);
      entry = model.entry_of_line(round % LANES, line);
      alloc = reqs[seq].arr + 1;
      check(reqs[seq].state == ST_MEM || reqs[seq].state == ST_DONE, "time-out: write issued");
      check(to_cycle >= alloc + 3 * TICK && to_cycle <= alloc + 4 * TICK + TIMEOUT_SLACK, $sformatf(
            "time-out: write allocated at %0d timed out at %0d, expected %0d to %0d",
            alloc,
            to_cycle,
            alloc + 3 * TICK,
            alloc + 4 * TICK + TIMEOUT_SLACK
            ));
      check(to_hosts_seen == 4'(1 << silent), $sformatf(
            "time-out: hosts %b, expected %b", to_hosts_seen, 4'(1 << silent)));
      check(reqs[seq].iss >= to_cycle - 1, "time-out: write issued after the time-out");
      // late answer of the timed-out snoop
      if (round != 1) begin
        id = -1;
        foreach (outst[silent][i]) id = i;
        check(id >= 0, "time-out: snoop to the silent host was sent");
        if (id >= 0) begin
          outst[silent][id].late_bad = 1;
          force_id[silent] = id;
          idle(3);
        end
      end
      host_mode(silent, 60, 1, 12, 0, 0);
      idle(100);
      drain("time-out");
    end

    // with the tick at zero nothing times out
    phase = "no time-out";
    reset_dut(0, 0, 1);
    line = block_line(1, BLK_PLAIN, rand_offset());
    read_by(1, line, 4'b0010);
    host_mode(1, 80, 1, 4, 100, 0);
    seq = send(1, 3, PD_LOP_WR, line);
    idle(1500);
    check(to_cycle < 0 && reqs[seq].state == ST_SF, "no time-out: write still waits");
    foreach (outst[1][i]) force_id[1] = i;
    idle(40);
    check(reqs[seq].state != ST_SF, "no time-out: write issued after the answer");
    drain("no time-out");
  endtask

  // directed: a port reset whose first cycle falls 2 cycles before to 2 cycles after the
  // tracker's tick that times out the snoop it owes. The report is counted a cycle after that
  // tick, so a reset that starts up to one cycle after it takes the host out, and a tick whose
  // only missing answer was owed by a port in reset reports no time-out.
  task automatic test_timeout_port_reset();
    // verilator no_inline_task
    localparam int TICK = 40;
    line_t line;
    int seq;
    int entry;
    int until_tick;
    int timeouts0;
    bit found;
    phase = "time-out port reset";
    for (int offset = -2; offset <= 2; offset++) begin
      int lane = (offset + 2) % LANES;
      reset_dut(0, TICK, 1);
      line = block_line(lane, BLK_PLAIN, rand_offset());
      read_by(lane, line, 4'b0010);
      host_mode(1, 0, 1, 4, 0, 0);
      to_cycle = -1;
      to_hosts_seen = '0;
      timeouts0 = n_timeouts;
      seq = send(lane, 0, PD_LOP_WR, line);

      // find the tick at which the write's entry times out; the tracker is the only place
      // that holds the tick phase
      entry = -1;
      found = 0;
      for (int waited = 0; waited < 8 * TICK && !found; waited++) begin
        tick();
        if (entry < 0)
          for (int e = 0; e < PD_TRK_ENTRIES; e++) if (u_dut.u_trk.alloc_q[e]) entry = e;
        if (entry >= 0 && u_dut.u_trk.age_q[entry] == 2'd3 && !u_dut.u_trk.tick_q) begin
          until_tick = TICK - int'(u_dut.u_trk.tick_cnt_q) + 1;
          if (until_tick >= 3) found = 1;
        end
      end
      check(found, $sformatf("time-out port reset offset %0d: the entry never aged", offset));

      // the first cycle of the reset is until_tick + offset cycles ahead
      idle(until_tick + offset - 1);
      rst_req[1] = 1;
      idle(8);
      check(n_timeouts - timeouts0 == int'(offset > 1), $sformatf(
            "time-out port reset offset %0d: %0d time-outs reported, expected %0d",
            offset,
            n_timeouts - timeouts0,
            int'(offset > 1)
            ));
      if (offset > 1)
        check(to_hosts_seen == 4'b0010, $sformatf(
              "time-out port reset offset %0d: hosts %b, expected 0010", offset, to_hosts_seen));
      wait_done(seq, 400);
      check(reqs[seq].state == ST_DONE, $sformatf(
            "time-out port reset offset %0d: the write still waits", offset));
      $display("time-out port reset offset %0d: %0d time-outs, hosts %b", offset,
               n_timeouts - timeouts0, to_hosts_seen);
      rst_req[1] = 0;
      host_mode(1, 60, 1, 12, 0, 0);
      idle(4);
      drain("time-out port reset");
    end
  endtask

  // directed: a write held in pd_haz behind host 0's read meets the eviction
  // of its line and issues only after host 0 answers
  task automatic test_evict_parked_write();
    // verilator no_inline_task
    line_t target;
    line_t others[8];
    int set;
    int rd;
    int wr;
    int evictor;
    bit used[int];
    phase = "eviction crossing write";
    reset_dut(1, 0, 1);
    for (int round = 0; round < 4; round++) begin
      int c = round % LANES;
      // a set of its own, so the target is the pseudo-LRU victim
      do set = $urandom_range(PD_SF_SETS - 1); while (used.exists(set_key(c, set)));
      used[set_key(c, set)] = 1;
      target = set_line(c, BLK_PLAIN, set, 500 + round);
      mem_min = 400;
      mem_max = 400;
      rd = send(c, 0, PD_LOP_RD, target);
      wait_issued(rd, 100);
      mem_min = 10;
      mem_max = 20;
      for (int i = 1; i < 8; i++) begin
        others[i] = set_line(c, BLK_PLAIN, set, 600 + i);
        read_by(c, others[i], 4'b0100);
      end
      check(model.victim_line(c, set) == target, "eviction crossing write: target is the victim");
      wr = send(c, 1, round % 2 != 0 ? PD_LOP_PWR : PD_LOP_WR, target);
      host_mode(0, 80, 250, 250, 0, 0);
      evictor = send(c, 0, PD_LOP_RD, set_line(c, BLK_PLAIN, set, 700 + round));
      wait_issued(evictor, 200);
      check(reqs[rd].state == ST_MEM,
            "eviction crossing write: the read of the line is still at memory");
      wait_issued(wr, 1000);
      check(reqs[wr].arr > reqs[rd].ret && reqs[wr].iss > ack_of(c, target) && ack_of(c, target) > 0,
            $sformatf(
            "eviction crossing write: write arrived %0d issued %0d, eviction acknowledged at %0d",
            reqs[wr].arr,
            reqs[wr].iss,
            ack_of(
                c, target
            )
            ));
      host_mode(0, 60, 1, 12, 0, 0);
      drain("eviction crossing write");
    end
  endtask

  // directed: owner-may-hold adds the owner at allocation and makes a sharer's
  // write miss snoop the owner once
  task automatic test_owner_may_hold();
    // verilator no_inline_task
    line_t line;
    int seq;
    int owner = space.owner[int'(BLK_OMH)];
    phase = "owner may hold";
    reset_dut(4, 0, 1);
    for (int c = 0; c < LANES; c++) begin
      line = block_line(c, BLK_OMH, rand_offset());
      read_by(c, line, 4'b0100);
      seq = send(c, 3, PD_LOP_WR, line);
      wait_done(seq, 1000);
      check(snoops_of(2, c, line) == 1 && snoops_of(owner, c, line) == 1,
            "owner may hold: a write after a sharer's read snoops the sharer and the owner");

      line = block_line(c, BLK_OMH, rand_offset());
      seq  = send(c, 2, PD_LOP_WR, line);
      wait_done(seq, 1000);
      check(snoops_of(owner, c, line) == 1,
            "owner may hold: a sharer's write miss snoops the owner once");
      seq = send(c, 0, PD_LOP_PWR, line);
      wait_done(seq, 1000);
      check(snoops_of(owner, c, line) == 2,
            "owner may hold: the next sharer's write snoops it again");
      seq = send(c, owner, PD_LOP_WR, line);
      wait_done(seq, 1000);
      check(snoops_of(owner, c, line) == 2, "owner may hold: the owner's own write snoops nobody");

      line = block_line(c, BLK_OMH, rand_offset());
      read_by(c, line, 4'b0010);
      seq = send(c, 0, PD_LOP_WR, line);
      wait_done(seq, 1000);
      check(snoops_of(owner, c, line) == 1, "owner may hold: the owner's read records it");
    end
    drain("owner may hold");
  endtask

  // directed: a write parked on its own entry is woken by it and passes
  task automatic test_own_entry_wake();
    // verilator no_inline_task
    line_t line;
    int seq;
    phase = "own entry";
    reset_dut(0, 0, 1);
    for (int round = 0; round < 6; round++) begin
      int c = round % LANES;
      line = block_line(c, round % 3 == 2 ? BLK_LOSSY : BLK_PLAIN, rand_offset());
      read_by(c, line, 4'b0101);
      host_mode(2, 70, 40, 60, 0, 0);
      seq = send(c, 0, round % 2 != 0 ? PD_LOP_PWR : PD_LOP_WR, line);
      wait_issued(seq, 1000);
      if (space.snoopable(2, c, line)) begin
        check(ack_of(c, line) > 0 && reqs[seq].iss > ack_of(c, line), $sformatf(
              "own entry: write issued at %0d, host 2 answered at %0d", reqs[seq].iss, ack_of(c, line)
              ));
      end
      host_mode(2, 60, 1, 12, 0, 0);
      wait_all(1000);
      seq = send(c, 2, PD_LOP_WR, line);
      wait_done(seq, 1000);
      check(snoops_of(0, c, line) == int'(space.snoopable(0, c, line)),
            "own entry: the writer stays recorded");
      seq = send(c, 3, PD_LOP_WR, line);
      wait_done(seq, 1000);
    end
    drain("own entry");
  endtask

  // directed: port reset answers the snoops queued and sent to the port and
  // clears its presence, while a write of another host meets a line recorded
  // for the port alone before the clear has reached its set
  task automatic test_port_reset();
    // verilator no_inline_task
    line_t held[10];
    line_t during[4];
    line_t after[4];
    int writes[$];
    int quick[$];
    int inflight;
    int seq;
    int index;
    longint rise;
    phase = "port reset";
    reset_dut(2, 0, 1);
    foreach (held[i]) held[i] = block_line(i % LANES, BLK_PLAIN, rand_offset());
    foreach (during[i]) during[i] = block_line(i % LANES, BLK_PLAIN, rand_offset());
    foreach (after[i]) after[i] = block_line(i % LANES, BLK_PLAIN, rand_offset());

    // the write to during[0] hits a way that is not the newest of its set, so it
    // moves the pseudo-LRU bits only when the clear has not yet passed the set
    index = 2 * int'(during[0][PD_SF_SET_W+:8]);
    during[0] = set_line(0, BLK_PLAIN, PD_SF_SETS / 2, index);
    after[0] = set_line(0, BLK_PLAIN, PD_SF_SETS / 2, index + 1);
    foreach (held[i]) read_by(i % LANES, held[i], 4'b1000);
    foreach (during[i]) read_by(i % LANES, during[i], 4'b1000);
    foreach (after[i]) read_by(i % LANES, after[i], 4'b1000);
    host_mode(3, 0, 1, 4, 100, 0);
    credits[3] = 3;
    foreach (held[i]) writes.push_back(send(i % LANES, 0, PD_LOP_WR, held[i]));
    idle(150);
    foreach (writes[i]) check(reqs[writes[i]].state == ST_SF, "port reset: writes wait for host 3");
    check(outst[3].size() == 3, $sformatf(
          "port reset: %0d snoops sent to host 3, expected 3", outst[3].size()));
    mem_min  = 200;
    mem_max  = 200;
    inflight = send(0, 3, PD_LOP_RD, block_line(0, BLK_PLAIN, rand_offset()));
    wait_issued(inflight, 100);
    mem_min = 10;
    mem_max = 30;
    rst_req[3] = 1;
    tick();
    rise = cycle;
    idle(60);
    foreach (writes[i]) begin
      check(reqs[writes[i]].state != ST_SF && reqs[writes[i]].iss >= rise, $sformatf(
            "port reset: write %0d issued at %0d, reset at %0d", i, reqs[writes[i]].iss, rise));
    end
    foreach (during[i]) quick.push_back(send(i % LANES, 1, PD_LOP_WR, during[i]));
    idle(60);
    foreach (quick[i])
      check(reqs[quick[i]].state != ST_SF, "port reset: writes during the reset pass");
    check(model.reset_record_hits != 0,
          "port reset: no write met a line recorded for host 3 alone before the clear");
    wait_done(inflight, 400);
    // the presence clear walks every set of both halves
    idle(4 * PD_SF_SETS);
    compare_rows("port reset");
    rst_req[3] = 0;
    host_mode(3, 60, 1, 12, 0, 0);
    idle(20);
    foreach (after[i]) begin
      seq = send(i % LANES, 2, PD_LOP_WR, after[i]);
      wait_done(seq, 1000);
      check(snoops_of(3, i % LANES, after[i]) == 0,
            "port reset: presence cleared, host 3 not snooped after reset");
    end
    drain("port reset");
  endtask

  // directed: a port reset whose first cycle falls 2 cycles before to 2 cycles after the cycle
  // in which a snoop to the port would be presented, with the other hosts under traffic
  task automatic test_port_reset_offsets();
    // verilator no_inline_task
    localparam int CreditAt = 3;
    int write_seq;
    int seen0;
    int held0;
    int first0;
    int n_traffic;
    int traffic[$];
    line_t line;
    phase = "port reset offsets";
    reset_dut(2, 0, 1);
    for (int offset = -2; offset <= 2; offset++) begin
      int rst_at = CreditAt + 1 + offset;
      int lane = (offset + 2) % LANES;

      // a line held by host 3 alone, whose snoop waits for a credit
      host_mode(3, 0, 150, 200, 0, 0);
      line = block_line(lane, BLK_PLAIN, rand_offset());
      read_by(lane, line, 4'b1000);
      write_seq = send(lane, 0, PD_LOP_WR, line);
      idle(150);
      check(reqs[write_seq].state == ST_SF, $sformatf(
            "port reset offset %0d: the write does not wait for host 3", offset));
      seen0  = snp_seen[3];
      held0  = n_snp_held;
      first0 = n_snp_held_first;

      // one credit in cycle CreditAt, the reset from cycle rst_at
      traffic.delete();
      for (int i = 0; i < 12; i++) begin
        if (i == CreditAt) credits[3] = 1;
        if (i == rst_at) rst_req[3] = 1;
        for (int c = 0; c < LANES; c++)
          if ($urandom_range(99) < 70)
            traffic.push_back(send(c, $urandom_range(2), random_op(), private_line(c)));
        tick();
      end
      n_traffic = traffic.size();

      // presented only when the reset starts after the snoop's cycle
      check(snp_seen[3] - seen0 == int'(offset > 0), $sformatf(
            "port reset offset %0d: %0d snoops presented to host 3, expected %0d",
            offset,
            snp_seen[3] - seen0,
            int'(offset > 0)
            ));
      if (offset == -1 || offset == 0)
        check(n_snp_held - held0 == 1, $sformatf(
              "port reset offset %0d: the snoop taken for host 3 was not held back", offset));
      if (offset == 0)
        check(n_snp_held_first - first0 == 1, $sformatf(
              "port reset offset %0d: the snoop was not held back in the first cycle", offset));

      // answered by the block, so the write goes on while the port is still in reset
      wait_done(write_seq, 400);
      check(reqs[write_seq].state == ST_DONE, $sformatf(
            "port reset offset %0d: the write still waits for host 3", offset));
      check(outst[3].size() == 0, $sformatf(
            "port reset offset %0d: host 3 still owes %0d answers", offset, outst[3].size()));
      foreach (traffic[i]) wait_done(traffic[i], 2000);
      foreach (traffic[i])
        check(reqs[traffic[i]].state == ST_DONE, $sformatf(
              "port reset offset %0d: request %0d of another host not done", offset, traffic[i]));
      rst_req[3] = 0;
      idle(4);
      $display("port reset offset %0d: %0d snoops to host 3, %0d requests of other hosts",
               offset, snp_seen[3] - seen0, n_traffic);
    end
    drain("port reset offsets");
  endtask

  // directed: responses that match nothing
  task automatic test_bad_responses();
    // verilator no_inline_task
    line_t lines[3];
    int writes[3];
    int ids[int];
    int id;
    int start_count;
    phase = "bad responses";
    reset_dut(0, 0, 1);
    foreach (lines[i]) lines[i] = block_line(0, BLK_PLAIN, rand_offset());
    read_by(0, lines[0], 4'b0010);
    read_by(0, lines[1], 4'b0010);
    read_by(0, lines[2], 4'b0010);
    start_count = n_bad;
    host_mode(1, 100, 1000, 1000, 0, 0);
    foreach (lines[i]) writes[i] = send(0, 0, PD_LOP_WR, lines[i]);
    idle(60);
    foreach (outst[1][i]) ids[i] = 1;
    check(ids.size() == 3, "bad responses: three snoops to host 1");
    // an id never sent
    id = 0;
    while (ids.exists(id)) id++;
    force_id[1] = id;
    idle(3);
    // an id sent to another host
    foreach (ids[i]) id = i;
    force_id[2] = id;
    idle(3);
    // a good answer, its duplicate, and a good and a bad one together
    force_id[1] = id;
    tick();
    force_id[1] = id;
    idle(3);
    foreach (ids[i]) if (outst[1].exists(i)) id = i;
    force_id[1] = id;
    force_id[3] = id;
    idle(3);
    check(n_bad - start_count == 4, $sformatf(
          "bad responses: %0d reported, expected 4", n_bad - start_count));
    host_mode(1, 60, 1, 12, 0, 0);
    foreach (outst[1][i]) outst[1][i].due = cycle;
    drain("bad responses");
  endtask

  // random traffic with the reference exact: one request per filter set at a time
  task automatic test_random_exact(int seed);
    // verilator no_inline_task
    line_t hot[LANES][6][12];
    logic [10:0] blocks[4] = '{BLK_PLAIN, BLK_OMH, BLK_LOSSY, BLK_PART};
    phase = $sformatf("exact random %0d", seed);
    process::self().srandom(seed);
    reset_dut($urandom_range(4), 0, 1);
    random_run = 1;
    set_serial = 1;
    for (int h = 0; h < HOSTS; h++)
      host_mode(h, $urandom_range(90, 30), 1, $urandom_range(40, 2), 0, 0);
    mem_stop_pct = 5;
    mem_min = 5;
    mem_max = 60;
    nxt_noise_pct = 10;
    full_slack = 0;
    for (int c = 0; c < LANES; c++) begin
      for (int s = 0; s < 6; s++) begin
        int set = $urandom_range(PD_SF_SETS - 1);
        for (int i = 0; i < 12; i++)
        hot[c][s][i] = set_line(c, blocks[$urandom_range(3)], set, $urandom_range(1023));
      end
    end
    for (int i = 0; i < 15000; i++) begin
      for (int c = 0; c < LANES; c++) begin
        int pick = $urandom_range(99);
        int h = $urandom_range(3);
        line_t line = hot[c][$urandom_range(5)][$urandom_range(11)];
        if (hq[c].size() > 24 || $urandom_range(99) > 40) continue;
        if (block_of(line) == BLK_PART && h == 3 && $urandom_range(9) != 0) h = $urandom_range(2);
        if (pick < 25) void'(send(c, h, random_op(), private_line(c)));
        else if (pick < 28) void'(new_req(c, HOSTS, random_bg_op(), line, 1));
        else void'(send(c, h, random_op(), line));
      end
      tick();
    end
    drain(phase);
  endtask

  // random traffic with everything mixed and property checks only
  task automatic test_random_mixed(int seed);
    // verilator no_inline_task
    line_t hot[LANES][16];
    logic [10:0] blocks[4] = '{BLK_PLAIN, BLK_OMH, BLK_LOSSY, BLK_PART};
    longint rst_until[HOSTS];
    phase = $sformatf("mixed random %0d", seed);
    process::self().srandom(seed + 7);
    reset_dut($urandom_range(4), $urandom_range(200, 64), 0);
    random_run = 1;
    mem_stop_pct = 10;
    mem_min = 1;
    mem_max = 80;
    nxt_noise_pct = 10;
    for (int c = 0; c < LANES; c++) begin
      int set = $urandom_range(PD_SF_SETS - 1);
      for (int i = 0; i < 16; i++) begin
        if (i < 10) hot[c][i] = set_line(c, blocks[$urandom_range(3)], set, $urandom_range(1023));
        else hot[c][i] = block_line(c, blocks[$urandom_range(3)], rand_offset());
      end
    end
    foreach (rst_until[h]) rst_until[h] = 0;
    for (int i = 0; i < 25000; i++) begin
      if (i % 500 == 0) begin
        full_slack = 1'($urandom_range(1));
        for (int h = 0; h < HOSTS; h++) begin
          int mode = $urandom_range(9);
          if (mode < 2) host_mode(h, 0, 1, 30, 3, 4);
          else if (mode < 4) host_mode(h, 15, 20, 150, 3, 3);
          else host_mode(h, 70, 1, 40, 1, 2);
        end
        for (int c = 0; c < LANES; c++) haz_rate[c] = $urandom_range(100, 40);
      end
      for (int h = 0; h < HOSTS; h++) begin
        bit busy = 0;
        if (!rst_req[h] && $urandom_range(2999) == 0) begin
          rst_req[h]   = 1;
          rst_until[h] = cycle + $urandom_range(400, 50);
        end
        if (rst_req[h] && cycle >= rst_until[h]) begin
          foreach (reqs[s]) if (reqs[s].host == h && reqs[s].state != ST_DONE) busy = 1;
          if (!busy) rst_req[h] = 0;
        end
      end
      for (int c = 0; c < LANES; c++) begin
        int pick = $urandom_range(99);
        int h = $urandom_range(3);
        line_t line = hot[c][$urandom_range(15)];
        if (rst_req[h] || hq[c].size() > 40 || $urandom_range(99) > 60) continue;
        if (pick < 25) void'(send(c, h, random_op(), private_line(c)));
        else if (pick < 28) void'(new_req(c, HOSTS, random_bg_op(), line, 1));
        else void'(send(c, h, random_op(), line));
      end
      tick();
    end
    drain(phase);
  endtask

  // sets holding lines of several blocks, some of them full, read by random hosts
  task automatic fill_blocks(int sets, int per_set);
    // verilator no_inline_task
    logic [10:0] blocks[3] = '{BLK_PLAIN, BLK_OMH, BLK_LOSSY};
    for (int c = 0; c < LANES; c++) begin
      for (int k = 0; k < sets; k++) begin
        int set = $urandom_range(PD_SF_SETS - 1);
        for (int i = 0; i < per_set; i++) begin
          read_by(c, set_line(c, blocks[i%3], set, 32 * k + i + 1), 4'($urandom_range(15, 1)));
        end
      end
    end
    for (int i = 0; i < 60; i++) begin
      int c = $urandom_range(1);
      line_t line = block_line(c, blocks[$urandom_range(2)], rand_offset());
      read_by(c, line, 4'($urandom_range(15, 1)));
    end
    wait_all(4000);
    idle(20);
  endtask

  // directed: a block sweep removes every line of the block and snoops every holder
  task automatic test_sweep_block();
    // verilator no_inline_task
    phase = "sweep block";
    reset_dut(1, 0, 1);
    fill_blocks(6, 11);
    compare_rows("sweep block, before");
    sweep(BLK_PLAIN, 0, 0, 20000);
    idle(20);
    compare_rows("sweep block, after");
    check_rows_clear("sweep block", BLK_PLAIN, 0, '1, '{default: 0});
    // the swept lines miss: writes snoop nobody
    for (int i = 0; i < 40; i++) begin
      int c = $urandom_range(1);
      void'(send(c, $urandom_range(3), random_op(), block_line(c, BLK_PLAIN, rand_offset())));
      void'(send(c, $urandom_range(3), random_op(), block_line(c, BLK_OMH, rand_offset())));
      idle(3);
    end
    drain("sweep block");
    compare_rows("sweep block, traffic after");
  endtask

  // directed: a host sweep clears one host and keeps the others
  task automatic test_sweep_host();
    // verilator no_inline_task
    phase = "sweep host";
    reset_dut(2, 0, 1);
    fill_blocks(5, 12);
    sweep(BLK_OMH, 1, 1, 20000);
    idle(20);
    compare_rows("sweep host");
    check_rows_clear("sweep host", BLK_OMH, 0, 4'b0010, '{default: 0});
    sweep(BLK_LOSSY, 1, 3, 20000);
    idle(20);
    compare_rows("sweep host, second");
    for (int i = 0; i < 60; i++) begin
      int c = $urandom_range(1);
      void'(send(c, $urandom_range(3), random_op(), block_line(c, BLK_OMH, rand_offset())));
      idle(2);
    end
    drain("sweep host");
    compare_rows("sweep host, traffic after");
  endtask

  // random: a port reset clears the host's presence while requests run
  task automatic test_reset_clear();
    // verilator no_inline_task
    line_t hot[LANES][24];
    logic [10:0] blocks[3] = '{BLK_PLAIN, BLK_OMH, BLK_LOSSY};
    bit allowed[longint];
    longint rise;
    phase = "reset clear";
    reset_dut(0, 0, 0);
    for (int c = 0; c < LANES; c++) begin
      int set = $urandom_range(PD_SF_SETS - 1);
      for (int i = 0; i < 24; i++) begin
        if (i < 10) hot[c][i] = set_line(c, blocks[$urandom_range(2)], set, $urandom_range(1023));
        else hot[c][i] = block_line(c, blocks[$urandom_range(2)], rand_offset());
      end
    end
    rise = -1;
    for (int i = 0; i < 7000; i++) begin
      if (i == 1500) begin
        rst_req[2] = 1;
        rise = cycle + 1;
      end
      for (int c = 0; c < LANES; c++) begin
        int h = $urandom_range(3);
        int pick = $urandom_range(99);
        if (rst_req[h] || hq[c].size() > 30 || $urandom_range(99) > 50) continue;
        if (pick < 20) void'(send(c, h, random_op(), private_line(c)));
        else if (pick < 75) void'(send(c, h, PD_LOP_RD, hot[c][$urandom_range(23)]));
        else void'(send(c, h, random_op(), hot[c][$urandom_range(23)]));
      end
      tick();
    end
    wait_all(4000);
    idle(4 * PD_SF_SETS);
    // reads of host 2 that reached the filter after the reset may set its bit again
    foreach (reqs[s]) begin
      if (reqs[s].host == 2 && !reqs[s].write && reqs[s].shared && reqs[s].iss >= rise - 4)
        allowed[line_key(reqs[s].lane, reqs[s].line)] = 1;
    end
    check_rows_clear("reset clear", '0, 1, 4'b0100, allowed);
    rst_req[2] = 0;
    drain("reset clear");
  endtask

  // a snoop of this line sent to the host and not yet answered
  function automatic bit snoop_open(int host, int lane, line_t line);
    // verilator no_inline_task
    foreach (outst[host][id])
      if (outst[host][id].lane == lane && outst[host][id].line == line && !outst[host][id].to_maybe)
        return 1;
    return 0;
  endfunction

  // directed: a block sweep meets writes parked on their snoops and reads that evict
  task automatic test_sweep_parked_write();
    // verilator no_inline_task
    // the writes and evictions of both lanes fit the tracker together, lane 1
    // short of the last entry
    localparam int Writes = PD_TRK_ENTRIES >= 16 ? 4 : 2;
    localparam int Evictions = PD_TRK_ENTRIES >= 16 ? 4 : 1;
    localparam int SetupWait = 400;
    localparam int WalkWait = 4 * PD_SF_SETS + 400;
    localparam int Sets[LANES] = '{3, 6};
    line_t lines[LANES][8];
    line_t others[LANES][4];
    int writes[LANES][4];
    int blocked[LANES];
    bit evicting[LANES];
    bit reached;
    int waited;
    int setup[3];
    phase = "sweep parked write";

    // From a reset, with the random stream of the case's own, so the cases
    // before it decide nothing here.
    process::self().srandom(bench_seed * 7919 + 61);
    reset_dut(3, 0, 0);

    // one full set per lane: lines 0 to 3 held by hosts 0 to 2, lines 4 to 7 by host 1
    for (int c = 0; c < LANES; c++) begin
      for (int i = 0; i < 8; i++) begin
        lines[c][i] = set_line(c, BLK_PLAIN, Sets[c], 100 + i);
        read_by(c, lines[c][i], i < 4 ? 4'b0111 : 4'b0010);
      end
      for (int i = 0; i < 4; i++) others[c][i] = set_line(c, BLK_LOSSY, Sets[c], 200 + i);
    end
    wait_all(2000);

    // Host 0 never answers until released, so the writes of host 2 park on
    // their snoops and keep their ways pending. Host 1 answers the writes.
    host_mode(0, 100, 1, 12, 100, 0);
    for (int c = 0; c < LANES; c++) begin
      for (int i = 0; i < Writes; i++) writes[c][i] = send(c, 2, PD_LOP_WR, lines[c][i]);
    end
    waited = 0;
    do begin
      tick();
      waited++;
      reached = 1;
      for (int c = 0; c < LANES; c++) begin
        for (int i = 0; i < Writes; i++) begin
          reached &= reqs[writes[c][i]].state == ST_SF && snoop_open(0, c, lines[c][i]) &&
              !snoop_open(1, c, lines[c][i]);
        end
      end
    end while (!reached && waited < SetupWait);
    check(reached, $sformatf(
          "sweep parked write: writes not parked on host 0 alone after %0d cycles", waited));
    setup[0] = waited;

    // reads of another block into the full sets evict lines of host 1, which
    // now never answers until released
    host_mode(1, 100, 1, 12, 100, 0);
    for (int c = 0; c < LANES; c++) begin
      for (int i = 0; i < Evictions; i++) void'(send(c, 3, PD_LOP_RD, others[c][i]));
    end
    waited = 0;
    do begin
      tick();
      waited++;
      reached = 1;
      for (int c = 0; c < LANES; c++) begin
        evicting[c] = 0;
        for (int i = Writes; i < 8; i++) evicting[c] |= snoop_open(1, c, lines[c][i]);
        reached &= evicting[c];
      end
    end while (!reached && waited < SetupWait);
    for (int c = 0; c < LANES; c++) begin
      check(evicting[c], $sformatf(
            "sweep parked write: no eviction snoop to host 1 open in lane %0d after %0d cycles",
            c,
            waited
            ));
    end
    setup[1] = waited;

    // The sweep must reach each set while its writes and evictions wait, and
    // wait there itself until the hosts answer.
    foreach (blocked[c]) blocked[c] = walk_blocked_lane[c];
    sweep_begin(BLK_PLAIN, 0, 0);
    waited = 0;
    do begin
      tick();
      waited++;
      reached = 1;
      foreach (blocked[c]) reached &= walk_blocked_lane[c] != blocked[c];
    end while (!reached && waited < WalkWait);
    setup[2] = waited;
    for (int c = 0; c < LANES; c++) begin
      check(walk_blocked_lane[c] != blocked[c], $sformatf(
            "sweep parked write: the walk of lane %0d never met a pending way in %0d cycles",
            c,
            waited
            ));
      for (int i = 0; i < Writes; i++) begin
        check(reqs[writes[c][i]].state == ST_SF, $sformatf(
              "sweep parked write: write of lane %0d line %h left the filter before the answers",
              c,
              lines[c][i]
              ));
      end
    end
    check(sf_sw_busy && !sweep_done_seen,
          "sweep parked write: the sweep ended with snoops of the block unanswered");

    host_answer(0, 12);
    host_answer(1, 12);
    sweep_wait(20000);
    $display(
        "sweep parked write: writes parked after %0d cycles, evictions after %0d, walk held after %0d, sweep done after %0d",
        setup[0], setup[1], setup[2], sweep_done_cycle - sweep_start);
    idle(20);
    check_rows_clear("sweep parked write", BLK_PLAIN, 0, '1, '{default: 0});
    // each holder is snooped once, by the write, an eviction or the sweep
    for (int c = 0; c < LANES; c++) begin
      for (int i = 0; i < 8; i++) begin
        for (int h = 0; h < 3; h++) begin
          int expect_count = (i < 4) || (h == 1);
          check(snoops_of(h, c, lines[c][i]) == expect_count, $sformatf(
                "sweep parked write: host %0d snooped %0d times for lane %0d line %h, expected %0d",
                h,
                snoops_of(
                    h, c, lines[c][i]
                ),
                c,
                lines[c][i],
                expect_count
                ));
        end
      end
    end
    drain("sweep parked write");
  endtask

  // directed: a block sweep waits for tracker entries held by a silent host
  task automatic test_sweep_full_tracker();
    // verilator no_inline_task
    line_t lane1[70];
    line_t lane0[5];
    line_t swept[LANES][20];
    phase = "sweep full tracker";
    reset_dut(2, 0, 0);
    foreach (swept[c, i]) begin
      swept[c][i] = block_line(c, BLK_OMH, rand_offset());
      read_by(c, swept[c][i], 4'($urandom_range(15, 1)));
    end
    host_mode(3, 0, 1, 10, 0, 0);
    foreach (lane1[i]) lane1[i] = block_line(1, BLK_PLAIN, 21'(i * 4099 + 7));
    foreach (lane0[i]) lane0[i] = block_line(0, BLK_PLAIN, 21'(i * 8191 + 3));
    foreach (lane1[i]) void'(send(1, 3, PD_LOP_RD, lane1[i]));
    foreach (lane0[i]) void'(send(0, 3, PD_LOP_RD, lane0[i]));
    wait_all(4000);
    foreach (lane1[i]) void'(send(1, 0, PD_LOP_WR, lane1[i]));
    idle(300);
    foreach (lane0[i]) void'(send(0, 1, PD_LOP_WR, lane0[i]));
    idle(300);
    check(sf_trk_count == PD_TRK_ENTRIES, $sformatf(
          "sweep full tracker: %0d entries held, expected %0d", sf_trk_count, PD_TRK_ENTRIES));
    sweep_begin(BLK_OMH, 0, 0);
    idle(3000);
    check(!sweep_done_seen && sf_sw_busy, "sweep full tracker: the sweep waits for entries");
    host_mode(3, 90, 1, 10, 0, 0);
    sweep_wait(20000);
    check_rows_clear("sweep full tracker", BLK_OMH, 0, '1, '{default: 0});
    drain("sweep full tracker");
  endtask

  // reads of host 3 to new lines of the top sets of each lane
  // The reads waiting in pd_sf are kept below the park depth, so other
  // requests can still reach the filter.
  int starve_next[LANES];

  function automatic void starve_traffic(int sets, int limit, int wait_limit);
    // verilator no_inline_task
    for (int c = 0; c < LANES; c++) begin
      int set = PD_SF_SETS - 1 - starve_next[c] % sets;
      if (hq[c].size() >= limit || in_sf[c] >= wait_limit) continue;
      void'(send(c, 3, PD_LOP_RD, set_line(c, BLK_PLAIN, set, starve_next[c] / sets)));
      starve_next[c]++;
    end
  endfunction

  // directed: host reads evict lines of a host that withholds its snoop
  // credits, so every tracker entry stays busy until the time-out, while a
  // block sweep runs. The sweep must end within the bound S of the
  // specification (Reconfiguration, completion bounds), with K zero and the
  // time-out on. The owner reads new lines of the block into the free ways of
  // set 0 after the sweep has first read it, and the sweep must not snoop them.
  task automatic test_sweep_starved();
    // verilator no_inline_task
    localparam int Tick = 400;
    localparam int TrafficSets = 8;
    localparam int SweptSets = 12;
    localparam int SweptWays = 6;
    localparam int BesideReads = PD_SF_WAYS - SweptWays;
    localparam int BesideStart = 100;
    localparam int FillLimit = 4000;
    localparam int QueueLimit = 8;
    localparam int WaitLimit = 48;
    int sets[LANES][SweptSets];
    bit recorded[longint];
    bit beside[longint];
    int beside_sent[LANES];
    int waited;
    longint lines;
    longint entry_hold;
    longint bound;
    longint took;
    int waiting;
    phase = "sweep starved";
    reset_dut(2, Tick, 0);

    // lines of the swept block in set 0 and a few sets below the traffic
    // sets, read by hosts 0 to 2
    for (int c = 0; c < LANES; c++) begin
      for (int k = 0; k < SweptSets; k++) begin
        bit taken;
        do begin
          sets[c][k] = k == 0 ? 0 : $urandom_range(PD_SF_SETS - TrafficSets - 1, 1);
          taken = 0;
          for (int j = 0; j < k; j++) taken |= sets[c][j] == sets[c][k];
        end while (taken);
        for (int i = 0; i < SweptWays; i++) begin
          line_t line = set_line(c, BLK_OMH, sets[c][k], 600 + k * SweptWays + i);
          read_by(c, line, 4'($urandom_range(7, 1)));
          recorded[line_key(c, line)] = 1;
        end
      end
    end
    wait_all(4000);

    // host 3 reads new lines of another block in the top sets, so that once
    // a set is full each read evicts a line that only host 3 holds
    host_mode(3, 0, 1, 10, 0, 0);
    foreach (starve_next[c]) starve_next[c] = 0;
    waited = 0;
    do begin
      starve_traffic(TrafficSets, QueueLimit, WaitLimit);
      tick();
      waited++;
    end while (!(sf_trk_count == PD_TRK_ENTRIES && in_sf[0] + in_sf[1] >= 2 * QueueLimit) &&
               waited < FillLimit);
    check(sf_trk_count == PD_TRK_ENTRIES, $sformatf(
          "sweep starved: %0d tracker entries held before the sweep, expected %0d",
          sf_trk_count,
          PD_TRK_ENTRIES
          ));

    // S = K + 21 * (F + m) + (ceil(m / 63) + 2) * (E + 42), with E = 4 * TICK + 96.
    // F and the 63 entries that a sweep can count on are taken at the size of
    // the build, as the set count of a lane half and one short of the tracker.
    lines = recorded.size();
    entry_hold = 4 * Tick + 96;
    bound = 21 * (longint'(PD_SF_SETS) + lines) +
        ((lines + PD_TRK_ENTRIES - 2) / (PD_TRK_ENTRIES - 1) + 2) * (entry_hold + 42);
    sweep_begin(BLK_OMH, 0, 0);
    waited  = 0;
    waiting = 0;
    foreach (beside_sent[c]) beside_sent[c] = 0;
    while (!sweep_done_seen && waited <= bound) begin
      // The walk reads set 0 first, within a few cycles of its start.
      for (int c = 0; c < LANES; c++) begin
        line_t line;
        if (beside_sent[c] == BesideReads || waited < BesideStart) continue;
        line = set_line(c, BLK_OMH, 0, 800 + beside_sent[c]);
        beside[line_key(c, line)] = 1;
        sweep_beside[line_key(c, line)] = 1;
        void'(send(c, 1, PD_LOP_RD, line));
        beside_sent[c]++;
      end
      starve_traffic(TrafficSets, QueueLimit, WaitLimit);
      tick();
      waited++;
      if (sf_trk_count == PD_TRK_ENTRIES && in_sf[0] + in_sf[1] >= 2 * QueueLimit) waiting++;
    end
    took = sweep_done_cycle - sweep_start + 1;
    check(sweep_done_seen && took <= bound, $sformatf(
          "sweep starved: block sweep of %0d lines not done within the bound of %0d cycles (%s)",
          lines,
          bound,
          sweep_done_seen ? $sformatf(
              "done after %0d", took
          ) : "still running"
          ));
    check(waiting > 0, "sweep starved: host reads never waited on a full tracker during the sweep");
    $display(
        "sweep starved: %0d lines, bound %0d cycles, %s, full tracker with reads waiting %0d cycles",
        lines, bound, sweep_done_seen ? $sformatf("done after %0d", took) : "not done", waiting);

    // traffic stops, so a starved sweep still ends and the bench can drain
    sweep_wait(40 * int'(bound));
    wait_all(4000);
    check_rows_clear("sweep starved", BLK_OMH, 0, '1, beside);
    foreach (beside[lk]) begin
      int lane = int'(lk >> 32);
      line_t line = line_t'(lk);
      check(snoops_of(1, lane, line) == 0, $sformatf(
            "sweep starved: lane %0d line %h read beside the sweep was snooped", lane, line));
    end
    host_mode(3, 60, 1, 12, 0, 0);
    drain("sweep starved");
  endtask

  // random: sweeps of blocks and hosts while the other traffic runs; the swept
  // hosts leave the block alone from the drain before the sweep to its end
  task automatic test_random_sweep(int seed);
    // verilator no_inline_task
    line_t hot[LANES][16];
    logic [10:0] blocks[3] = '{BLK_PLAIN, BLK_OMH, BLK_LOSSY};
    int step;
    logic [10:0] block;
    bit host_only;
    int host;
    bit [HOSTS-1:0] quiet;
    phase = $sformatf("random sweep %0d", seed);
    process::self().srandom(seed + 13);
    reset_dut($urandom_range(4), $urandom_range(200, 64), 0);
    random_run = 1;
    mem_stop_pct = 10;
    mem_min = 1;
    mem_max = 80;
    nxt_noise_pct = 10;
    for (int c = 0; c < LANES; c++) begin
      int set = $urandom_range(PD_SF_SETS - 1);
      for (int i = 0; i < 16; i++) begin
        if (i < 10) hot[c][i] = set_line(c, blocks[$urandom_range(2)], set, $urandom_range(1023));
        else hot[c][i] = block_line(c, blocks[$urandom_range(2)], rand_offset());
      end
    end
    step = 0;
    quiet = '0;
    block = BLK_PLAIN;
    for (int i = 0; i < 14000; i++) begin
      if (i % 1000 == 0) begin
        for (int h = 0; h < HOSTS; h++) begin
          if ($urandom_range(3) == 0) host_mode(h, 15, 20, 150, 2, 0);
          else host_mode(h, 70, 1, 40, 0, 0);
        end
        for (int c = 0; c < LANES; c++) haz_rate[c] = $urandom_range(100, 40);
      end

      // pick a sweep, drain the swept hosts' requests to the block, sweep
      if (step == 0 && i % 3500 == 200) begin
        block = blocks[$urandom_range(2)];
        host_only = 1'($urandom_range(1));
        host = $urandom_range(3);
        quiet = host_only ? HOSTS'(1 << host) : '1;
        step = 1;
      end
      if (step == 1) begin
        bit busy = 0;
        foreach (reqs[s]) begin
          if (reqs[s].state != ST_DONE && !reqs[s].bg && quiet[reqs[s].host] &&
              block_of(reqs[s].line) == block)
            busy = 1;
        end
        if (!busy) begin
          sweep_begin(block, host_only, host);
          step = 2;
        end
      end
      if (step == 2 && sweep_done_seen) begin
        step  = 0;
        quiet = '0;
      end

      for (int c = 0; c < LANES; c++) begin
        int pick = $urandom_range(99);
        int h = $urandom_range(3);
        line_t line = hot[c][$urandom_range(15)];
        if (hq[c].size() > 40 || $urandom_range(99) > 60) continue;
        if (pick < 25) void'(send(c, h, random_op(), private_line(c)));
        else if (pick < 28) void'(new_req(c, HOSTS, random_bg_op(), line, 1));
        else if (!(quiet[h] && block_of(line) == block)) void'(send(c, h, random_op(), line));
      end
      tick();
    end
    if (step == 2) sweep_wait(20000);
    drain(phase);
  endtask
