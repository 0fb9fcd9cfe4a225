// rotating pick of the invalidation tracker's release, as pd_sf_trk wires it: the pointer register
// takes grant_above after every grant, here set by the bench between picks
module tb_pd_sf_trk_pick;

  localparam int N = 64;
  localparam int ID_W = 6;
  localparam int PICKS = 200000;
  localparam int WAIT_MAX = N;

  logic [N-1:0] req;
  logic [N-1:0] above_q;
  logic [N-1:0] grant;
  logic [ID_W-1:0] grant_id;
  logic grant_vld;
  logic [N-1:0] grant_above;

  pd_sf_trk_pick #(
      .N   (N),
      .ID_W(ID_W)
  ) dut (
      .req        (req),
      .above      (above_q),
      .grant      (grant),
      .grant_id   (grant_id),
      .grant_vld  (grant_vld),
      .grant_above(grant_above)
  );

  int passed = 0;
  int failed = 0;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("ERROR %s", what);
    end
  endtask

  // model: the lowest request after the last grant, else the lowest request
  int last = -1;
  int waited[N];

  function automatic int model_pick(logic [N-1:0] r);
    for (int k = last + 1; k < N; k++) if (r[k]) return k;
    for (int k = 0; k < N; k++) if (r[k]) return k;
    return -1;
  endfunction

  initial begin
    int seed;
    int hold;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    above_q = '0;
    req = '0;
    foreach (waited[k]) waited[k] = 0;
    hold = N - 1;

    for (int i = 0; i < PICKS; i++) begin
      int expect_k;
      logic [N-1:0] r;

      // dense phases keep low entries requesting in every pick, as finishing entries would
      r = (i % 4000 < 2000) ? {$urandom, $urandom} | {$urandom, $urandom} : {$urandom, $urandom} & {$urandom, $urandom};
      if (i % 4000 < 2000) r[hold] = 1'b1;
      if (i % 8 == 0) r = '0;
      req = r;
      #1;

      expect_k = model_pick(r);
      check(grant_vld == (expect_k >= 0), $sformatf("pick %0d: grant_vld %0b for req %h", i, grant_vld, r));
      if (expect_k >= 0) begin
        logic [N-1:0] onehot;
        logic [N-1:0] higher;
        onehot = '0;
        higher = '0;
        onehot[expect_k] = 1'b1;
        for (int k = expect_k + 1; k < N; k++) higher[k] = 1'b1;
        check(grant == onehot, $sformatf("pick %0d: grant %h, expected entry %0d (req %h, last %0d)", i, grant,
                                         expect_k, r, last));
        check(grant_id == ID_W'(expect_k), $sformatf("pick %0d: grant_id %0d, expected %0d", i, grant_id,
                                                     expect_k));
        check(grant_above == higher, $sformatf("pick %0d: grant_above %h, expected %h", i, grant_above, higher));
      end

      // a request held every pick is granted within N picks
      for (int k = 0; k < N; k++) begin
        if (r[k] && k != expect_k) waited[k]++;
        else waited[k] = 0;
        check(waited[k] < WAIT_MAX, $sformatf("pick %0d: entry %0d passed over %0d times", i, k, waited[k]));
      end

      if (grant_vld) begin
        above_q = grant_above;
        last = expect_k;
      end
      #1;
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_sf_trk_pick: %0d failures", failed);
    $finish;
  end

endmodule
