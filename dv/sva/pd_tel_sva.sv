module pd_tel_sva (
    input logic clk,
    input logic rst_n,
    input logic csr_tel_req,
    input logic tel_csr_done,
    input logic acc_q,
    input logic qry_issue,
    input logic qry_wait_q,
    input logic walk_start,
    input logic cm_busy
);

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

  // a walk never starts on top of another
  a_walk_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !cm_busy);

endmodule

module pd_tel_cm_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        upd_s1,
    input logic        init_q,
    input logic        walk_q,
    input logic        walk_start,
    input logic [10:0] ptr_q,
    input logic        qry_vld,
    input logic        qry_pend_q,
    input logic [ 1:0] kind_s1,
    input logic [ 1:0] kind_s4,
    input logic        qry_done
);

  // the clear after reset ends before any request can be counted
  a_no_request_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_q |-> !upd_s1);

  // walk pointer and walk state
  a_ptr_range :
  assert property (@(posedge clk) disable iff (!rst_n) ptr_q <= 11'd1024);
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !walk_q);

  // a request always takes its slot
  a_request_slot :
  assert property (@(posedge clk) disable iff (!rst_n) upd_s1 |-> kind_s1 == 2'd1);

  // one query at a time, answered once
  a_one_query :
  assert property (@(posedge clk) disable iff (!rst_n) qry_vld |-> !qry_pend_q);
  a_query_answer :
  assert property (@(posedge clk) disable iff (!rst_n) kind_s4 == 2'd2 |=> qry_done);

endmodule

module pd_tel_hot_sva (
    input logic            clk,
    input logic            rst_n,
    input logic [     3:0] hot_vld,
    input logic [4*25-1:0] hot_page
);

  // a page is listed at most once
  for (genvar i = 0; i < 4; i++) begin : g_i
    for (genvar j = i + 1; j < 4; j++) begin : g_j
      a_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          hot_vld[i] && hot_vld[j] |-> hot_page[i*25+:25] != hot_page[j*25+:25]);
    end
  end

endmodule

module pd_tel_host_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       stamp_we_s1,
    input logic [7:0] stamp_idx_s1,
    input logic       done_s1,
    input logic [7:0] done_idx_s1
);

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
    .upd_s1    (upd_s1),
    .init_q    (init_q),
    .walk_q    (walk_q),
    .walk_start(walk_start),
    .ptr_q     (ptr_q),
    .qry_vld   (qry_vld),
    .qry_pend_q(qry_pend_q),
    .kind_s1   (kind_s1),
    .kind_s4   (kind_s4),
    .qry_done  (qry_done)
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
