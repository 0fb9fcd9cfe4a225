module pd_tel_sva (
    clk,
    rst_n,
    csr_tel_req,
    tel_csr_done,
    acc_q,
    qry_issue,
    qry_wait_q,
    walk_start,
    cm_busy
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic csr_tel_req;
  input logic tel_csr_done;
  input logic acc_q;
  input logic qry_issue;
  input logic qry_wait_q;
  input logic walk_start;
  input logic cm_busy;

  // one answer per access, and no access while one is open
  logic open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_q <= 1'b0;
    else if (csr_tel_req) open_q <= 1'b1;
    else if (tel_csr_done) open_q <= 1'b0;
  end

  a_req_closed :
  assert property (@(posedge clk) disable iff (!rst_n) csr_tel_req |-> !open_q);
  a_done_open :
  assert property (@(posedge clk) disable iff (!rst_n) tel_csr_done |-> open_q);
  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) tel_csr_done |=> !tel_csr_done);
  a_plain_answer :
  assert property (@(posedge clk) disable iff (!rst_n) acc_q && !qry_issue |=> tel_csr_done);
  a_query_waits :
  assert property (@(posedge clk) disable iff (!rst_n) qry_issue |=> qry_wait_q);

  // a CM_EST read ends seven cycles after its request, whatever the traffic
  a_query_bound :
  assert property (@(posedge clk) disable iff (!rst_n) qry_issue |-> ##6 tel_csr_done);

  // a walk never starts on top of another
  a_walk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !cm_busy);

  // A walk that starts at the end of cycle S is over by S + 4 past the
  // words of a row, plus one cycle for every query that read the copies since.
  logic [7:0] walk_age_q;
  logic [7:0] walk_queries_q;
  logic       qry_took_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_age_q     <= '0;
      walk_queries_q <= '0;
      qry_took_q     <= 1'b0;
    end else begin
      qry_took_q <= qry_issue;
      if (walk_start) begin
        walk_age_q     <= 8'd1;
        walk_queries_q <= '0;
      end else if (cm_busy) begin
        if (walk_age_q != 8'hFF) walk_age_q <= walk_age_q + 8'd1;
        if (qry_took_q && walk_queries_q != 8'hFF) walk_queries_q <= walk_queries_q + 8'd1;
      end
    end
  end

  a_walk_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      cm_busy |-> 9'(walk_age_q) < 9'(PD_TEL_WORDS + 4) + 9'(walk_queries_q) + 9'(qry_took_q));

endmodule

module pd_tel_cm_sva (
    clk,
    rst_n,
    walk_q,
    walk_start,
    walk_s1,
    ptr_q,
    qry_vld,
    qry_s1,
    qry_s4,
    qry_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic walk_q;
  input logic walk_start;
  input logic walk_s1;
  input logic [PD_TEL_ADDR_W:0] ptr_q;
  input logic qry_vld;
  input logic qry_s1;
  input logic qry_s4;
  input logic qry_done;

  // walk pointer and walk state
  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_q <= (PD_TEL_ADDR_W + 1)'(PD_TEL_WORDS));
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !walk_q);

  // a query takes the copies in the next cycle, ahead of the walk
  a_query_slot :
  assert property (@(posedge clk) disable iff (!rst_n) qry_vld |=> qry_s1 && !walk_s1);

  // one query at a time, answered once
  a_one_query :
  assert property (@(posedge clk) disable iff (!rst_n) qry_vld |-> !qry_s1);
  a_query_answer :
  assert property (@(posedge clk) disable iff (!rst_n) qry_s4 |=> qry_done);

endmodule

module pd_tel_row_sva (
    clk,
    rst_n,
    walk_s2,
    walk_s3,
    walk_s4,
    copy_addr_s2,
    copy_addr_s3,
    walk_addr_s4
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic walk_s2;
  input logic walk_s3;
  input logic walk_s4;
  input logic [PD_TEL_ADDR_W-1:0] copy_addr_s2;
  input logic [PD_TEL_ADDR_W-1:0] copy_addr_s3;
  input logic [PD_TEL_ADDR_W-1:0] walk_addr_s4;

  // the walk reads each word once, so it never needs its own writes forwarded
  a_walk_no_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_s2 |-> !(walk_s3 && copy_addr_s3 == copy_addr_s2) &&
          !(walk_s4 && walk_addr_s4 == copy_addr_s2));

endmodule

module pd_tel_hot_sva (
    clk,
    rst_n,
    hot_vld,
    hot_page
);

  localparam int HOT = 4;
  localparam int PAGE_W = 25;

  input logic clk;
  input logic rst_n;
  input logic [HOT-1:0] hot_vld;
  input logic [HOT*PAGE_W-1:0] hot_page;

  // a page is listed at most once
  for (genvar i = 0; i < HOT; i++) begin : g_i
    for (genvar j = i + 1; j < HOT; j++) begin : g_j
      a_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          hot_vld[i] && hot_vld[j] |-> hot_page[i*PAGE_W+:PAGE_W] != hot_page[j*PAGE_W+:PAGE_W]);
    end
  end

endmodule

module pd_tel_host_sva (
    clk,
    rst_n,
    stamp_we_s1,
    stamp_idx_s1,
    done_s1,
    done_idx_s1
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic stamp_we_s1;
  input logic [PD_TRK_W-1:0] stamp_idx_s1;
  input logic done_s1;
  input logic [PD_TRK_W-1:0] done_idx_s1;

  // a timestamp is never rewritten in the cycle it is read
  a_stamp_no_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      stamp_we_s1 && done_s1 |-> stamp_idx_s1 != done_idx_s1);

endmodule

bind pd_tel pd_tel_sva u_pd_tel_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .csr_tel_req (csr_tel_req),
    .tel_csr_done(tel_csr_done),
    .acc_q       (acc_q),
    .qry_issue   (qry_issue),
    .qry_wait_q  (qry_wait_q),
    .walk_start  (walk_start),
    .cm_busy     (cm_busy)
);

bind pd_tel_cm pd_tel_cm_sva u_pd_tel_cm_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .walk_q    (walk_q),
    .walk_start(walk_start),
    .walk_s1   (walk_s1),
    .ptr_q     (ptr_q),
    .qry_vld   (qry_vld),
    .qry_s1    (qry_s1),
    .qry_s4    (qry_s4),
    .qry_done  (qry_done)
);

bind pd_tel_row pd_tel_row_sva u_pd_tel_row_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .walk_s2     (walk_s2),
    .walk_s3     (walk_s3),
    .walk_s4     (walk_s4),
    .copy_addr_s2(copy_addr_s2),
    .copy_addr_s3(copy_addr_s3),
    .walk_addr_s4(walk_addr_s4)
);

bind pd_tel_hot pd_tel_hot_sva u_pd_tel_hot_sva (
    .clk     (clk),
    .rst_n   (rst_n),
    .hot_vld (hot_vld),
    .hot_page(hot_page)
);

bind pd_tel_host pd_tel_host_sva u_pd_tel_host_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .stamp_we_s1 (stamp_we_s1),
    .stamp_idx_s1(stamp_idx_s1),
    .done_s1     (done_s1),
    .done_idx_s1 (done_idx_s1)
);
