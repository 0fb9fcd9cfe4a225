module tb_pd_ram;

  localparam int BENCHES = 11;
  localparam int WATCHDOG = 40000;

  logic clk = 1'b0;
  int seed;
  logic [BENCHES-1:0] done;
  int checks[BENCHES];
  int errors[BENCHES];

  always #5 clk = ~clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
  end

  // one-port sizes: reverse table, forward map, flops, a ragged depth
  pd_ram_bench #(
      .TWO_PORT(1'b0),
      .DEPTH(2048),
      .WIDTH(53),
      .SALT(1)
  ) u_1p_rev (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b0),
      .DEPTH(2048),
      .WIDTH(14),
      .SALT(2)
  ) u_1p_fwd (
      .clk   (clk),
      .seed  (seed),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b0),
      .DEPTH(64),
      .WIDTH(16),
      .SALT(3)
  ) u_1p_small (
      .clk   (clk),
      .seed  (seed),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b0),
      .DEPTH(300),
      .WIDTH(40),
      .SALT(4)
  ) u_1p_ragged (
      .clk   (clk),
      .seed  (seed),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  // read-write sizes: return buffer, hazard tags, park buffer, write-data
  // bank, request buffer, flops, a ragged depth
  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(256),
      .WIDTH(513),
      .SALT(5)
  ) u_2p_rbuf (
      .clk   (clk),
      .seed  (seed),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(256),
      .WIDTH(23),
      .SALT(6)
  ) u_2p_haz (
      .clk   (clk),
      .seed  (seed),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(64),
      .WIDTH(68),
      .SALT(7)
  ) u_2p_park (
      .clk   (clk),
      .seed  (seed),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(128),
      .WIDTH(576),
      .SALT(8)
  ) u_2p_wds (
      .clk   (clk),
      .seed  (seed),
      .done  (done[7]),
      .checks(checks[7]),
      .errors(errors[7])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(128),
      .WIDTH(68),
      .SALT(9)
  ) u_2p_qbuf (
      .clk   (clk),
      .seed  (seed),
      .done  (done[8]),
      .checks(checks[8]),
      .errors(errors[8])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(32),
      .WIDTH(8),
      .SALT(10)
  ) u_2p_small (
      .clk   (clk),
      .seed  (seed),
      .done  (done[9]),
      .checks(checks[9]),
      .errors(errors[9])
  );

  pd_ram_bench #(
      .TWO_PORT(1'b1),
      .DEPTH(100),
      .WIDTH(50),
      .SALT(11)
  ) u_2p_ragged (
      .clk   (clk),
      .seed  (seed),
      .done  (done[10]),
      .checks(checks[10]),
      .errors(errors[10])
  );

  int passed;
  int failed;

`ifdef PD_ASAP7_MACROS
  // tile census of the macro build, counted by hand from the tiling rule
  task automatic expect_tiles(input string name, input int unsigned expected);
    int unsigned found;
    found = pd_macro_census::count(name);
    if (found == expected) begin
      passed++;
    end else begin
      failed++;
      $display("%s: %0d tiles, expected %0d", name, found, expected);
    end
  endtask

  task automatic check_census();
    expect_tiles("fakeram7_2048x39", 3);
    expect_tiles("fakeram7_128x64", 3);
    expect_tiles("fakeregfile_128x64", 32);
    expect_tiles("fakeregfile_64x64", 2);
    expect_tiles("fakeregfile_32x46", 0);
    foreach (pd_macro_census::tiles[name]) begin
      if (name != "fakeram7_2048x39" && name != "fakeram7_128x64" &&
          name != "fakeregfile_128x64" && name != "fakeregfile_64x64") begin
        expect_tiles(name, 0);
      end
    end
  endtask
`endif

  initial begin
    int cycles;
    passed = 0;
    failed = 0;
    cycles = 0;
    while (done != '1) begin
      @(posedge clk);
      cycles++;
      if (cycles > WATCHDOG) begin
        $fatal(1, "watchdog: benches not done after %0d cycles (done %b)", cycles, done);
      end
    end

    for (int i = 0; i < BENCHES; i++) begin
      if (checks[i] == 0) begin
        failed++;
        $display("bench %0d made no check", i);
      end
      passed += checks[i] - errors[i];
      failed += errors[i];
    end

`ifdef PD_ASAP7_MACROS
    check_census();
`endif

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "pd_ram: %0d failures", failed);
    end
    $finish;
  end

endmodule
