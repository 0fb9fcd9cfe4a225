module pd_sf_snp (
    clk,
    rst_n,
    trk_need,
    trk_queued,
    trk_clear,
    snp_xlt_start,
    snp_xlt_start_id,
    snp_xlt_start_host,
    snp_xlt_done,
    snp_xlt_done_id,
    snp_xlt_done_host,
    snp_xlt_done_hit,
    snp_send,
    snp_send_id,
    snp_rd_id,
    trk_rd_line,
    trk_rd_lane,
    csr_chan_gran,
    sf_rev_req,
    sf_rev_addr,
    map_rev_gnt,
    map_rev_rdata,
    sf_xlt_vld,
    sf_xlt_host,
    sf_xlt_dpa_line,
    dec_xlt_vld,
    dec_xlt_hit,
    dec_xlt_line,
    hin_snp_cdt_ok,
    hin_port_rst,
    host_ready,
    sf_snp_vld,
    sf_snp_id,
    sf_snp_line,
    sf_snp_take
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam E = PD_TRK_ENTRIES;
  localparam H = PD_HOSTS;
  localparam ID_W = PD_TRK_ID_W;
  localparam PAIRS = H * E;
  localparam CHAN_GRAN_W = PD_CHAN_GRAN_W;
  localparam POOL_LO_W = PD_PLINE_W - PD_BLK_W;
  localparam P = PD_SF_XLT_PIPES;
  localparam [31:0] LAST_ENTRY = E - 1;
  localparam [ID_W-1:0] LAST_ID = LAST_ENTRY[ID_W-1:0];

  input wire clk;
  input wire rst_n;

  input wire [PAIRS-1:0] trk_need;
  input wire [PAIRS-1:0] trk_queued;
  input wire [PAIRS-1:0] trk_clear;
  output wire [P-1:0] snp_xlt_start;
  output wire [P*ID_W-1:0] snp_xlt_start_id;
  output wire [P*PD_HOST_W-1:0] snp_xlt_start_host;
  output wire [P-1:0] snp_xlt_done;
  output wire [P*ID_W-1:0] snp_xlt_done_id;
  output wire [P*PD_HOST_W-1:0] snp_xlt_done_host;
  output wire [P-1:0] snp_xlt_done_hit;
  output wire [H-1:0] snp_send;
  output wire [H*ID_W-1:0] snp_send_id;
  output wire [P*ID_W-1:0] snp_rd_id;
  input wire [P*PD_CLINE_W-1:0] trk_rd_line;
  input wire [P-1:0] trk_rd_lane;

  input wire [CHAN_GRAN_W-1:0] csr_chan_gran;
  output wire [P-1:0] sf_rev_req;
  output wire [P*PD_BLK_W-1:0] sf_rev_addr;
  input wire [P-1:0] map_rev_gnt;
  input wire [P*PD_REV_W-1:0] map_rev_rdata;
  output wire [P-1:0] sf_xlt_vld;
  output wire [P*PD_HOST_W-1:0] sf_xlt_host;
  output wire [P*PD_PLINE_W-1:0] sf_xlt_dpa_line;
  /* verilator lint_off UNUSEDSIGNAL */
  // the answer always comes with the request made three cycles earlier
  input wire [P-1:0] dec_xlt_vld;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [P-1:0] dec_xlt_hit;
  input wire [P*PD_HLINE_W-1:0] dec_xlt_line;

  input wire [H-1:0] hin_snp_cdt_ok;
  input wire [H-1:0] hin_port_rst;
  input wire [H-1:0] host_ready;
  output wire [H-1:0] sf_snp_vld;
  output wire [H*ID_W-1:0] sf_snp_id;
  output wire [H*PD_HLINE_W-1:0] sf_snp_line;
  output wire [H-1:0] sf_snp_take;

  genvar g;
  genvar p;

  // channel bit inserted above the interleave granule
  function automatic [PD_PLINE_W-1:0] pool_line;
    input [PD_CLINE_W-1:0] cline;
    input chan;
    input [CHAN_GRAN_W-1:0] gran;
    begin
      case (gran)
        3'd1: pool_line = {cline[PD_CLINE_W-1:3], chan, cline[2:0]};
        3'd2: pool_line = {cline[PD_CLINE_W-1:4], chan, cline[3:0]};
        3'd3: pool_line = {cline[PD_CLINE_W-1:5], chan, cline[4:0]};
        3'd4: pool_line = {cline[PD_CLINE_W-1:6], chan, cline[5:0]};
        default: pool_line = {cline[PD_CLINE_W-1:2], chan, cline[1:0]};
      endcase
    end
  endfunction

  // translation picks
  // Pipe 0 rotates up from the lowest entry and takes the lowest host of its
  // entry, pipe 1 rotates down from the highest and takes the highest host, so
  // the two meet only on an entry with one host left. The in-progress flag is
  // set at the end of the pick cycle, so the entry cannot be released while
  // its pair is on the way to x2.
  reg  [          E-1:0] need_entry;
  reg  [          H-1:0] need_host;
  reg  [  PD_HOST_W-1:0] pick_host;
  reg  [  PD_HOST_W-1:0] top_host;
  reg  [          E-1:0] xlt_above_q;
  reg  [          E-1:0] top_above_q;
  wire [          E-1:0] xlt_grant;
  wire [       ID_W-1:0] xlt_id;
  wire                   xlt_vld;
  wire [          E-1:0] xlt_grant_above;
  wire [          E-1:0] need_top;
  wire [          E-1:0] top_grant_rev;
  wire [          E-1:0] top_grant;
  wire [       ID_W-1:0] top_id_rev;
  wire                   top_vld;
  wire [          E-1:0] top_grant_above;
  wire [          P-1:0] xlt_open;
  wire [          P-1:0] xlt_take;
  wire [     P*ID_W-1:0] xlt_pick_id;
  wire [P*PD_HOST_W-1:0] xlt_pick_host;

  always @(*) begin : need_entries
    integer e;
    integer h;
    for (e = 0; e < E; e = e + 1) begin
      need_entry[e] = 1'b0;
      for (h = 0; h < H; h = h + 1) begin
        need_entry[e] = need_entry[e] || trk_need[h*E+e];
      end
    end
  end

  generate
    for (g = 0; g < E; g = g + 1) begin : g_rev
      assign need_top[g]  = need_entry[E-1-g];
      assign top_grant[g] = top_grant_rev[E-1-g];
    end
  endgenerate

  pd_sf_trk_pick #(
      .N   (E),
      .ID_W(ID_W)
  ) u_xlt_pick (
      .req        (need_entry),
      .above      (xlt_above_q),
      .grant      (xlt_grant),
      .grant_id   (xlt_id),
      .grant_vld  (xlt_vld),
      .grant_above(xlt_grant_above)
  );

  pd_sf_trk_pick #(
      .N   (E),
      .ID_W(ID_W)
  ) u_top_pick (
      .req        (need_top),
      .above      (top_above_q),
      .grant      (top_grant_rev),
      .grant_id   (top_id_rev),
      .grant_vld  (top_vld),
      .grant_above(top_grant_above)
  );

  always @(*) begin : host_pick
    integer h;
    pick_host = {PD_HOST_W{1'b0}};
    for (h = H - 1; h >= 0; h = h - 1) begin
      need_host[h] = |(xlt_grant & trk_need[h*E+:E]);
      if (need_host[h]) begin
        pick_host = h[PD_HOST_W-1:0];
      end
    end
  end

  always @(*) begin : top_host_pick
    integer h;
    top_host = {PD_HOST_W{1'b0}};
    for (h = 0; h < H; h = h + 1) begin
      if (|(top_grant & trk_need[h*E+:E])) begin
        top_host = h[PD_HOST_W-1:0];
      end
    end
  end

  // pipe 1 leaves a pair that pipe 0 takes in the same cycle
  wire pick_clash = xlt_take[0] && (xlt_grant == top_grant) && (pick_host == top_host);

  assign xlt_take[0] = xlt_vld && xlt_open[0];
  assign xlt_take[1] = top_vld && xlt_open[1] && !pick_clash;
  assign xlt_pick_id = {top_id_rev ^ LAST_ID, xlt_id};
  assign xlt_pick_host = {top_host, pick_host};

  assign snp_xlt_start = xlt_take;
  assign snp_xlt_start_id = xlt_pick_id;
  assign snp_xlt_start_host = xlt_pick_host;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xlt_above_q <= {E{1'b0}};
      top_above_q <= {E{1'b0}};
    end else begin
      if (xlt_take[0]) begin
        xlt_above_q <= xlt_grant_above;
      end
      if (xlt_take[1]) begin
        top_above_q <= top_grant_above;
      end
    end
  end

  // translation pipes
  generate
    for (p = 0; p < P; p = p + 1) begin : g_pipe
      wire pick_take = xlt_take[p];
      wire rev_gnt = map_rev_gnt[p];
      wire [PD_REV_W-1:0] rev_rdata = map_rev_rdata[p*PD_REV_W+:PD_REV_W];

      // x1: line read, pool line
      reg x1_vld_q;
      reg [ID_W-1:0] x1_id_q;
      reg [PD_HOST_W-1:0] x1_host_q;
      reg x2_vld_q;
      reg [ID_W-1:0] x2_id_q;
      reg [PD_HOST_W-1:0] x2_host_q;
      reg [PD_PLINE_W-1:0] x2_pline_q;
      wire x2_open = !x2_vld_q || rev_gnt;
      wire x1_move = x1_vld_q && x2_open;
      wire x1_open = !x1_vld_q || x1_move;

      assign xlt_open[p] = x1_open;
      assign snp_rd_id[p*ID_W+:ID_W] = x1_id_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          x1_vld_q <= 1'b0;
          x2_vld_q <= 1'b0;
        end else begin
          if (x1_open) begin
            x1_vld_q <= pick_take;
          end
          if (x2_open) begin
            x2_vld_q <= x1_vld_q;
          end
        end
      end

      always @(posedge clk) begin
        if (pick_take) begin
          x1_id_q   <= xlt_pick_id[p*ID_W+:ID_W];
          x1_host_q <= xlt_pick_host[p*PD_HOST_W+:PD_HOST_W];
        end
        if (x1_move) begin
          x2_id_q <= x1_id_q;
          x2_host_q <= x1_host_q;
          x2_pline_q <= pool_line(
              trk_rd_line[p*PD_CLINE_W+:PD_CLINE_W], trk_rd_lane[p], csr_chan_gran
          );
        end
      end

      // x2: reverse table read, retried until granted
      assign sf_rev_req[p] = x2_vld_q;
      assign sf_rev_addr[p*PD_BLK_W+:PD_BLK_W] = x2_pline_q[PD_PLINE_W-1-:PD_BLK_W];
      wire x2_go = x2_vld_q && rev_gnt;

      // x3 and x4 wait for the entry; x5 asks pd_dec_rev
      reg x3_vld_q;
      reg x4_vld_q;
      reg x5_vld_q;
      reg [ID_W-1:0] x3_id_q;
      reg [ID_W-1:0] x4_id_q;
      reg [ID_W-1:0] x5_id_q;
      reg [PD_HOST_W-1:0] x3_host_q;
      reg [PD_HOST_W-1:0] x4_host_q;
      reg [PD_HOST_W-1:0] x5_host_q;
      reg [POOL_LO_W-1:0] x3_lo_q;
      reg [POOL_LO_W-1:0] x4_lo_q;
      reg [POOL_LO_W-1:0] x5_lo_q;
      reg x5_ok_q;
      reg [PD_BLK_W-1:0] x5_hblk_q;

      /* verilator lint_off UNUSEDSIGNAL */
      // only the host valid bits and block indexes are used here
      wire [PD_REV_HVALID_LSB-1:0] unused_rev = rev_rdata[PD_REV_HVALID_LSB-1:0];
      /* verilator lint_on UNUSEDSIGNAL */

      // x6 to x8 follow the request through pd_dec_rev
      reg x6_vld_q;
      reg x7_vld_q;
      reg x8_vld_q;
      reg [ID_W-1:0] x6_id_q;
      reg [ID_W-1:0] x7_id_q;
      reg [ID_W-1:0] x8_id_q;
      reg [PD_HOST_W-1:0] x6_host_q;
      reg [PD_HOST_W-1:0] x7_host_q;
      reg [PD_HOST_W-1:0] x8_host_q;
      reg x6_ok_q;
      reg x7_ok_q;
      reg x8_ok_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          x3_vld_q <= 1'b0;
          x4_vld_q <= 1'b0;
          x5_vld_q <= 1'b0;
          x6_vld_q <= 1'b0;
          x7_vld_q <= 1'b0;
          x8_vld_q <= 1'b0;
        end else begin
          x3_vld_q <= x2_go;
          x4_vld_q <= x3_vld_q;
          x5_vld_q <= x4_vld_q;
          x6_vld_q <= x5_vld_q;
          x7_vld_q <= x6_vld_q;
          x8_vld_q <= x7_vld_q;
        end
      end

      always @(posedge clk) begin
        x3_id_q   <= x2_id_q;
        x3_host_q <= x2_host_q;
        x3_lo_q   <= x2_pline_q[POOL_LO_W-1:0];
        x4_id_q   <= x3_id_q;
        x4_host_q <= x3_host_q;
        x4_lo_q   <= x3_lo_q;
        x5_id_q   <= x4_id_q;
        x5_host_q <= x4_host_q;
        x5_lo_q   <= x4_lo_q;
        x5_ok_q   <= rev_rdata[PD_REV_HVALID_LSB+x4_host_q];
        x5_hblk_q <= rev_rdata[PD_REV_HBLK_LSB+x4_host_q*PD_BLK_W+:PD_BLK_W];
        x6_id_q   <= x5_id_q;
        x6_host_q <= x5_host_q;
        x6_ok_q   <= x5_ok_q;
        x7_id_q   <= x6_id_q;
        x7_host_q <= x6_host_q;
        x7_ok_q   <= x6_ok_q;
        x8_id_q   <= x7_id_q;
        x8_host_q <= x7_host_q;
        x8_ok_q   <= x7_ok_q;
      end

      assign sf_xlt_vld[p] = x5_vld_q && x5_ok_q;
      assign sf_xlt_host[p*PD_HOST_W+:PD_HOST_W] = x5_host_q;
      assign sf_xlt_dpa_line[p*PD_PLINE_W+:PD_PLINE_W] = {x5_hblk_q, x5_lo_q};

      // a host with its reverse valid bit clear, or a miss, is acknowledged here
      assign snp_xlt_done[p] = x8_vld_q;
      assign snp_xlt_done_id[p*ID_W+:ID_W] = x8_id_q;
      assign snp_xlt_done_host[p*PD_HOST_W+:PD_HOST_W] = x8_host_q;
      assign snp_xlt_done_hit[p] = x8_ok_q && dec_xlt_hit[p];
    end
  endgenerate

  // per-host send: pick, line read, send with a credit
  generate
    for (g = 0; g < H; g = g + 1) begin : g_host
      wire [E-1:0] queued = trk_queued[g*E+:E];
      wire [E-1:0] live = queued & ~trk_clear[g*E+:E];
      reg [E-1:0] p1_q;
      reg [E-1:0] p2_q;
      reg [ID_W-1:0] p1_id_q;
      reg [ID_W-1:0] p2_id_q;
      reg [PD_HLINE_W-1:0] p2_line_q;
      reg [E-1:0] above_q;
      reg snp_vld_q;
      reg [ID_W-1:0] snp_id_q;
      reg [PD_HLINE_W-1:0] snp_line_q;
      reg [PD_HLINE_W-1:0] p1_line;
      wire [E-1:0] grant;
      wire [ID_W-1:0] grant_id;
      wire grant_vld;
      wire [E-1:0] grant_above;
      reg [PD_HLINE_W-1:0] store_q[0:E-1];

      // host line store, one array per host to stay under the flop-array limit
      // two writes of one cycle to a host's store are always of different entries
      always @(posedge clk) begin : store_write
        integer q;
        for (q = 0; q < P; q = q + 1) begin
          if (snp_xlt_done[q] && snp_xlt_done_hit[q] &&
              (snp_xlt_done_host[q*PD_HOST_W+:PD_HOST_W] == g)) begin
            store_q[snp_xlt_done_id[q*ID_W+:PD_TRK_ENTRY_W]] <= dec_xlt_line[q*PD_HLINE_W+:PD_HLINE_W];
          end
        end
      end

      // an entry that left the queued state since it was picked is dropped
      wire p1_live = |(p1_q & live);
      wire p2_live = |(p2_q & live);
      wire send = p2_live && hin_snp_cdt_ok[g] && !hin_port_rst[g];
      wire p2_open = !p2_live || send;
      wire p1_move = p1_live && p2_open;
      wire p1_open = !p1_live || p1_move;
      wire take = grant_vld && p1_open && !hin_port_rst[g];

      pd_sf_trk_pick #(
          .N   (E),
          .ID_W(ID_W)
      ) u_pick (
          .req        (queued & ~p1_q & ~p2_q),
          .above      (above_q),
          .grant      (grant),
          .grant_id   (grant_id),
          .grant_vld  (grant_vld),
          .grant_above(grant_above)
      );

      always @(*) begin : line_read
        integer e;
        p1_line = {PD_HLINE_W{1'b0}};
        for (e = 0; e < E; e = e + 1) begin
          p1_line = p1_line | (store_q[e] & {PD_HLINE_W{p1_q[e]}});
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          p1_q      <= {E{1'b0}};
          p2_q      <= {E{1'b0}};
          above_q   <= {E{1'b0}};
          snp_vld_q <= 1'b0;
        end else begin
          if (p1_open) begin
            p1_q <= take ? grant : {E{1'b0}};
          end
          if (p2_open) begin
            p2_q <= p1_move ? p1_q : {E{1'b0}};
          end
          if (take) begin
            above_q <= grant_above;
          end
          snp_vld_q <= send;
        end
      end

      always @(posedge clk) begin
        if (take) begin
          p1_id_q <= grant_id;
        end
        if (p1_move) begin
          p2_id_q   <= p1_id_q;
          p2_line_q <= p1_line;
        end
        if (send) begin
          snp_id_q   <= p2_id_q;
          snp_line_q <= p2_line_q;
        end
      end

      assign sf_snp_take[g] = send;
      assign snp_send[g] = send;
      assign snp_send_id[g*ID_W+:ID_W] = p2_id_q;

      // a snoop loaded before hin_port_rst rises is held back from the first cycle of the reset
      assign sf_snp_vld[g] = snp_vld_q && host_ready[g];
      assign sf_snp_id[g*ID_W+:ID_W] = snp_id_q;
      assign sf_snp_line[g*PD_HLINE_W+:PD_HLINE_W] = snp_line_q;
    end
  endgenerate

endmodule
