module pd_qos_arb_fv #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit,
    input logic [REQS-1:0] credit_next,
    input logic [REQS-1:0] borrow_next
);

  localparam CLASSES = 4;
  localparam WAIT_W = $clog2(REQS + 2);
  localparam RUN_LIMIT = 15;
  localparam OPEN_LIMIT = (RUN_LIMIT + 1) * REQS;
  localparam OPEN_W = $clog2(OPEN_LIMIT + 1);
  localparam INDEX_W = $clog2(REQS);

  logic [REQS-1:0] gnt;

  pd_qos_arb #(
      .REQS(REQS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .elig       (elig),
      .behind     (behind),
      .credit     (credit),
      .credit_next(credit_next),
      .borrow_next(borrow_next),
      .gnt        (gnt)
  );

  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;
  always @* if (first_q) assume (!rst_n);

  // share classes in order: credit, renewed credit, borrowing, any other
  wire  [     REQS-1:0] guar_req = elig & behind;
  wire  [     REQS-1:0] open_req = elig & ~behind;
  wire  [     REQS-1:0] class_req [CLASSES];
  logic [          1:0] gnt_class;

  assign class_req[0] = open_req & credit;
  assign class_req[1] = open_req & credit_next;
  assign class_req[2] = open_req & borrow_next;
  assign class_req[3] = open_req;

  always @* begin
    gnt_class = 2'd3;
    for (int c = CLASSES - 2; c >= 0; c--) if (class_req[c] != '0) gnt_class = 2'(c);
  end

  wire guar_gnt = (gnt & behind) != '0;
  wire share_gnt = (gnt & ~behind) != '0;

  // last winners of the guarantee and share classes
  logic [INDEX_W-1:0] last_index_q;
  logic               last_valid_q;
  logic [INDEX_W-1:0] guar_index_q;
  logic               guar_valid_q;
  logic [INDEX_W-1:0] gnt_index;

  function automatic logic [REQS-1:0] first_after(logic [REQS-1:0] req, logic [INDEX_W-1:0] last);
    int index;
    first_after = '0;
    for (int k = REQS; k >= 1; k--) begin
      index = int'(last) + k;
      if (index >= REQS) index = index - REQS;
      if (req[index]) first_after = REQS'(1) << index;
    end
  endfunction

  always @* begin
    gnt_index = '0;
    for (int r = 0; r < REQS; r++) if (gnt[r]) gnt_index = INDEX_W'(r);
  end

  wire [REQS-1:0] share_turn = first_after(class_req[gnt_class], last_index_q);
  wire [REQS-1:0] guar_turn = first_after(guar_req, guar_index_q);

  // guarantee grants in a row, and waits of each requester
  logic [       4:0] run_q;
  logic [WAIT_W-1:0] guar_wait_q                 [REQS];
  logic [WAIT_W-1:0] wait_q      [CLASSES][REQS];
  logic [OPEN_W-1:0] cycles_q    [CLASSES][REQS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
      last_index_q <= '0;
      last_valid_q <= 1'b0;
      guar_index_q <= '0;
      guar_valid_q <= 1'b0;
      for (int r = 0; r < REQS; r++) begin
        guar_wait_q[r] <= '0;
        for (int c = 0; c < CLASSES; c++) begin
          wait_q[c][r]   <= '0;
          cycles_q[c][r] <= '0;
        end
      end
    end else begin
      if (share_gnt) run_q <= '0;
      else if (guar_gnt && run_q != 5'd31) run_q <= run_q + 1'b1;
      if (share_gnt) begin
        last_index_q <= gnt_index;
        last_valid_q <= 1'b1;
      end
      if (guar_gnt) begin
        guar_index_q <= gnt_index;
        guar_valid_q <= 1'b1;
      end
      for (int r = 0; r < REQS; r++) begin
        guar_wait_q[r] <= (guar_req[r] && !gnt[r]) ? guar_wait_q[r] + 1'b1 : '0;

        // a share grant of a higher class starts the waits of a class again
        for (int c = 0; c < CLASSES; c++) begin
          if (!class_req[c][r] || gnt[r] || (share_gnt && int'(gnt_class) < c)) begin
            wait_q[c][r]   <= '0;
            cycles_q[c][r] <= '0;
          end else begin
            if (share_gnt) wait_q[c][r] <= wait_q[c][r] + 1'b1;
            cycles_q[c][r] <= cycles_q[c][r] + 1'b1;
          end
        end
      end
    end
  end

  wire at_limit = run_q >= RUN_LIMIT && open_req != '0;
  wire [4:0] run_span = run_q > RUN_LIMIT ? 5'(RUN_LIMIT) : run_q;
  int distance[REQS];
  int guar_distance[REQS];

  always @* begin
    if (rst_n) begin
      // one grant, to an eligible requester, whenever one is eligible
      assert ((gnt & (gnt - 1'b1)) == '0);
      assert ((gnt & ~elig) == '0);
      assert ((elig != '0) == (gnt != '0));

      // no 16th guarantee grant in a row while a requester that is not behind is eligible
      assert (!(guar_gnt && at_limit));

      // class order, with the share classes in their order at the limit
      if (guar_req != '0 && !at_limit) assert (guar_gnt);
      if (at_limit) assert (share_gnt);
      if (share_gnt && class_req[0] != '0) assert ((gnt & credit) != '0);
      if (share_gnt && class_req[0] == '0 && class_req[1] != '0) assert ((gnt & credit_next) != '0);
      if (share_gnt && class_req[0] == '0 && class_req[1] == '0 && class_req[2] != '0)
        assert ((gnt & borrow_next) != '0);

      // within its class, the first after the last winner of the class
      if (guar_gnt && guar_valid_q) assert (gnt == guar_turn);
      if (share_gnt && last_valid_q) assert (gnt == share_turn);

      for (int r = 0; r < REQS; r++) begin
        // behind: REQS - 1 guarantee grants to others and one forced share grant
        assert (guar_wait_q[r] <= REQS);

        // in a share class and not behind: REQS - 1 share grants to others, each after
        // at most RUN_LIMIT guarantee grants, while no higher class is granted
        for (int c = 0; c < CLASSES; c++) begin
          assert (wait_q[c][r] < REQS);
          assert (cycles_q[c][r] < OPEN_LIMIT);
        end
      end

      // Invariants that make the wait bounds inductive. The arbiter's pointers are those
      // of the ports. Each counted grant moves the turn of its class closer to the waiting
      // requester, and a run shorter than a guarantee wait means one share grant in it.
      assert (last_index_q < REQS && guar_index_q < REQS);
      assert (dut.guar_run_q == 4'(run_span) && (guar_valid_q || run_q == '0));
      assert (dut.share_last_q == (last_valid_q ? REQS'(1) << last_index_q : '0));
      assert (dut.guar_last_q == (guar_valid_q ? REQS'(1) << guar_index_q : '0));
      for (int r = 0; r < REQS; r++) begin
        distance[r] = r - int'(last_index_q);
        if (distance[r] <= 0) distance[r] = distance[r] + REQS;
        guar_distance[r] = r - int'(guar_index_q);
        if (guar_distance[r] <= 0) guar_distance[r] = guar_distance[r] + REQS;
        if (guar_wait_q[r] != '0)
          assert (guar_valid_q && int'(guar_wait_q[r]) + guar_distance[r] <= REQS + (run_q < guar_wait_q[r]));
        for (int c = 0; c < CLASSES; c++) begin
          if (wait_q[c][r] != '0) assert (last_valid_q && int'(wait_q[c][r]) + distance[r] <= REQS);
          assert (int'(cycles_q[c][r]) <= (RUN_LIMIT + 1) * int'(wait_q[c][r]) + run_span);
        end
      end
    end
  end

  // reachability: forced grants and the longest waits, first and last requester
  always @* begin
    if (rst_n) begin
      cover (run_q == RUN_LIMIT && guar_req != '0 && gnt[0] && !behind[0]);
      cover (run_q == RUN_LIMIT && guar_req != '0 && gnt[REQS-1] && !behind[REQS-1]);
      cover (run_q == RUN_LIMIT - 1 && guar_gnt && open_req != '0);
      cover (run_q == RUN_LIMIT && guar_req != '0 && gnt_class == 2'd1 && gnt[0]);
      cover (run_q == RUN_LIMIT && guar_req != '0 && gnt_class == 2'd2 && gnt[0]);
      cover (guar_wait_q[0] == REQS && gnt[0]);
      cover (guar_wait_q[REQS-1] == REQS && gnt[REQS-1]);
      for (int c = 0; c < CLASSES; c++) begin
        cover (wait_q[c][0] == REQS - 1 && gnt[0]);
        cover (wait_q[c][REQS-1] == REQS - 1 && gnt[REQS-1]);
        cover (cycles_q[c][0] == OPEN_LIMIT - 1 && gnt[0]);
        cover (cycles_q[c][REQS-1] == OPEN_LIMIT - 1 && gnt[REQS-1]);
      end
    end
  end

endmodule
