module pd_qos_arb_fv_sva #(
    parameter REQS = 5
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REQS-1:0] elig,
    input logic [REQS-1:0] behind,
    input logic [REQS-1:0] credit,
    input logic [REQS-1:0] credit_next,
    input logic [REQS-1:0] borrow_next,
    input logic [REQS-1:0] gnt,
    input logic [     3:0] guar_run,
    input logic [REQS-1:0] guar_last,
    input logic [REQS-1:0] share_last
);

  localparam CLASSES = 4;
  localparam WAIT_W = $clog2(REQS + 2);
  localparam RUN_LIMIT = 15;
  localparam OPEN_LIMIT = (RUN_LIMIT + 1) * REQS;
  localparam OPEN_W = $clog2(OPEN_LIMIT + 1);
  localparam INDEX_W = $clog2(REQS);

  // share classes in order: credit, renewed credit, borrowing, any other
  wire  [     REQS-1:0] guar_req = elig & behind;
  wire  [     REQS-1:0] open_req = elig & ~behind;
  wire  [     REQS-1:0] class_req [CLASSES];
  logic [          1:0] gnt_class;

  assign class_req[0] = open_req & credit;
  assign class_req[1] = open_req & credit_next;
  assign class_req[2] = open_req & borrow_next;
  assign class_req[3] = open_req;

  always_comb begin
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

  always_comb begin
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

  always_ff @(posedge clk or negedge rst_n) begin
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

  // one grant, to an eligible requester, whenever one is eligible
  a_fv_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(gnt) && (gnt & ~elig) == '0)
  else $error("pd_qos_arb: grant %b for eligible %b", gnt, elig);

  a_fv_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (elig != '0) == (gnt != '0))
  else $error("pd_qos_arb: idle with eligible %b", elig);

  // at most RUN_LIMIT guarantee grants in a row while a requester not behind is eligible
  a_fv_guar_run :
  assert property (@(posedge clk) disable iff (!rst_n) !(guar_gnt && at_limit))
  else $error("pd_qos_arb: guarantee grant %0d in a row, %b not behind", run_q + 1, open_req);

  // class order, with the share classes in their order at the limit
  a_fv_guar_first :
  assert property (@(posedge clk) disable iff (!rst_n) guar_req != '0 && !at_limit |-> guar_gnt)
  else $error("pd_qos_arb: grant %b passed requesters %b behind", gnt, guar_req);

  a_fv_limit_share :
  assert property (@(posedge clk) disable iff (!rst_n) at_limit |-> share_gnt)
  else $error("pd_qos_arb: grant %b at the limit, %b not behind", gnt, open_req);

  a_fv_credit_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && class_req[0] != '0 |-> (gnt & credit) != '0)
  else $error("pd_qos_arb: share grant %b passed credit holders %b", gnt, class_req[0]);

  a_fv_next_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && class_req[0] == '0 && class_req[1] != '0 |-> (gnt & credit_next) != '0)
  else $error("pd_qos_arb: share grant %b passed renewed credit %b", gnt, class_req[1]);

  a_fv_ahead_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      share_gnt && class_req[0] == '0 && class_req[1] == '0 && class_req[2] != '0 |->
      (gnt & borrow_next) != '0)
  else $error("pd_qos_arb: share grant %b passed borrowers %b", gnt, class_req[2]);

  // within its class, the first after the last winner of the class
  a_fv_guar_turn :
  assert property (@(posedge clk) disable iff (!rst_n) guar_gnt && guar_valid_q |-> gnt == guar_turn)
  else $error("pd_qos_arb: guarantee grant %b, %b in turn", gnt, guar_turn);

  a_fv_share_turn :
  assert property (@(posedge clk) disable iff (!rst_n) share_gnt && last_valid_q |-> gnt == share_turn)
  else $error("pd_qos_arb: share grant %b of class %0d, %b in turn", gnt, gnt_class, share_turn);

  // pointers and run count of the arbiter, as seen at the ports
  a_fv_inv_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_index_q < REQS && guar_index_q < REQS &&
      guar_run == 4'(run_span) && (guar_valid_q || run_q == '0) &&
      share_last == (last_valid_q ? REQS'(1) << last_index_q : '0) &&
      guar_last == (guar_valid_q ? REQS'(1) << guar_index_q : '0))
  else
    $error(
        "pd_qos_arb: run %0d, pointers %b %b, %0d and %0d seen at the ports",
        guar_run,
        guar_last,
        share_last,
        run_q,
        last_index_q
    );

  for (genvar r = 0; r < REQS; r++) begin : g_req
    int distance;
    int guar_distance;

    always_comb begin
      distance = r - int'(last_index_q);
      if (distance <= 0) distance = distance + REQS;
      guar_distance = r - int'(guar_index_q);
      if (guar_distance <= 0) guar_distance = guar_distance + REQS;
    end

    a_fv_guar_wait :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(guar_wait_q[r]) <= REQS)
    else $error("pd_qos_arb: requester %0d behind its guarantee waited %0d cycles", r, REQS + 1);

    // a guarantee wait is within the turn, with one grant more after a share grant
    a_fv_inv_guar_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
        guar_wait_q[r] != '0 |->
        guar_valid_q && 32'(guar_wait_q[r]) + guar_distance <= REQS + 32'(run_q < 5'(guar_wait_q[r])))
    else $error("pd_qos_arb: requester %0d behind waited %0d cycles out of turn", r, guar_wait_q[r]);

    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      a_fv_wait :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(wait_q[c][r]) < REQS)
      else $error("pd_qos_arb: requester %0d of class %0d waited %0d share grants", r, c, REQS);

      a_fv_cycles :
      assert property (@(posedge clk) disable iff (!rst_n) 32'(cycles_q[c][r]) < OPEN_LIMIT)
      else $error("pd_qos_arb: requester %0d of class %0d waited %0d cycles", r, c, OPEN_LIMIT);

      // each counted share grant moves the turn closer, each after a run of at most RUN_LIMIT
      a_fv_inv_wait :
      assert property (@(posedge clk) disable iff (!rst_n)
          wait_q[c][r] != '0 |-> last_valid_q && 32'(wait_q[c][r]) + distance <= REQS)
      else $error("pd_qos_arb: requester %0d of class %0d waited out of turn", r, c);

      a_fv_inv_cycles :
      assert property (@(posedge clk) disable iff (!rst_n)
          32'(cycles_q[c][r]) <= (RUN_LIMIT + 1) * 32'(wait_q[c][r]) + 32'(run_span))
      else
        $error(
            "pd_qos_arb: requester %0d of class %0d waited %0d cycles for %0d share grants",
            r,
            c,
            cycles_q[c][r],
            wait_q[c][r]
        );
    end
  end

endmodule

bind pd_qos_arb pd_qos_arb_fv_sva #(
    .REQS(REQS)
) u_pd_qos_arb_fv_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .elig       (elig),
    .behind     (behind),
    .credit     (credit),
    .credit_next(credit_next),
    .borrow_next(borrow_next),
    .gnt        (gnt),
    .guar_run   (guar_run_q),
    .guar_last  (guar_last_q),
    .share_last (share_last_q)
);
