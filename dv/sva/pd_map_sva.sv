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
    input logic         rcfg_rev_we,
    input logic [ 10:0] rcfg_rev_addr,
    input logic [ 52:0] rcfg_rev_wdata,
    input logic [ 52:0] map_rev_rdata,
    input logic [ 52:0] map_rev_copy_rdata,
    input logic [  1:0] sf_rev_req,
    input logic [ 21:0] sf_rev_addr,
    input logic [  1:0] map_rev_gnt,
    input logic         bg_rev_req,
    input logic [ 10:0] bg_rev_addr,
    input logic         map_rev_bg_gnt
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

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

  // reverse table, first copy: pd_rcfg first, then one grant a cycle to filter
  // pipe 0 or pd_bg, and pd_bg first in a cycle after it asked and lost
  logic bg_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bg_lost <= 1'b0;
    else bg_lost <= bg_rev_req && !map_rev_bg_gnt;
  end

  a_rev_gnt_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rev_gnt[0] |-> sf_rev_req[0] && !rcfg_rev_en);

  a_rev_bg_gnt_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rev_bg_gnt |-> bg_rev_req && !rcfg_rev_en);

  a_rev_one_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) !(map_rev_gnt[0] && map_rev_bg_gnt));

  a_rev_port_used :
  assert property (@(posedge clk) disable iff (!rst_n)
      (sf_rev_req[0] || bg_rev_req) && !rcfg_rev_en |-> map_rev_gnt[0] || map_rev_bg_gnt);

  a_rev_bg_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      bg_rev_req && !rcfg_rev_en && bg_lost |-> map_rev_bg_gnt);

  a_rev_sf_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
      sf_rev_req[0] && !rcfg_rev_en && !bg_lost |-> map_rev_gnt[0]);

  // the second copy serves pipe 1 alone and yields only to pd_rcfg writes
  a_rev_copy_gnt :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rev_gnt[1] == (sf_rev_req[1] && !(rcfg_rev_en && rcfg_rev_we)));

  // Shadow of the pd_rcfg writes. Every read of either copy at a written
  // address returns the last data written, so a write missed by the second
  // copy fails at its next read there. The state field is not compared,
  // because the top-level testbench marks clean blocks free behind the port.
  localparam logic [PD_REV_W-1:0] Compared = ~(PD_REV_W'(7) << PD_REV_STATE_LSB);

  logic [PD_REV_W-1:0] shadow_q[PD_BLOCKS];
  logic [PD_BLOCKS-1:0] known_q;
  int read_row[2];
  int write_row;
  logic [1:0] read_en;
  logic [1:0] expect_vld_q[Lat];
  logic [PD_REV_W-1:0] expect_q[Lat][2];

  always_comb begin
    read_en[0] = rcfg_rev_en ? !rcfg_rev_we : map_rev_gnt[0] || map_rev_bg_gnt;
    read_row[0] = int'(rcfg_rev_en ? rcfg_rev_addr : map_rev_bg_gnt ? bg_rev_addr :
                          sf_rev_addr[10:0]) % PD_BLOCKS;
    read_en[1] = map_rev_gnt[1];
    read_row[1] = int'(sf_rev_addr[21:11]) % PD_BLOCKS;
    write_row = int'(rcfg_rev_addr) % PD_BLOCKS;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      known_q <= '0;
      for (int i = 0; i < Lat; i++) expect_vld_q[i] <= '0;
    end else begin
      if (rcfg_rev_en && rcfg_rev_we) known_q[write_row] <= 1'b1;
      for (int c = 0; c < 2; c++) expect_vld_q[0][c] <= read_en[c] && known_q[read_row[c]];
      for (int i = 1; i < Lat; i++) expect_vld_q[i] <= expect_vld_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (rcfg_rev_en && rcfg_rev_we) shadow_q[write_row] <= rcfg_rev_wdata;
    for (int c = 0; c < 2; c++) expect_q[0][c] <= shadow_q[read_row[c]];
    for (int i = 1; i < Lat; i++) expect_q[i] <= expect_q[i-1];
  end

  a_rev_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_vld_q[Lat-1][0] |-> (map_rev_rdata & Compared) == (expect_q[Lat-1][0] & Compared));

  a_rev_copy_rdata :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_vld_q[Lat-1][1] |-> (map_rev_copy_rdata & Compared) == (expect_q[Lat-1][1] & Compared));

  // several forward maps at once are written, never read
  a_fwd_multi_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$onehot0(rcfg_fwd_en) |-> rcfg_fwd_we);

endmodule

bind pd_map pd_map_sva u_pd_map_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .dec_vld           (dec_vld),
    .dec_perr          (dec_perr),
    .dec_op            (dec_op),
    .dec_idx           (dec_idx),
    .map_req_vld       (map_req_vld),
    .map_req_desc      (map_req_desc),
    .map_err_vld       (map_err_vld),
    .map_err_idx       (map_err_idx),
    .map_slot_free_vld (map_slot_free_vld),
    .map_busy          (map_busy),
    .rcfg_fwd_en       (rcfg_fwd_en),
    .rcfg_fwd_we       (rcfg_fwd_we),
    .rcfg_rev_en       (rcfg_rev_en),
    .rcfg_rev_we       (rcfg_rev_we),
    .rcfg_rev_addr     (rcfg_rev_addr),
    .rcfg_rev_wdata    (rcfg_rev_wdata),
    .map_rev_rdata     (map_rev_rdata),
    .map_rev_copy_rdata(map_rev_copy_rdata),
    .sf_rev_req        (sf_rev_req),
    .sf_rev_addr       (sf_rev_addr),
    .map_rev_gnt       (map_rev_gnt),
    .bg_rev_req        (bg_rev_req),
    .bg_rev_addr       (bg_rev_addr),
    .map_rev_bg_gnt    (map_rev_bg_gnt)
);
