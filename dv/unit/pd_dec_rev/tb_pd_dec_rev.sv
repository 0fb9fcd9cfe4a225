module tb_pd_dec_rev;

  import pd_dec_model_pkg::*;

  localparam int Lat = 3;
  localparam int Hosts = 4;
  localparam int Watchdog = 2_000_000;
  localparam longint unsigned HpaTop = 64'h10_0000_0000_0000;
  localparam longint unsigned PoolTop = PoolUnits * Unit;

  logic                      clk;
  logic                      rst_n;
  logic [Hosts*HostCfgW-1:0] rcfg_dcfg;
  logic                      sf_xlt_vld;
  logic [               1:0] sf_xlt_host;
  logic [              31:0] sf_xlt_dpa_line;
  logic                      dec_xlt_vld;
  logic                      dec_xlt_hit;
  logic [              45:0] dec_xlt_line;

  pd_dec_rev u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .rcfg_dcfg      (rcfg_dcfg),
      .sf_xlt_vld     (sf_xlt_vld),
      .sf_xlt_host    (sf_xlt_host),
      .sf_xlt_dpa_line(sf_xlt_dpa_line),
      .dec_xlt_vld    (dec_xlt_vld),
      .dec_xlt_hit    (dec_xlt_hit),
      .dec_xlt_line   (dec_xlt_line)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct {
    longint unsigned stamp;
    int unsigned host;
    longint unsigned dpa;
    bit hit;
    longint unsigned addr;
  } expect_t;

  expect_t pending[$];
  pd_rng rng;
  pd_host_cfg cur_cfg[Hosts];
  pd_host_cfg next_cfg[Hosts];
  pd_tally tally = new();
  bit reset_clean = 1;

  // stimulus coverage, checked at the end
  int hit_count[7][7];
  int edge_hit_count[7][7];
  int host_hit_count[Hosts];
  int miss_count = 0;
  int top_hit_count = 0;
  int pool_top_hit_count = 0;

  function automatic void check_output(expect_t e);
    bit good = 1;
    if (!dec_xlt_vld) begin
      tally.fail($sformatf("host %0d dpa %h: no dec_xlt_vld %0d cycles later", e.host, e.dpa, Lat));
      return;
    end
    if (dec_xlt_hit !== e.hit) begin
      tally.fail($sformatf("host %0d dpa %h: hit %0d, model %0d", e.host, e.dpa, dec_xlt_hit, e.hit
                 ));
      good = 0;
    end
    if (e.hit && dec_xlt_line !== e.addr[51:6]) begin
      tally.fail($sformatf(
                 "host %0d dpa %h: line %h, model %h", e.host, e.dpa, dec_xlt_line, e.addr[51:6]));
      good = 0;
    end
    if (good) tally.passed++;
  endfunction

  // the model must invert itself: a hit decodes forward to the same dpa
  function automatic void note_hit(expect_t e);
    pd_host_cfg cfg = cur_cfg[e.host];
    longint unsigned dpa;
    int d = cfg.find(e.addr);
    tally.check(cfg.forward(e.addr, dpa) && dpa == e.dpa, $sformatf(
                "model round trip, host %0d dpa %h addr %h", e.host, e.dpa, e.addr));
    if (d >= 0) begin
      pd_decoder dd = cfg.dec[d];
      longint unsigned in_gran = (e.dpa - dd.dpa_lo()) % dd.gran();
      hit_count[dd.ways_code][dd.gran_code]++;
      if (in_gran == 0 || in_gran == dd.gran() - Line) edge_hit_count[dd.ways_code][dd.gran_code]++;
    end
    host_hit_count[e.host]++;
    if (e.addr >= HpaTop - Unit) top_hit_count++;
    if (e.dpa >= PoolTop - Unit) pool_top_hit_count++;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      pending.delete();
      if (dec_xlt_vld || dec_xlt_hit) begin
        reset_clean = 0;
        tally.fail("dec_xlt_vld or dec_xlt_hit set during reset");
      end
    end else begin
      if (pending.size() != 0 && pending[0].stamp + Lat == tally.cycle) begin
        check_output(pending.pop_front());
      end else if (dec_xlt_vld) begin
        tally.fail("dec_xlt_vld with no request due");
      end
      if (sf_xlt_vld) begin
        expect_t e;
        e.stamp = tally.cycle;
        e.host  = sf_xlt_host;
        e.dpa   = {sf_xlt_dpa_line, 6'b0};
        e.hit   = cur_cfg[e.host].reverse(e.dpa, e.addr);
        if (e.hit) note_hit(e);
        else miss_count++;
        pending.push_back(e);
      end
    end
    tally.cycle++;
  end

  initial begin
    repeat (Watchdog) @(posedge clk);
    tally.fail($sformatf("watchdog: test still running after %0d cycles", Watchdog));
    tally.close();
    $fatal(1, "watchdog");
  end

  task automatic load(int unsigned host, longint unsigned dpa);
    sf_xlt_vld <= 1'b1;
    sf_xlt_host <= 2'(host);
    sf_xlt_dpa_line <= dpa[37:6];
  endtask

  task automatic send(int unsigned host, longint unsigned dpa);
    @(posedge clk);
    load(host, dpa);
    if (rng.chance(20)) begin
      @(posedge clk);
      sf_xlt_vld <= 1'b0;
      sf_xlt_host <= 2'(rng.next());
      sf_xlt_dpa_line <= 32'(rng.next());
    end
  endtask

  task automatic idle(int unsigned cycles);
    @(posedge clk);
    sf_xlt_vld <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // next_cfg becomes active with the pipeline empty, as at commit
  task automatic commit();
    logic [Hosts*HostCfgW-1:0] all_hosts;
    for (int h = 0; h < Hosts; h++) all_hosts[h*HostCfgW+:HostCfgW] = next_cfg[h].pack();
    idle(Lat + 1);
    rcfg_dcfg <= all_hosts;
    cur_cfg = next_cfg;
  endtask

  task automatic send_boundaries(int unsigned host, pd_decoder dd);
    longint unsigned g = dd.gran();
    longint unsigned total = dd.dpa_chunks();
    longint unsigned span = min_of(total, 6);
    for (longint unsigned c = 0; c < span; c++) begin
      if (c > 0) send(host, dd.dpa_lo() + c * g - Line);
      send(host, dd.dpa_lo() + c * g);
    end
    for (longint unsigned c = total - span; c < total; c++) begin
      send(host, dd.dpa_lo() + c * g);
      send(host, dd.dpa_lo() + c * g + g - Line);
    end
    if (dd.dpa_lo() >= Line) send(host, dd.dpa_lo() - Line);
    if (dd.dpa_end() < PoolTop) send(host, dd.dpa_end());
  endtask

  // mostly inside a decoder, sometimes just outside, sometimes anywhere in dpa space
  task automatic send_random(int unsigned count);
    repeat (count) begin
      int unsigned host = 32'(rng.below(Hosts));
      pd_host_cfg cfg = cur_cfg[host];
      pd_decoder dd = cfg.dec[cfg.pick_enabled(rng)];
      longint unsigned g = dd.gran();
      longint unsigned total = dd.dpa_chunks();
      longint unsigned c = rng.below(total);
      longint unsigned dpa;
      case (rng.below(
          6
      ))
        0: dpa = rng.below(64'h40_0000_0000 / Line) * Line;
        1: dpa = dd.dpa_lo() + c * g;
        2: dpa = dd.dpa_lo() + c * g + g - Line;
        3: dpa = (dd.dpa_lo() >= Line && rng.chance(50)) ? dd.dpa_lo() - Line : dd.dpa_end();
        default: dpa = dd.dpa_lo() + c * g + rng.below(g / Line) * Line;
      endcase
      send(host, dpa);
    end
  endtask

  task automatic spec_example();
    longint unsigned addr;
    foreach (next_cfg[h]) next_cfg[h] = new();
    next_cfg[1].dec[0].en = 1;
    next_cfg[1].dec[0].base = 0;
    next_cfg[1].dec[0].size = 1;
    next_cfg[1].dec[0].ways_code = PD_WAYS_3;
    next_cfg[1].dec[0].gran_code = 0;
    next_cfg[1].dec[0].pos = 1;
    next_cfg[1].dec[0].dpa_base = 0;
    tally.check(next_cfg[1].reverse(64'h000, addr) && addr == 64'h100,
                "model: dpa 0x000 from 0x100");
    tally.check(next_cfg[1].reverse(64'h0c0, addr) && addr == 64'h1c0,
                "model: dpa 0x0c0 from 0x1c0");
    tally.check(next_cfg[1].reverse(64'h100, addr) && addr == 64'h400,
                "model: dpa 0x100 from 0x400");
    commit();
    send(1, 64'h000);
    send(1, 64'h0c0);
    send(1, 64'h100);
    send(0, 64'h100);
    send(1, Unit);
  endtask

  // every ways and granularity, positions spread over the four hosts
  task automatic sweep();
    for (int w = 0; w < 7; w++) begin
      for (int g = 0; g < 7; g++) begin
        for (int p0 = 0; p0 < int'(ways_of(w)); p0 += Hosts) begin
          int unsigned d[Hosts];
          for (int h = 0; h < Hosts; h++) begin
            int p = (p0 + h < int'(ways_of(w))) ? p0 + h : int'(rng.below(ways_of(w)));
            next_cfg[h] = new();
            d[h] = next_cfg[h].build(
                rng,
                32'(1 + rng.below(4)),
                rng.chance(
                    20
                ),
                rng.chance(
                    20
                ),
                w,
                g,
                p,
                rng.chance(
                    50) ? 0 : 1
            );
          end
          commit();
          for (int h = 0; h < Hosts; h++) send_boundaries(h, cur_cfg[h].dec[d[h]]);
          send_random(16);
        end
      end
    end
  endtask

  // the whole pool behind one decoder, at the bottom or the top of the host space
  task automatic extremes();
    for (int w = 0; w < 7; w++) begin
      for (int g = 0; g < 7; g++) begin
        int unsigned d[Hosts];
        for (int h = 0; h < Hosts; h++) begin
          next_cfg[h] = new();
          d[h] = next_cfg[h].build(rng, 1, 1, rng.chance(50), w, g, -1, PoolUnits);
        end
        commit();
        for (int h = 0; h < Hosts; h++) send_boundaries(h, cur_cfg[h].dec[d[h]]);
        send_random(20);
      end
    end
  endtask

  task automatic random_configs(int unsigned count);
    repeat (count) begin
      for (int h = 0; h < Hosts; h++) begin
        next_cfg[h] = new();
        void'(next_cfg[h].build(rng, 32'(1 + rng.below(4)), rng.chance(15), rng.chance(15)));
      end
      commit();
      send_random(100);
    end
  endtask

  task automatic reset_in_traffic();
    random_configs(1);
    send_random(20);
    @(posedge clk);
    load(32'(rng.below(Hosts)), rng.below(PoolTop / Line) * Line);
    #3;
    rst_n = 1'b0;
    sf_xlt_vld = 1'b0;
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    sf_xlt_vld = 1'b1;
    sf_xlt_host = 2'(rng.below(Hosts));
    sf_xlt_dpa_line = 32'(rng.below(PoolTop / Line));
    @(posedge clk);
    sf_xlt_vld <= 1'b0;
    send_random(30);
    idle(Lat + 2);
    tally.check(reset_clean, "outputs stay clear during reset");
  endtask

  function automatic void coverage_checks();
    for (int w = 0; w < 7; w++) begin
      for (int g = 0; g < 7; g++) begin
        tally.check(hit_count[w][g] > 0, $sformatf("no hit with ways code %0d gran %0d", w, g));
        tally.check(edge_hit_count[w][g] > 0, $sformatf("no chunk-edge hit, ways %0d gran %0d", w, g
                    ));
      end
    end
    for (int h = 0; h < Hosts; h++)
      tally.check(host_hit_count[h] > 0, $sformatf("no hit on host %0d", h));
    tally.check(miss_count > 0, "no miss");
    tally.check(top_hit_count > 0, "no hit in the top 256 MB of the host space");
    tally.check(pool_top_hit_count > 0, "no hit in the top 256 MB of the pool");
  endfunction

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    foreach (cur_cfg[h]) cur_cfg[h] = new();
    rst_n = 1'b0;
    rcfg_dcfg = '0;
    sf_xlt_vld = 1'b0;
    sf_xlt_host = '0;
    sf_xlt_dpa_line = '0;
    repeat (4) @(posedge clk);
    #3;
    rst_n = 1'b1;

    spec_example();
    sweep();
    extremes();
    random_configs(100);
    reset_in_traffic();
    random_configs(10);
    idle(Lat + 2);

    tally.check(pending.size() == 0, "requests left in flight at the end");
    coverage_checks();
    tally.close();
    if (tally.failed != 0) $fatal(1, "pd_dec_rev unit test failed, seed %0d", seed);
    $finish;
  end

endmodule
