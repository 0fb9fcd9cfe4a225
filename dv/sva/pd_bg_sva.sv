module pd_bg_san_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        rcfg_san_vld,
    input logic        bg_san_busy,
    input logic        bg_san_done,
    input logic        san_want,
    input logic        san_go,
    input logic [21:0] san_sent,
    input logic [21:0] san_acked,
    input logic [ 1:0] ack_s1
);

  localparam int Lines = 1 << 21;

  // one sanitize at a time
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_san_vld |-> !bg_san_busy);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) bg_san_done |-> !bg_san_busy);

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) bg_san_done |=> !bg_san_done);

  a_done_after_busy :
  assert property (@(posedge clk) disable iff (!rst_n) bg_san_done |-> $past(bg_san_busy));

  // every write sent once and answered once
  a_go_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) san_go |-> san_want);

  a_want_busy :
  assert property (@(posedge clk) disable iff (!rst_n) san_want |-> bg_san_busy);

  a_sent_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(san_sent) <= Lines);

  a_acked_behind :
  assert property (@(posedge clk) disable iff (!rst_n) san_acked <= san_sent);

  a_ack_busy :
  assert property (@(posedge clk) disable iff (!rst_n) ack_s1 != 2'b00 |-> bg_san_busy);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bg_san_busy, bg_san_done, san_want}
  ));

endmodule

module pd_bg_scrub_sva #(
    parameter int SLOTS  = 8,
    parameter int SLOT_W = 3
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         scrub_en,
    input logic [                  1:0] walk_q,
    input logic                         scrub_rev_req,
    input logic [                 10:0] scrub_rev_addr,
    input logic                         scrub_rev_gnt,
    input logic                         scrub_want,
    input logic                         scrub_go,
    input logic                         scrub_chan,
    input logic [                 69:0] scrub_desc,
    input logic [          2*SLOTS-1:0] busy_q,
    input logic [$clog2(2*SLOTS+1)-1:0] scrub_in_flight,
    input logic [                  1:0] mem_r_vld,
    input logic [                 21:0] mem_r_rid,
    input logic [                  1:0] mem_b_vld,
    input logic [                 21:0] mem_b_rid,
    input logic [                  1:0] bg_wb_vld,
    input logic [                139:0] bg_wb_desc,
    input logic [                 19:0] bg_wb_hidx,
    input logic [                  1:0] haz_wb_take,
    input logic [                  1:0] mem_wb_rd_vld,
    input logic [         2*SLOT_W-1:0] mem_wb_rd_slot
);

  localparam int Desc = 70;
  localparam int FlightW = $clog2(2 * SLOTS + 1);

  function automatic logic scrub_id(logic [10:0] rid);
    return rid[10:8] == 3'd4 && rid[7];
  endfunction

  // slot counts
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(scrub_in_flight) <= 2 * SLOTS);

  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_in_flight == FlightW'($countones(
      busy_q
  )));

  a_go_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_go |-> scrub_want);

  a_want_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_want |-> scrub_en && walk_q == 2'd3);

  wire rev_wait = scrub_rev_req && !scrub_rev_gnt;

  a_rev_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rev_wait |=> !scrub_en || scrub_rev_req && $stable(
      scrub_rev_addr
  ));

  a_rev_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_rev_gnt |-> scrub_rev_req);

  generate
    for (genvar c = 0; c < 2; c++) begin : g_chan
      wire [10:0] r_rid = mem_r_rid[c*11+:11];
      wire [10:0] b_rid = mem_b_rid[c*11+:11];
      wire [10:0] wb_rid = bg_wb_desc[c*Desc+:11];
      wire [SLOTS-1:0] busy = busy_q[c*SLOTS+:SLOTS];
      wire take = scrub_go && scrub_chan == c;
      wire take_ok = !busy[scrub_desc[SLOT_W-1:0]] && scrub_id(scrub_desc[10:0]);
      wire r_scrub = mem_r_vld[c] && scrub_id(r_rid);
      wire wb_ok = busy[wb_rid[SLOT_W-1:0]] && scrub_id(wb_rid);
      wire b_scrub = mem_b_vld[c] && scrub_id(b_rid);

      // a read is sent only from a free slot, and every answer finds its slot held
      a_take_free :
      assert property (@(posedge clk) disable iff (!rst_n) take |-> take_ok);

      a_return_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          r_scrub |-> busy[r_rid[SLOT_W-1:0]] && (r_rid[6:0] >> SLOT_W) == 7'd0);

      a_b_held :
      assert property (@(posedge clk) disable iff (!rst_n) b_scrub |-> busy[b_rid[SLOT_W-1:0]]);

      // write-back only of a held slot, held until taken
      a_wb_held :
      assert property (@(posedge clk) disable iff (!rst_n) bg_wb_vld[c] |-> wb_ok);

      a_wb_stable :
      assert property (@(posedge clk) disable iff (!rst_n)
          bg_wb_vld[c] && !haz_wb_take[c] |=> bg_wb_vld[c] &&
          $stable(
          bg_wb_desc[c*Desc+:Desc]
      ) && $stable(
          bg_wb_hidx[c*10+:10]
      ));

      a_take_valid :
      assert property (@(posedge clk) disable iff (!rst_n) haz_wb_take[c] |-> bg_wb_vld[c]);

      a_wb_read_held :
      assert property (@(posedge clk) disable iff (!rst_n)
          mem_wb_rd_vld[c] |-> busy[mem_wb_rd_slot[c*SLOT_W+:SLOT_W]]);
    end
  endgenerate

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {scrub_want, scrub_rev_req, bg_wb_vld, busy_q}
  ));

endmodule

module pd_bg_sva #(
    parameter int BUF_DEPTH = 32
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           csr_bg_req,
    input logic                           bg_csr_done,
    input logic                           bg_csr_err,
    input logic                           log_reg_req,
    input logic                           log_reg_done,
    input logic [$clog2(BUF_DEPTH+1)-1:0] buf_count,
    input logic                           qos_bg_pop,
    input logic                           san_want,
    input logic                           san_go,
    input logic                           scrub_want,
    input logic                           scrub_go,
    input logic                           bg_rev_req,
    input logic                           map_rev_bg_gnt,
    input logic                           scrub_rev_gnt,
    input logic                           log_rev_gnt
);

  logic pending;
  logic log_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending     <= 1'b0;
      log_pending <= 1'b0;
    end else begin
      pending     <= (pending || csr_bg_req) && !bg_csr_done;
      log_pending <= (log_pending || log_reg_req) && !log_reg_done;
    end
  end

  // one register access at a time, each answered once
  a_req_idle :
  assert property (@(posedge clk) disable iff (!rst_n) csr_bg_req |-> !pending);

  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) bg_csr_done |-> pending);

  a_log_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) log_reg_done |-> log_pending);

  a_local_next :
  assert property (@(posedge clk) disable iff (!rst_n) csr_bg_req && !log_reg_req |=> bg_csr_done);

  a_log_answer :
  assert property (@(posedge clk) disable iff (!rst_n) log_reg_done |=> bg_csr_done);

  a_err_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) bg_csr_err |-> bg_csr_done);

  // background buffer budget, one send a cycle
  a_buf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(buf_count) <= BUF_DEPTH);

  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) qos_bg_pop |-> buf_count != '0);

  a_one_send :
  assert property (@(posedge clk) disable iff (!rst_n) !(san_go && scrub_go));

  a_send_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      san_go || scrub_go |-> 32'(buf_count) < BUF_DEPTH);

  a_no_idle_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (san_want || scrub_want) && 32'(buf_count) < BUF_DEPTH |-> san_go || scrub_go);

  // reverse port grants go to one requester
  a_rev_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(scrub_rev_gnt && log_rev_gnt));

  a_rev_gnt_req :
  assert property (@(posedge clk) disable iff (!rst_n) map_rev_bg_gnt |-> bg_rev_req);

endmodule

bind pd_bg_san pd_bg_san_sva u_pd_bg_san_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .rcfg_san_vld(rcfg_san_vld),
    .bg_san_busy (bg_san_busy),
    .bg_san_done (bg_san_done),
    .san_want    (san_want),
    .san_go      (san_go),
    .san_sent    (san_sent),
    .san_acked   (san_acked),
    .ack_s1      (ack_s1)
);

bind pd_bg_scrub pd_bg_scrub_sva #(
    .SLOTS (SLOTS),
    .SLOT_W(SLOT_W)
) u_pd_bg_scrub_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .scrub_en       (scrub_en),
    .walk_q         (walk_q),
    .scrub_rev_req  (scrub_rev_req),
    .scrub_rev_addr (scrub_rev_addr),
    .scrub_rev_gnt  (scrub_rev_gnt),
    .scrub_want     (scrub_want),
    .scrub_go       (scrub_go),
    .scrub_chan     (scrub_chan),
    .scrub_desc     (scrub_desc),
    .busy_q         (busy_q),
    .scrub_in_flight(scrub_in_flight),
    .mem_r_vld      (mem_r_vld),
    .mem_r_rid      (mem_r_rid),
    .mem_b_vld      (mem_b_vld),
    .mem_b_rid      (mem_b_rid),
    .bg_wb_vld      (bg_wb_vld),
    .bg_wb_desc     (bg_wb_desc),
    .bg_wb_hidx     (bg_wb_hidx),
    .haz_wb_take    (haz_wb_take),
    .mem_wb_rd_vld  (mem_wb_rd_vld),
    .mem_wb_rd_slot (mem_wb_rd_slot)
);

bind pd_bg pd_bg_sva #(
    .BUF_DEPTH(BUF_DEPTH)
) u_pd_bg_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .csr_bg_req    (csr_bg_req),
    .bg_csr_done   (bg_csr_done),
    .bg_csr_err    (bg_csr_err),
    .log_reg_req   (log_reg_req),
    .log_reg_done  (log_reg_done),
    .buf_count     (buf_count),
    .qos_bg_pop    (qos_bg_pop),
    .san_want      (san_want),
    .san_go        (san_go),
    .scrub_want    (scrub_want),
    .scrub_go      (scrub_go),
    .bg_rev_req    (bg_rev_req),
    .map_rev_bg_gnt(map_rev_bg_gnt),
    .scrub_rev_gnt (scrub_rev_gnt),
    .log_rev_gnt   (log_rev_gnt)
);
