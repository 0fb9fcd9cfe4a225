module pd_map_sva (
    input logic         clk,
    input logic         rst_n,
    input logic [  3:0] dec_vld,
    input logic [  3:0] dec_perr,
    input logic [  7:0] dec_op,
    input logic [ 31:0] dec_idx,
    input logic [  3:0] map_req_vld,
    input logic [279:0] map_req_desc,
    input logic [  3:0] map_err_vld,
    input logic [ 31:0] map_err_idx,
    input logic [  3:0] map_slot_free_vld,
    input logic [  3:0] map_busy,
    input logic [  3:0] rcfg_fwd_en,
    input logic         rcfg_fwd_we,
    input logic         rcfg_rev_en,
    input logic         sf_rev_req,
    input logic         map_rev_gnt,
    input logic         bg_rev_req,
    input logic         map_rev_bg_gnt
);

  localparam int Lat = 2;
  localparam int Ldw = 70;

  for (genvar h = 0; h < 4; h++) begin : g_host

    // every request leaves exactly once, two cycles later
    a_out :
    assert property (@(posedge clk) disable iff (!rst_n)
      dec_vld[h] |-> ##Lat (map_req_vld[h] ^ map_err_vld[h]));

    a_no_spurious :
    assert property (@(posedge clk) disable iff (!rst_n)
      (map_req_vld[h] || map_err_vld[h]) |-> $past(
        dec_vld[h], Lat
    ));

    a_one_way :
    assert property (@(posedge clk) disable iff (!rst_n) !(map_req_vld[h] && map_err_vld[h]));

    // index and source carried through
    a_req_rid :
    assert property (@(posedge clk) disable iff (!rst_n)
      map_req_vld[h] |-> map_req_desc[h*Ldw+:11] == {3'(h), $past(
        dec_idx[h*8+:8], Lat
    )});

    a_err_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
      map_err_vld[h] |-> map_err_idx[h*8+:8] == $past(
        dec_idx[h*8+:8], Lat
    ));

    // a protocol error frees no slot, reads never hold one
    a_slot_free :
    assert property (@(posedge clk) disable iff (!rst_n)
      map_slot_free_vld[h] |-> map_err_vld[h] && !$past(
        dec_perr[h], Lat
    ) && ($past(
        dec_op[h*2+:2], Lat
    ) != 2'd0));

    // the table port is shared with lookups only while the host is empty
    a_fwd_port_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcfg_fwd_en[h] |-> !dec_vld[h] && !map_busy[h]);

    a_busy :
    assert property (@(posedge clk) disable iff (!rst_n) dec_vld[h] |=> map_busy[h] ##1 map_busy[h]);
  end

  // reverse table: pd_rcfg first, then one grant a cycle to the filter or
  // pd_bg, and pd_bg first in a cycle after it asked and lost
  logic bg_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bg_lost <= 1'b0;
    else bg_lost <= bg_rev_req && !map_rev_bg_gnt;
  end

  a_rev_gnt_free :
  assert property (@(posedge clk) disable iff (!rst_n) map_rev_gnt |-> sf_rev_req && !rcfg_rev_en);

  a_rev_bg_gnt_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rev_bg_gnt |-> bg_rev_req && !rcfg_rev_en);

  a_rev_one_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_rev_gnt && map_rev_bg_gnt));

  a_rev_port_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_rev_req || bg_rev_req) && !rcfg_rev_en |-> map_rev_gnt || map_rev_bg_gnt);

  a_rev_bg_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      bg_rev_req && !rcfg_rev_en && bg_lost |-> map_rev_bg_gnt);

  a_rev_sf_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_rev_req && !rcfg_rev_en && !bg_lost |-> map_rev_gnt);

  // several forward maps at once are written, never read
  a_fwd_multi_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot0(rcfg_fwd_en) |-> rcfg_fwd_we);

endmodule

bind pd_map pd_map_sva u_pd_map_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .dec_vld          (dec_vld),
    .dec_perr         (dec_perr),
    .dec_op           (dec_op),
    .dec_idx          (dec_idx),
    .map_req_vld      (map_req_vld),
    .map_req_desc     (map_req_desc),
    .map_err_vld      (map_err_vld),
    .map_err_idx      (map_err_idx),
    .map_slot_free_vld(map_slot_free_vld),
    .map_busy         (map_busy),
    .rcfg_fwd_en      (rcfg_fwd_en),
    .rcfg_fwd_we      (rcfg_fwd_we),
    .rcfg_rev_en      (rcfg_rev_en),
    .sf_rev_req       (sf_rev_req),
    .map_rev_gnt      (map_rev_gnt),
    .bg_rev_req       (bg_rev_req),
    .map_rev_bg_gnt   (map_rev_bg_gnt)
);
