module tb_pd_dec;

  import pd_dec_model_pkg::*;

  localparam int Lat = 5;
  localparam int Watchdog = 2_000_000;
  localparam longint unsigned HpaTop = 64'h10_0000_0000_0000;

  logic                clk;
  logic                rst_n;
  logic [HostCfgW-1:0] rcfg_dcfg;
  logic                hin_req_vld;
  logic [         7:0] hin_req_idx;
  logic [         1:0] hin_req_op;
  logic [        45:0] hin_req_line;
  logic [         6:0] hin_req_slot;
  logic                hin_req_perr;
  logic                dec_vld;
  logic [         7:0] dec_idx;
  logic [         1:0] dec_op;
  logic [         6:0] dec_slot;
  logic                dec_perr;
  logic                dec_err;
  logic [        31:0] dec_dpa_line;
  logic                dec_busy;

  pd_dec u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .rcfg_dcfg   (rcfg_dcfg),
      .hin_req_vld (hin_req_vld),
      .hin_req_idx (hin_req_idx),
      .hin_req_op  (hin_req_op),
      .hin_req_line(hin_req_line),
      .hin_req_slot(hin_req_slot),
      .hin_req_perr(hin_req_perr),
      .dec_vld     (dec_vld),
      .dec_idx     (dec_idx),
      .dec_op      (dec_op),
      .dec_slot    (dec_slot),
      .dec_perr    (dec_perr),
      .dec_err     (dec_err),
      .dec_dpa_line(dec_dpa_line),
      .dec_busy    (dec_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  typedef struct {
    longint unsigned stamp;
    longint unsigned addr;
    logic [7:0] idx;
    logic [1:0] op;
    logic [6:0] slot;
    logic perr;
    bit ok;
    longint unsigned dpa;
  } expect_t;

  expect_t pending[$];
  pd_rng rng;
  pd_host_cfg cur_cfg;
  pd_tally tally = new();
  bit reset_clean = 1;

  // stimulus coverage, checked at the end
  int ok_count[7][7];
  int edge_ok_count[7][7];
  int pos_err_count[7][7];
  int miss_count = 0;
  int perr_miss_count = 0;
  int top_ok_count = 0;
  int big_chunk_ok_count = 0;

  // one decoded request against the model
  function automatic void check_output(expect_t e);
    bit good = 1;
    bit err_exp = !e.perr && !e.ok;
    if (!dec_vld) begin
      tally.fail($sformatf("addr %h: no dec_vld %0d cycles after the request", e.addr, Lat));
      return;
    end
    if (dec_idx !== e.idx || dec_op !== e.op || dec_slot !== e.slot || dec_perr !== e.perr) begin
      tally.fail($sformatf("addr %h: pass-through fields differ", e.addr));
      good = 0;
    end
    if (dec_err !== err_exp) begin
      tally.fail($sformatf(
                 "addr %h perr %0d: dec_err %0d, model %0d", e.addr, e.perr, dec_err, err_exp));
      good = 0;
    end
    if (e.ok && dec_dpa_line !== e.dpa[37:6]) begin
      tally.fail($sformatf("addr %h: dpa line %h, model %h", e.addr, dec_dpa_line, e.dpa[37:6]));
      good = 0;
    end
    if (good) tally.passed++;
  endfunction

  function automatic void note_coverage(expect_t e);
    int d = cur_cfg.find(e.addr);
    if (d < 0) begin
      miss_count++;
      if (e.perr) perr_miss_count++;
    end else begin
      pd_decoder dd = cur_cfg.dec[d];
      longint unsigned in_gran = (e.addr - dd.hpa_lo()) % dd.gran();
      longint unsigned n = (e.addr - dd.hpa_lo()) / dd.gran();
      if (e.ok) begin
        ok_count[dd.ways_code][dd.gran_code]++;
        if (in_gran == 0 || in_gran == dd.gran() - Line)
          edge_ok_count[dd.ways_code][dd.gran_code]++;
        if (e.addr >= HpaTop - Unit) top_ok_count++;
        if (n >= 64'h2_0000_0000) big_chunk_ok_count++;
      end else begin
        pos_err_count[dd.ways_code][dd.gran_code]++;
      end
    end
  endfunction

  // monitor: outputs are compared at the negative edge
  always @(negedge clk) begin
    if (!rst_n) begin
      pending.delete();
      if (dec_vld || dec_busy) begin
        reset_clean = 0;
        tally.fail("dec_vld or dec_busy set during reset");
      end
    end else begin
      if (dec_busy !== (pending.size() != 0)) tally.fail($sformatf("dec_busy %0d", dec_busy));
      if (pending.size() != 0 && pending[0].stamp + Lat == tally.cycle) begin
        check_output(pending.pop_front());
      end else if (dec_vld) begin
        tally.fail("dec_vld with no request due");
      end
      if (hin_req_vld) begin
        expect_t e;
        e.stamp = tally.cycle;
        e.addr = {hin_req_line, 6'b0};
        e.idx = hin_req_idx;
        e.op = hin_req_op;
        e.slot = hin_req_slot;
        e.perr = hin_req_perr;
        e.ok = cur_cfg.forward(e.addr, e.dpa);
        note_coverage(e);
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

  // drivers
  task automatic load(longint unsigned addr);
    hin_req_vld  <= 1'b1;
    hin_req_line <= addr[51:6];
    hin_req_idx  <= 8'(rng.next());
    hin_req_op   <= 2'(rng.next());
    hin_req_slot <= 7'(rng.next());
    hin_req_perr <= rng.chance(5);
  endtask

  // one request, sometimes followed by idle cycles with junk on the bus
  task automatic send(longint unsigned addr);
    @(posedge clk);
    load(addr);
    if (rng.chance(20)) begin
      int unsigned gap = 32'(1 + rng.below(2));
      repeat (gap) begin
        @(posedge clk);
        hin_req_vld  <= 1'b0;
        hin_req_line <= 46'(rng.next());
        hin_req_perr <= rng.chance(50);
      end
    end
  endtask

  task automatic idle(int unsigned cycles);
    @(posedge clk);
    hin_req_vld <= 1'b0;
    repeat (cycles) @(posedge clk);
  endtask

  // decoders change only with the pipeline empty, as at commit
  task automatic commit(pd_host_cfg cfg);
    idle(Lat + 1);
    rcfg_dcfg <= cfg.pack();
    cur_cfg = cfg;
  endtask

  // both sides of every chunk boundary near the start and end, and both ends of the range
  task automatic send_boundaries(pd_decoder dd);
    longint unsigned g = dd.gran();
    longint unsigned total = dd.hpa_chunks();
    longint unsigned span = min_of(total, 2 * dd.ways() + 2);
    for (longint unsigned n = 0; n < span; n++) begin
      if (n > 0) send(dd.hpa_lo() + n * g - Line);
      send(dd.hpa_lo() + n * g);
    end
    for (longint unsigned n = total - span; n < total; n++) begin
      send(dd.hpa_lo() + n * g);
      send(dd.hpa_lo() + n * g + g - Line);
    end
    if (dd.hpa_lo() >= Line) send(dd.hpa_lo() - Line);
    if (dd.hpa_end() < HpaTop) send(dd.hpa_end());
  endtask

  function automatic longint unsigned pick_addr(pd_host_cfg cfg);
    pd_decoder dd;
    longint unsigned g;
    longint unsigned total;
    longint unsigned near;
    longint unsigned n;
    if (rng.chance(4)) return rng.below(HpaTop / Line) * Line;
    dd = cfg.dec[cfg.pick_enabled(rng)];
    g = dd.gran();
    total = dd.hpa_chunks();
    near = min_of(total, 4 * dd.ways());
    case (rng.below(
        4
    ))
      0: n = rng.below(near);
      1: n = total - 1 - rng.below(near);
      default: n = rng.below(total);
    endcase
    case (rng.below(
        5
    ))
      0: return dd.hpa_lo() + n * g;
      1: return dd.hpa_lo() + n * g + g - Line;
      2: begin
        if (dd.hpa_lo() >= Line && (rng.chance(50) || dd.hpa_end() >= HpaTop))
          return dd.hpa_lo() - Line;
        return dd.hpa_end();
      end
      default: return dd.hpa_lo() + n * g + rng.below(g / Line) * Line;
    endcase
  endfunction

  task automatic random_traffic(pd_host_cfg cfg, int unsigned count);
    repeat (count) send(pick_addr(cfg));
  endtask

  // the 3-way example of the specification, 256 B granularity, position 1
  task automatic spec_example();
    pd_host_cfg cfg = new();
    longint unsigned dpa;
    cfg.dec[2].en = 1;
    cfg.dec[2].base = 0;
    cfg.dec[2].size = 1;
    cfg.dec[2].ways_code = PD_WAYS_3;
    cfg.dec[2].gran_code = 0;
    cfg.dec[2].pos = 1;
    cfg.dec[2].dpa_base = 0;
    tally.check(cfg.forward(64'h100, dpa) && dpa == 64'h000, "model: 0x100 maps to dpa 0x000");
    tally.check(cfg.forward(64'h1c0, dpa) && dpa == 64'h0c0, "model: 0x1c0 maps to dpa 0x0c0");
    tally.check(!cfg.forward(64'h200, dpa), "model: 0x200 is a decode error");
    tally.check(cfg.forward(64'h400, dpa) && dpa == 64'h100, "model: 0x400 maps to dpa 0x100");
    commit(cfg);
    send(64'h100);
    send(64'h1c0);
    send(64'h200);
    send(64'h400);
    send(64'h0);
    send(64'h3c0);
  endtask

  // every ways, granularity and position
  task automatic sweep();
    for (int w = 0; w < 7; w++) begin
      for (int g = 0; g < 7; g++) begin
        for (int p = 0; p < int'(ways_of(w)); p++) begin
          pd_host_cfg cfg = new();
          int unsigned d = cfg.build(
              rng, 32'(1 + rng.below(4)), rng.chance(20), rng.chance(20), w, g, p, rng.chance(50) ? 0 : 1
          );
          commit(cfg);
          send_boundaries(cfg.dec[d]);
          random_traffic(cfg, 8);
        end
      end
    end
  endtask

  // largest decoders: the whole pool, at the bottom or the top of the host space
  task automatic extremes();
    for (int w = 0; w < 7; w++) begin
      for (int g = 0; g < 7; g++) begin
        pd_host_cfg  cfg = new();
        int unsigned d = cfg.build(rng, 1, 1, rng.chance(50), w, g, -1, PoolUnits);
        commit(cfg);
        send_boundaries(cfg.dec[d]);
        random_traffic(cfg, 20);
      end
    end
  endtask

  task automatic random_configs(int unsigned count);
    repeat (count) begin
      pd_host_cfg cfg = new();
      void'(cfg.build(rng, 32'(1 + rng.below(4)), rng.chance(15), rng.chance(15)));
      commit(cfg);
      random_traffic(cfg, 100);
    end
  endtask

  // asynchronous reset with requests in flight, then a request in the first cycle after it
  task automatic reset_in_traffic();
    pd_host_cfg cfg = new();
    void'(cfg.build(rng, 4, 0, 0));
    commit(cfg);
    random_traffic(cfg, 30);
    @(posedge clk);
    load(pick_addr(cfg));
    #3;
    rst_n = 1'b0;
    hin_req_vld = 1'b0;
    repeat (3) @(posedge clk);
    #3;
    rst_n = 1'b1;
    hin_req_vld = 1'b1;
    hin_req_line = 46'(pick_addr(cfg) >> 6);
    @(posedge clk);
    hin_req_vld <= 1'b0;
    random_traffic(cfg, 30);
    idle(Lat + 2);
    tally.check(reset_clean, "outputs stay clear during reset");
  endtask

  function automatic void coverage_checks();
    for (int w = 0; w < 7; w++) begin
      for (int g = 0; g < 7; g++) begin
        tally.check(ok_count[w][g] > 0, $sformatf("no decode with ways code %0d gran %0d", w, g));
        tally.check(edge_ok_count[w][g] > 0, $sformatf(
                    "no chunk-edge decode, ways %0d gran %0d", w, g));
        if (ways_of(w) > 1)
          tally.check(pos_err_count[w][g] > 0, $sformatf(
                      "no wrong position, ways %0d gran %0d", w, g));
      end
    end
    tally.check(miss_count > 0, "no decoder miss");
    tally.check(perr_miss_count > 0, "no protocol-error request on a miss");
    tally.check(top_ok_count > 0, "no decode in the top 256 MB of the host space");
    tally.check(big_chunk_ok_count > 0, "no decode with a chunk number at or above 2^33");
  endfunction

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    rng = new(seed);
    cur_cfg = new();
    rst_n = 1'b0;
    rcfg_dcfg = cur_cfg.pack();
    hin_req_vld = 1'b0;
    hin_req_line = '0;
    hin_req_idx = '0;
    hin_req_op = '0;
    hin_req_slot = '0;
    hin_req_perr = 1'b0;
    repeat (4) @(posedge clk);
    #3;
    rst_n = 1'b1;

    spec_example();
    sweep();
    extremes();
    random_configs(200);
    reset_in_traffic();
    random_configs(20);
    idle(Lat + 2);

    tally.check(pending.size() == 0, "requests left in flight at the end");
    coverage_checks();
    tally.close();
    if (tally.failed != 0) $fatal(1, "pd_dec unit test failed, seed %0d", seed);
    $finish;
  end

endmodule
