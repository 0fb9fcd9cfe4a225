module tb_pd_tel;

  localparam int H = 4;
  localparam int C = 2;
  localparam int ROWS = 4;
  localparam int CNTS = 1024;
  localparam int WALK_WORDS = 128;
  localparam int WALK_TAIL = 4;
  localparam int HOT = 4;
  localparam int WORDS = 11;
  localparam int RING = 1024;
  localparam int LAG = 12;
  localparam int CNT_MAX = 65535;
  localparam longint SUM_MOD = 64'h1_0000_0000_0000;

  // register offsets in the telemetry region
  localparam bit [9:0] A_CMD = 10'h000;
  localparam bit [9:0] A_STATUS = 10'h004;
  localparam bit [9:0] A_THRESH = 10'h008;
  localparam bit [9:0] A_DECAY = 10'h00C;
  localparam bit [9:0] A_QUERY = 10'h010;
  localparam bit [9:0] A_EST = 10'h014;
  localparam bit [9:0] A_HOST = 10'h100;
  localparam bit [9:0] A_HOT = 10'h200;

  // hash constants Q[r][j] as the specification lists them
  localparam int Q[ROWS][25] = '{
      '{
          'h2a6,
          'h3b9,
          'h1ea,
          'h3fb,
          'h0ff,
          'h0f9,
          'h21c,
          'h25b,
          'h27a,
          'h310,
          'h3fa,
          'h12b,
          'h385,
          'h0cb,
          'h20e,
          'h13c,
          'h369,
          'h380,
          'h375,
          'h018,
          'h146,
          'h2c7,
          'h3eb,
          'h0a0,
          'h271
      },
      '{
          'h221,
          'h309,
          'h165,
          'h095,
          'h277,
          'h2ae,
          'h3b7,
          'h2d8,
          'h0ab,
          'h04e,
          'h2f6,
          'h08f,
          'h11d,
          'h118,
          'h0d2,
          'h0b5,
          'h233,
          'h1d4,
          'h2af,
          'h116,
          'h29d,
          'h069,
          'h081,
          'h0d8,
          'h1e8
      },
      '{
          'h250,
          'h031,
          'h390,
          'h156,
          'h313,
          'h139,
          'h104,
          'h1ca,
          'h3cd,
          'h323,
          'h091,
          'h26d,
          'h19a,
          'h296,
          'h037,
          'h0ed,
          'h2f6,
          'h361,
          'h371,
          'h1ce,
          'h151,
          'h112,
          'h146,
          'h12a,
          'h0f5
      },
      '{
          'h3c6,
          'h08a,
          'h187,
          'h075,
          'h34b,
          'h209,
          'h139,
          'h066,
          'h03b,
          'h3ec,
          'h1d8,
          'h2df,
          'h243,
          'h10a,
          'h29a,
          'h2f4,
          'h2c8,
          'h1ea,
          'h2bb,
          'h32b,
          'h3a1,
          'h0b8,
          'h225,
          'h019,
          'h149
      }
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic [   H-1:0] hin_req_vld;
  logic [ H*8-1:0] hin_req_idx;
  logic [ H*2-1:0] hin_req_op;
  logic [ H*8-1:0] rsp_dc_idx;
  logic [   H-1:0] host_dc_vld;
  logic [   H-1:0] host_dc_poison;
  logic [   H-1:0] host_ndc_vld;
  logic [ H*2-1:0] host_ndc_status;
  logic [ H*2-1:0] qos_reg_held;
  logic [   H-1:0] hin_port_rst;
  logic [   C-1:0] sf_iss_vld;
  logic [C*70-1:0] sf_iss_desc;
  logic            csr_tel_req;
  logic            csr_tel_we;
  logic [     9:0] csr_tel_addr;
  logic [    31:0] csr_tel_wdata;
  logic [     3:0] csr_tel_strb;
  logic            tel_csr_done;
  logic [    31:0] tel_csr_rdata;
  logic            tel_csr_err;

  pd_tel dut (.*);

  int cycle = 0;
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string msg);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 40) $display("ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  function automatic int hash(int row, int page);
    int v = 0;
    for (int j = 0; j < 25; j++) if (page[j]) v ^= Q[row][j];
    return v;
  endfunction

  // model state
  typedef struct {
    bit vld;
    int page;
    int est;
  } hot_t;

  int     cm            [   C] [ ROWS] [CNTS];
  hot_t   hot           [   C] [  HOT];
  int     thresh_m;
  int     decay_m;
  longint decay_left;
  bit     walking;
  bit     sw_pend;
  bit     sw_pend_halve;
  int     walked        [   C];
  int     last_slot     [   C];
  bit     busy_hist     [RING];
  bit     busy_dut      [RING];
  int     walk_start_at;
  int     walk_queries  [   C];
  int     walks_checked;
  int     walk_longest;

  // exact counts since the last clear, while no halving happened
  int     exact         [   C] [int];
  bit     exact_ok;

  // per-host counters of the running interval and the expected snapshot
  longint acc           [   H] [WORDS];
  longint exp_snap      [   H] [WORDS];

  // events by cycle, kept in rings
  bit     upd_v         [RING] [    C];
  int     upd_p         [RING] [    C];
  bit     q_inj         [RING] [    C];
  int     hev           [RING] [    H];
  int     hlat          [RING] [    H];
  bit     snap_at       [RING];
  bit     cmd_at        [RING];
  bit     cmd_clear     [RING];
  bit     cmd_halve     [RING];
  bit     cmd_err       [RING];
  bit     dec_at        [RING];
  int     dec_val       [RING];
  bit     thr_at        [RING];
  int     thr_val       [RING];
  bit     qchk_at       [RING];
  int     qchk_chan     [RING];
  int     qchk_page     [RING];
  int     qchk_val      [RING];
  int     qchk_rows     [RING] [ ROWS];
  int     qry_rows      [RING] [    C] [ROWS];
  bit     stchk_at      [RING];
  bit     stchk_val     [RING];
  int     ops_sw;
  int     ops_timer;
  int     refusals;
  int     queries;

  // event bits of one host in one cycle, in register order
  localparam int EV_RD = 0;
  localparam int EV_WR = 1;
  localparam int EV_PWR = 2;
  localparam int EV_ERR = 3;
  localparam int EV_POISON = 4;
  localparam int EV_LINES = 5;
  localparam int EV_PEAK = 6;
  localparam int EV_SUST = 7;

  function automatic void model_update(int c, int page);
    int est = CNT_MAX;
    int m;
    int victim;
    for (int r = 0; r < ROWS; r++) begin
      int i = hash(r, page);
      if (cm[c][r][i] < CNT_MAX) cm[c][r][i]++;
      if (cm[c][r][i] < est) est = cm[c][r][i];
    end
    if (exact[c].exists(page)) exact[c][page]++;
    else exact[c][page] = 1;
    if (thresh_m == 0 || est < thresh_m) return;
    for (int i = 0; i < HOT; i++)
      if (hot[c][i].vld && hot[c][i].page == page) begin
        hot[c][i].est = est;
        return;
      end
    for (int i = 0; i < HOT; i++)
      if (!hot[c][i].vld) begin
        hot[c][i] = '{1, page, est};
        return;
      end
    victim = 0;
    for (int i = 1; i < HOT; i++) if (hot[c][i].est < hot[c][victim].est) victim = i;
    if (est > hot[c][victim].est) hot[c][victim] = '{1, page, est};
  endfunction

  function automatic void model_op(bit halve);
    for (int c = 0; c < C; c++) begin
      for (int r = 0; r < ROWS; r++)
        for (int i = 0; i < CNTS; i++) cm[c][r][i] = halve ? cm[c][r][i] / 2 : 0;
      for (int i = 0; i < HOT; i++) begin
        if (halve) hot[c][i].est = hot[c][i].est / 2;
        else hot[c][i].vld = 0;
      end
      exact[c].delete();
    end
    exact_ok = !halve;
    walking  = 1;
    for (int c = 0; c < C; c++) begin
      walked[c] = 0;
      last_slot[c] = -1;
      walk_queries[c] = 0;
    end
  endfunction

  function automatic int model_est(int c, int page);
    int est = CNT_MAX;
    for (int r = 0; r < ROWS; r++) if (cm[c][r][hash(r, page)] < est) est = cm[c][r][hash(r, page)];
    return est;
  endfunction

  function automatic bit model_busy(int t);
    int last = -1;
    if (!walking) return 0;
    for (int c = 0; c < C; c++) begin
      if (last_slot[c] < 0) return 1;
      if (last_slot[c] > last) last = last_slot[c];
    end
    return t <= last + 3;
  endfunction

  // one model cycle, LAG cycles behind the stimulus
  function automatic void model_cycle(int t);
    int k = t % RING;
    int k3 = (t - 3 + RING) % RING;
    bit busy_t;
    bit sw;
    bit sw_halve;
    bit cmd_start;
    bit fire;

    // per-host events, then the snapshot that closes at this cycle
    for (int h = 0; h < H; h++) begin
      for (int e = 0; e < 8; e++)
        if (hev[k][h][e]) begin
          if (acc[h][e] < 64'hFFFF_FFFF) acc[h][e]++;
        end
      if (hev[k][h][EV_LINES]) begin
        acc[h][8] = (acc[h][8] + hlat[k][h]) % SUM_MOD;
        if (hlat[k][h] > acc[h][10]) acc[h][10] = hlat[k][h];
      end
    end
    if (snap_at[k]) begin
      for (int h = 0; h < H; h++)
      for (int w = 0; w < WORDS; w++) begin
        exp_snap[h][w] = acc[h][w];
        acc[h][w] = 0;
      end
    end

    // threshold seen by the requests of this cycle
    if (thr_at[(t+1)%RING]) thresh_m = thr_val[(t+1)%RING];

    // requests counted at this cycle
    for (int c = 0; c < C; c++) if (upd_v[k3][c]) model_update(c, upd_p[k3][c]);

    // walk slots of this cycle: every cycle but one a query of the channel takes
    busy_t = model_busy(t);
    busy_hist[k] = busy_t;
    check(busy_dut[k] == busy_t, $sformatf(
          "CM_BUSY %0d at cycle %0d, model %0d", busy_dut[k], t, busy_t));
    if (walking) begin
      for (int c = 0; c < C; c++)
        if (walked[c] < WALK_WORDS) begin
          if (q_inj[k][c]) walk_queries[c]++;
          else begin
            walked[c]++;
            if (walked[c] == WALK_WORDS) last_slot[c] = t;
          end
        end
      if (!busy_t) begin
        // the bound of the specification: S + 132 + q
        int q = (walk_queries[0] > walk_queries[1]) ? walk_queries[0] : walk_queries[1];
        check(t == walk_start_at + WALK_WORDS + WALK_TAIL + q, $sformatf(
              "walk started at %0d ended at %0d with %0d queries", walk_start_at, t, q));
        if (t - walk_start_at > walk_longest) walk_longest = t - walk_start_at;
        walks_checked++;
        walking = 0;
      end
    end

    // an accepted command starts one cycle after its check, and the timer yields to it
    sw = sw_pend;
    sw_halve = sw_pend_halve;
    sw_pend = 0;
    cmd_start = 0;
    if (cmd_at[k] && (cmd_clear[k] || cmd_halve[k])) begin
      check(cmd_err[k] == busy_t, $sformatf(
            "TEL_CMD checked at cycle %0d: PSLVERR %0d, model busy %0d", t, cmd_err[k], busy_t));
      if (busy_t) refusals++;
      else cmd_start = 1;
    end
    fire = !busy_t && decay_left == 1 && !sw && !cmd_start;
    if (sw) begin
      model_op(sw_halve);
      walk_start_at = t;
      ops_sw++;
    end else if (fire) begin
      model_op(1);
      walk_start_at = t;
      ops_timer++;
    end
    if (cmd_start) begin
      sw_pend = 1;
      sw_pend_halve = !cmd_clear[k];
    end
    if (dec_at[k]) begin
      decay_m    = dec_val[k];
      decay_left = dec_val[k];
    end else if (sw || fire) decay_left = decay_m;
    else if (!busy_t && decay_left != 0) decay_left--;

    // checks that sample this cycle
    if (stchk_at[k]) begin
      check(stchk_val[k] == busy_t, $sformatf(
            "CM_BUSY read %0d at cycle %0d, model %0d", stchk_val[k], t, busy_t));
    end
    if (qchk_at[k]) begin
      int e = model_est(qchk_chan[k], qchk_page[k]);
      check(qchk_val[k] == e, $sformatf(
            "query ch%0d page %h: %0d, model %0d", qchk_chan[k], qchk_page[k], qchk_val[k], e));
      // each row the query read, seen inside the sketch
      for (int r = 0; r < ROWS; r++) begin
        int m = cm[qchk_chan[k]][r][hash(r, qchk_page[k])];
        check(qchk_rows[k][r] == m, $sformatf(
              "query ch%0d page %h row %0d: %0d, model %0d",
              qchk_chan[k],
              qchk_page[k],
              r,
              qchk_rows[k][r],
              m
              ));
      end
      if (exact_ok && exact[qchk_chan[k]].exists(qchk_page[k]))
        check(
            e >= (exact[qchk_chan[k]][qchk_page[k]] > CNT_MAX ? CNT_MAX :
                    exact[qchk_chan[k]][qchk_page[k]]),
            "estimate below the exact count");
      queries++;
    end

    // free the ring slot for reuse
    for (int c = 0; c < C; c++) begin
      q_inj[k][c] = 0;
    end
    upd_v[k3] = '{0, 0};
    snap_at[k] = 0;
    cmd_at[k] = 0;
    dec_at[k] = 0;
    thr_at[(t+1)%RING] = 0;
    qchk_at[k] = 0;
    stchk_at[k] = 0;
    for (int h = 0; h < H; h++) hev[k][h] = 0;
  endfunction

  // stimulus
  int iss_rate;
  int bg_rate;
  int page_mode;
  int hot_pages[8];
  int pair_pages[2];
  int hammer_page;
  int req_rate;
  int dc_rate;
  int ndc_rate;
  int held_rate;
  int rst_rate;
  int rst_left[H];
  bit traffic_on;
  bit model_on;
  int model_start;

  // tracker indexes per host
  int free_at[H][256];
  bit busy_idx[H][256];
  int launched[H][256];
  int rd_out[H][$];
  int dc_next_idx[H];
  bit dc_next_vld[H];
  bit dc_next_poison[H];

  function automatic int pick_page(int c);
    int r = $urandom_range(99);
    case (page_mode)
      0: return (r < 60) ? hot_pages[$urandom_range(7)] : int'($urandom() & 32'h1FF_FFFF);
      1: return hammer_page;
      2: begin
        // two pages sharing a row-0 counter, in patterns that hit both bypasses
        if (r < 40) return pair_pages[0];
        if (r < 80) return pair_pages[1];
        return hot_pages[$urandom_range(7)];
      end
      default: return int'($urandom() & 32'h1FF_FFFF);
    endcase
  endfunction

  function automatic int take_idx(int h);
    int start = $urandom_range(255);
    for (int n = 0; n < 256; n++) begin
      int i = (start + n) % 256;
      if (!busy_idx[h][i] && free_at[h][i] <= cycle) return i;
    end
    return -1;
  endfunction

  task automatic drive_cycle();
    int k = cycle % RING;
    busy_dut[k] = dut.cm_busy;
    for (int r = 0; r < ROWS; r++) begin
      qry_rows[k][0][r] = int'(dut.g_chan[0].u_cm.qry_val_s4[r*16+:16]);
      qry_rows[k][1][r] = int'(dut.g_chan[1].u_cm.qry_val_s4[r*16+:16]);
    end
    hin_req_vld  = '0;
    host_dc_vld  = '0;
    host_ndc_vld = '0;
    qos_reg_held = '0;
    sf_iss_vld   = '0;
    for (int h = 0; h < H; h++) begin
      rsp_dc_idx[h*8+:8] = 8'($urandom());
      hin_req_idx[h*8+:8] = 8'($urandom());
      hin_req_op[h*2+:2] = 2'($urandom());
      host_dc_poison[h] = 1'($urandom());
      host_ndc_status[h*2+:2] = 2'($urandom());
    end
    sf_iss_desc = (C*70)'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    for (int h = 0; h < H; h++) begin
      hev[k][h] = 0;
      // port resets come and go, and a completion during one reaches no host
      if (rst_left[h] > 0) rst_left[h]--;
      else if (traffic_on && $urandom_range(999) < rst_rate) rst_left[h] = $urandom_range(1, 30);
      hin_port_rst[h] = (rst_left[h] > 0);
      // data completion announced last cycle
      if (dc_next_vld[h]) begin
        int i = dc_next_idx[h];
        host_dc_vld[h] = 1'b1;
        host_dc_poison[h] = dc_next_poison[h];
        hev[k][h][EV_LINES] = !hin_port_rst[h];
        hev[k][h][EV_POISON] = dc_next_poison[h] && !hin_port_rst[h];
        hlat[k][h] = cycle - launched[h][i];
        busy_idx[h][i] = 0;
        free_at[h][i] = cycle + 1;
        dc_next_vld[h] = 0;
      end
    end
    if (!traffic_on) return;

    for (int c = 0; c < C; c++) begin
      if ($urandom_range(99) < iss_rate) begin
        int page = pick_page(c);
        bit bg = ($urandom_range(99) < bg_rate);
        sf_iss_vld[c] = 1'b1;
        sf_iss_desc[c*70+8+:3] = bg ? 3'd4 : 3'($urandom_range(3));
        sf_iss_desc[c*70+20+:25] = 25'(page);
        if (!bg) begin
          upd_v[k][c] = 1;
          upd_p[k][c] = page;
        end
      end
    end

    for (int h = 0; h < H; h++) begin
      int ev = hev[k][h];
      // launch
      if ($urandom_range(99) < req_rate) begin
        int i = take_idx(h);
        if (i >= 0) begin
          int op = $urandom_range(9);
          op = (op < 5) ? 0 : ((op < 7) ? 1 : ((op < 9) ? 2 : 3));
          hin_req_vld[h] = 1'b1;
          hin_req_idx[h*8+:8] = 8'(i);
          hin_req_op[h*2+:2] = 2'(op);
          if (op < 3) ev[op] = 1;
          busy_idx[h][i] = 1;
          launched[h][i] = cycle;
          if (op == 0 && $urandom_range(9) != 0) begin
            // held until its data completion
            rd_out[h].push_back(i);
            free_at[h][i] = 32'h7FFF_FFFF;
          end else free_at[h][i] = cycle + $urandom_range(5, 60);
        end
      end
      // frees of indexes that end without a data completion
      for (int i = 0; i < 256; i++)
        if (busy_idx[h][i] && free_at[h][i] == cycle) busy_idx[h][i] = 0;
      // select a data completion for next cycle
      if (rd_out[h].size() > 0 && $urandom_range(99) < dc_rate) begin
        int n = $urandom_range(rd_out[h].size() - 1);
        int i = rd_out[h][n];
        if (cycle - launched[h][i] >= 3 && (n == 0 || $urandom_range(3) == 0)) begin
          rd_out[h].delete(n);
          rsp_dc_idx[h*8+:8] = 8'(i);
          dc_next_vld[h] = 1;
          dc_next_idx[h] = i;
          dc_next_poison[h] = ($urandom_range(7) == 0);
        end
      end
      if ($urandom_range(99) < ndc_rate) begin
        host_ndc_vld[h] = 1'b1;
        ev[EV_ERR] = (host_ndc_status[h*2+:2] != 2'd0) && !hin_port_rst[h];
      end
      if ($urandom_range(99) < held_rate) begin
        qos_reg_held[h*2+:2] = 2'($urandom_range(1, 3));
        ev[EV_PEAK] = qos_reg_held[h*2];
        ev[EV_SUST] = qos_reg_held[h*2+1];
      end
      hev[k][h] = ev;
    end
  endtask

  // register bus
  bit          acc_open;
  int          req_cycle;
  bit          done_seen;
  int          done_cycle;
  logic [31:0] done_rdata;
  bit          done_err;

  always @(posedge clk) begin
    if (rst_n && tel_csr_done) begin
      check(acc_open && !done_seen && cycle > req_cycle, "done without an open access");
      done_seen  = 1;
      done_cycle = cycle;
      done_rdata = tel_csr_rdata;
      done_err   = tel_csr_err;
    end
    cycle++;
  end

  always @(posedge clk) begin
    #1;
    drive_cycle();
    if (model_on && cycle - LAG >= model_start) model_cycle(cycle - LAG);
  end

  task automatic csr(bit we, bit [9:0] addr, bit [31:0] wdata, bit [3:0] strb,
                     output bit [31:0] rdata, output bit err, output int d);
    @(posedge clk);
    #2;
    acc_open = 1;
    done_seen = 0;
    req_cycle = cycle;
    csr_tel_req = 1'b1;
    csr_tel_we = we;
    csr_tel_addr = addr;
    csr_tel_wdata = wdata;
    csr_tel_strb = strb;
    @(posedge clk);
    #2;
    csr_tel_req   = 1'b0;
    csr_tel_addr  = 10'($urandom());
    csr_tel_wdata = $urandom();
    while (!done_seen) begin
      @(posedge clk);
      #2;
    end
    acc_open = 0;
    rdata = done_rdata;
    err = done_err;
    d = done_cycle;
  endtask

  task automatic wr(bit [9:0] addr, bit [31:0] data, bit expect_err = 0);
    bit [31:0] rdata;
    bit err;
    int d;
    csr(1, addr, data, 4'hF, rdata, err, d);
    check(err == expect_err, $sformatf("write %h: PSLVERR %0d", addr, err));
    if (addr == A_THRESH && !err) begin
      thr_at[d%RING]  = 1;
      thr_val[d%RING] = data[15:0];
    end
    if (addr == A_DECAY && !err) begin
      dec_at[(d-1)%RING]  = 1;
      dec_val[(d-1)%RING] = data;
    end
  endtask

  task automatic rd(bit [9:0] addr, output bit [31:0] data, input bit expect_err = 0);
    bit err;
    int d;
    csr(0, addr, 0, 4'h0, data, err, d);
    check(err == expect_err, $sformatf("read %h: PSLVERR %0d", addr, err));
  endtask

  task automatic command(bit snap, bit clear, bit halve);
    bit [31:0] rdata;
    bit err;
    int d;
    csr(1, A_CMD, {29'd0, halve, clear, snap}, 4'h1, rdata, err, d);
    if (clear || halve) begin
      cmd_at[(d-1)%RING] = 1;
      cmd_clear[(d-1)%RING] = clear;
      cmd_halve[(d-1)%RING] = halve;
      cmd_err[(d-1)%RING] = err;
    end else check(!err, "snapshot refused");
    // the snapshot is taken unless the whole write was refused, and the
    // operation is checked in the cycle before the answer
    if (snap && !err) snap_at[(d-5)%RING] = 1;
  endtask

  int query_chan;
  int query_page;

  task automatic set_query(int c, int page);
    wr(A_QUERY, {3'd0, 1'(c), 3'd0, 25'(page)});
    query_chan = c;
    query_page = page;
  endtask

  task automatic query(int c, int page);
    set_query(c, page);
    query_again();
  endtask

  // CM_EST read of the page last written to CM_QUERY
  task automatic query_again();
    bit [31:0] data;
    bit err;
    int d;
    int c = query_chan;
    csr(0, A_EST, 0, 0, data, err, d);
    check(!err, "query refused");
    check(data[31:16] == 0, "query upper bits");
    check(d - req_cycle == 7, $sformatf(
          "CM_EST answered %0d cycles after its request", d - req_cycle));
    q_inj[(d-5)%RING][c]  = 1;
    qchk_at[(d-4)%RING]   = 1;
    qchk_chan[(d-4)%RING] = c;
    qchk_page[(d-4)%RING] = query_page;
    qchk_val[(d-4)%RING]  = data[15:0];
    for (int r = 0; r < ROWS; r++) qchk_rows[(d-4)%RING][r] = qry_rows[(d-2)%RING][c][r];
  endtask

  task automatic status();
    bit [31:0] data;
    bit err;
    int d;
    csr(0, A_STATUS, 0, 0, data, err, d);
    check(!err && data[31:1] == 0, "TEL_STATUS read");
    stchk_at[(d-1)%RING]  = 1;
    stchk_val[(d-1)%RING] = data[0];
  endtask

  task automatic wait_idle();
    bit [31:0] data;
    do begin
      rd(A_STATUS, data);
      run(20);
    end while (data[0]);
  endtask

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  // snapshot, then every snapshot register against the model
  task automatic snapshot_check(string phase);
    bit [31:0] v[H][WORDS];
    command(1, 0, 0);
    for (int h = 0; h < H; h++)
      for (int w = 0; w < WORDS; w++) rd(A_HOST + 10'(h * 64 + w * 4), v[h][w]);
    run(LAG + 4);
    for (int h = 0; h < H; h++) begin
      for (int w = 0; w < WORDS; w++) begin
        longint e = exp_snap[h][w];
        if (w == 8) e = e & 64'hFFFF_FFFF;
        if (w == 9) e = (exp_snap[h][8] >> 32) & 64'hFFFF;
        check(v[h][w] == 32'(e), $sformatf(
              "%s: host %0d word %0d read %0d, model %0d", phase, h, w, v[h][w], e));
      end
    end
  endtask

  // one word of a row: the update RAM, the walk RAM, their copies and written bits
  typedef struct {
    bit [129:0] upd;
    bit [129:0] walk;
    bit [129:0] upd_copy;
    bit [129:0] walk_copy;
    bit has_upd;
    bit has_walk;
  } row_word_t;

  `define PD_TEL_ROW_WORD(CH, ROW) \
    w.upd = dut.g_chan[CH].u_cm.g_row[ROW].u_row.u_upd_ram.g_flop.mem_q[a]; \
    w.walk = dut.g_chan[CH].u_cm.g_row[ROW].u_row.u_walk_ram.g_flop.mem_q[a]; \
    w.upd_copy = dut.g_chan[CH].u_cm.g_row[ROW].u_row.u_upd_copy.g_flop.mem_q[a]; \
    w.walk_copy = dut.g_chan[CH].u_cm.g_row[ROW].u_row.u_walk_copy.g_flop.mem_q[a]; \
    w.has_upd = dut.g_chan[CH].u_cm.g_row[ROW].u_row.upd_written_q[a]; \
    w.has_walk = dut.g_chan[CH].u_cm.g_row[ROW].u_row.walk_written_q[a];

  function automatic row_word_t row_word(int c, int r, int a);
    row_word_t w;
    case (c * 4 + r)
      0: begin
        `PD_TEL_ROW_WORD(0, 0)
      end
      1: begin
        `PD_TEL_ROW_WORD(0, 1)
      end
      2: begin
        `PD_TEL_ROW_WORD(0, 2)
      end
      3: begin
        `PD_TEL_ROW_WORD(0, 3)
      end
      4: begin
        `PD_TEL_ROW_WORD(1, 0)
      end
      5: begin
        `PD_TEL_ROW_WORD(1, 1)
      end
      6: begin
        `PD_TEL_ROW_WORD(1, 2)
      end
      default: begin
        `PD_TEL_ROW_WORD(1, 3)
      end
    endcase
    return w;
  endfunction
  `undef PD_TEL_ROW_WORD

  // At rest after every walk, a counter sits in the RAM whose mark says so,
  // in the current phase, and each copy equals its RAM. Returns -1 otherwise.
  function automatic int backdoor(int c, int r, int i);
    row_word_t w = row_word(c, r, i / 8);
    bit [129:0] word;
    bit phase = (c == 0) ? dut.g_chan[0].u_cm.phase_q : dut.g_chan[1].u_cm.phase_q;
    if (!w.has_upd && !w.has_walk) return 0;
    if (w.has_upd && w.upd_copy != w.upd) return -1;
    if (w.has_walk && w.walk_copy != w.walk) return -1;
    word = (w.has_upd && (!w.has_walk || w.upd[129] == w.walk[129])) ? w.upd : w.walk;
    if (word[128] != phase) return -1;
    return int'(word[(i%8)*16+:16]);
  endfunction

  // traffic off, walks finished: every counter and list entry against the model
  task automatic quiet_check(string phase);
    bit [31:0] pg;
    bit [31:0] es;
    int bad = 0;
    traffic_on = 0;
    run(LAG + 8);
    while (model_busy(cycle - LAG)) run(1);
    run(LAG + 8);
    for (int c = 0; c < C; c++)
      for (int r = 0; r < ROWS; r++)
        for (int i = 0; i < CNTS; i++)
          if (backdoor(c, r, i) != cm[c][r][i]) begin
            if (bad < 5)
              $display(
                  "ERROR %s: ch%0d row %0d counter %0d is %0d, model %0d",
                  phase,
                  c,
                  r,
                  i,
                  backdoor(
                      c, r, i
                  ),
                  cm[c][r][i]
              );
            bad++;
          end
    check(bad == 0, $sformatf("%s: %0d counters differ", phase, bad));
    for (int c = 0; c < C; c++)
      for (int i = 0; i < HOT; i++) begin
        rd(A_HOT + 10'(c * 32 + i * 8), pg);
        rd(A_HOT + 10'(c * 32 + i * 8 + 4), es);
        if (hot[c][i].vld)
          check(pg == {1'b1, 6'd0, 25'(hot[c][i].page)} && es == hot[c][i].est, $sformatf(
                "%s: hot ch%0d entry %0d reads %h %0d, model %h %0d",
                phase,
                c,
                i,
                pg,
                es,
                hot[c][i].page,
                hot[c][i].est
                ));
        else
          check(pg == 0 && es == 0, $sformatf(
                "%s: hot ch%0d entry %0d reads %h %0d, model empty", phase, c, i, pg, es));
      end
    status();
    traffic_on = 1;
  endtask

  task automatic random_queries(int n);
    for (int q = 0; q < n; q++) begin
      int c = $urandom_range(C - 1);
      int p = ($urandom_range(1) != 0) ? hot_pages[$urandom_range(7)] : pick_page(c);
      query(c, p);
      run($urandom_range(0, 20));
    end
  endtask

  // two pages that share a row-0 counter and no other
  task automatic find_pair();
    int a = $urandom() & 32'h1FF_FFFF;
    int b;
    do begin
      b = $urandom() & 32'h1FF_FFFF;
    end while (!(hash(
        0, a
    ) == hash(
        0, b
    ) && hash(
        1, a
    ) != hash(
        1, b
    ) && hash(
        2, a
    ) != hash(
        2, b
    ) && hash(
        3, a
    ) != hash(
        3, b
    ) && a != b));
    pair_pages = '{a, b};
  endtask

  // A page whose counter word in every row is 2 modulo 8. CM_EST reads
  // nine cycles apart from the start of a walk then read, in some row, the
  // word the walk wrote in the cycle before, which the copy pipeline must
  // forward from the walk RAM.
  function automatic int find_probe();
    int p;
    bit ok;
    do begin
      p  = $urandom() & 32'h1FF_FFFF;
      ok = 1;
      for (int r = 0; r < ROWS; r++) if (((hash(r, p) >> 3) % 8) != 2) ok = 0;
      for (int i = 0; i < 8; i++) if (p == hot_pages[i]) ok = 0;
      if (p == pair_pages[0] || p == pair_pages[1]) ok = 0;
    end while (!ok);
    return p;
  endfunction

  int seed;
  bit [31:0] read_data;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    csr_tel_req = 0;
    csr_tel_we = 0;
    csr_tel_addr = 0;
    csr_tel_wdata = 0;
    csr_tel_strb = 0;
    traffic_on = 0;
    model_on = 0;
    for (int h = 0; h < H; h++) begin
      for (int i = 0; i < 256; i++) begin
        free_at[h][i]  = 0;
        busy_idx[h][i] = 0;
      end
      dc_next_vld[h] = 0;
      for (int w = 0; w < WORDS; w++) begin
        acc[h][w] = 0;
        exp_snap[h][w] = 0;
      end
    end
    for (int k = 0; k < RING; k++) begin
      upd_v[k] = '{0, 0};
      q_inj[k] = '{0, 0};
      snap_at[k] = 0;
      cmd_at[k] = 0;
      dec_at[k] = 0;
      thr_at[k] = 0;
      qchk_at[k] = 0;
      stchk_at[k] = 0;
      for (int h = 0; h < H; h++) hev[k][h] = 0;
    end
    for (int c = 0; c < C; c++) begin
      for (int r = 0; r < ROWS; r++) for (int i = 0; i < CNTS; i++) cm[c][r][i] = 0;
      for (int i = 0; i < HOT; i++) hot[c][i] = '{0, 0, 0};
    end
    thresh_m = 0;
    decay_m = 0;
    decay_left = 0;
    sw_pend = 0;
    exact_ok = 1;
    for (int i = 0; i < 8; i++) hot_pages[i] = $urandom() & 32'h1FF_FFFF;
    hammer_page = hot_pages[0];
    find_pair();
    iss_rate = 0;
    bg_rate = 10;
    page_mode = 0;
    req_rate = 0;
    dc_rate = 0;
    ndc_rate = 0;
    held_rate = 0;
    rst_rate = 2;
    rst_left = '{0, 0, 0, 0};
    hin_port_rst = '0;

    // reset with a counted request on both channels from the first cycle
    // after it; no walk follows the reset, so a halving is taken at once
    iss_rate = 100;
    bg_rate = 0;
    page_mode = 2;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    model_start = cycle;
    walking = 0;
    model_on = 1;
    traffic_on = 1;
    // the first model cycle is the one in which reset ends
    status();
    query(0, pair_pages[0]);
    query(1, pair_pages[1]);
    set_query(0, find_probe());
    command(0, 0, 1);
    for (int n = 0; n < 16; n++) query_again();
    status();
    random_queries(4);
    iss_rate  = 0;
    bg_rate   = 10;
    page_mode = 0;
    run(200);
    quiet_check("after reset");

    // registers
    rd(A_CMD, read_data, 1);
    wr(A_STATUS, 1, 1);
    wr(A_EST, 1, 1);
    rd(10'h018, read_data, 1);
    rd(A_HOST + 10'h02C, read_data, 1);
    rd(A_HOST + 10'h0EC, read_data, 1);
    rd(A_HOT + 10'h040, read_data, 1);
    rd(10'h300, read_data, 1);
    rd(10'h3FC, read_data, 1);
    wr(10'h104, 0, 1);
    wr(A_QUERY, 32'hFFFF_FFFF);
    rd(A_QUERY, read_data);
    check(read_data == 32'h11FF_FFFF, $sformatf("CM_QUERY reads %h", read_data));
    begin
      bit [31:0] rdata;
      bit err;
      int d;
      csr(1, A_DECAY, 32'hA5A5_5A5A, 4'b0101, rdata, err, d);
      check(!err, "strobed write refused");
    end
    rd(A_DECAY, read_data);
    check(read_data == 32'h00A5_005A, $sformatf("CM_DECAY_INT after strobed write reads %h", read_data));
    wr(A_DECAY, 0);
    begin
      bit [31:0] rdata;
      bit err;
      int d;
      // no strobe on byte 0: the command does nothing
      csr(1, A_CMD, 32'h7, 4'b1110, rdata, err, d);
      check(!err, "command without strobe refused");
    end
    wr(A_THRESH, 32'hFFFF_0000 | 24);
    rd(A_THRESH, read_data);
    check(read_data == 24, $sformatf("CM_THRESH reads %h", read_data));

    // random traffic with snapshots and queries
    traffic_on = 1;
    iss_rate = 70;
    req_rate = 40;
    dc_rate = 60;
    ndc_rate = 10;
    held_rate = 20;
    for (int n = 0; n < 6; n++) begin
      run($urandom_range(200, 800));
      random_queries(8);
      snapshot_check("random traffic");
    end
    quiet_check("random traffic");

    // full rate: a request on both channels every cycle
    iss_rate = 100;
    bg_rate  = 0;
    run(500);
    fork
      random_queries(1);
      begin
        run(300);
        bg_rate = 30;
      end
    join
    bg_rate  = 10;
    iss_rate = 70;
    quiet_check("full rate");

    // saturation: a counted request on both channels in every cycle while
    // back-to-back queries, clears, halvings and the decay timer run
    iss_rate = 100;
    bg_rate  = 0;
    run(300);
    for (int n = 0; n < 8; n++) begin
      query(n % 2, hot_pages[$urandom_range(7)]);
      command(1'($urandom_range(1)), n % 3 == 0, n % 3 != 0);
      for (int q = 0; q < 22; q++) query_again();
      status();
      random_queries(2);
    end
    begin
      automatic int timer_before = ops_timer;
      wr(A_DECAY, 250);
      for (int n = 0; n < 10; n++) begin
        query(n % 2, hot_pages[$urandom_range(7)]);
        for (int q = 0; q < 30; q++) query_again();
        status();
      end
      wr(A_DECAY, 0);
      run(LAG + 8);
      check(ops_timer - timer_before >= 4, $sformatf(
            "only %0d halvings from the timer at saturation", ops_timer - timer_before));
    end
    bg_rate  = 10;
    iss_rate = 70;
    quiet_check("saturation");

    // back-to-back updates of one counter and of two pages sharing one
    page_mode = 2;
    iss_rate  = 100;
    run(600);
    iss_rate = 50;
    run(600);
    random_queries(6);
    page_mode = 1;
    iss_rate  = 100;
    run(300);
    page_mode = 0;
    iss_rate  = 70;
    quiet_check("back-to-back");

    // clear and halving during traffic, with refusals while a walk runs
    for (int n = 0; n < 8; n++) begin
      run($urandom_range(50, 400));
      if (n % 2 == 0) wait_idle();
      command(1'($urandom_range(1)), n % 3 == 0, n % 3 != 0);
      run($urandom_range(2, 60));
      random_queries(3);
      command(0, 0, 1);
      status();
      random_queries(2);
      snapshot_check("clear and halving");
    end
    quiet_check("clear and halving");

    // periodic decay under traffic
    wr(A_DECAY, 1500);
    for (int n = 0; n < 10; n++) begin
      run($urandom_range(1000, 2500));
      random_queries(4);
      status();
    end
    wr(A_DECAY, 0);
    quiet_check("decay");
    check(ops_timer >= 2, $sformatf("only %0d halvings from the timer", ops_timer));

    // the timer expiring around the check of a command
    iss_rate = 20;
    for (int n = 2; n < 8; n++) begin
      wait_idle();
      wr(A_DECAY, n);
      command(0, 0, 1);
      wr(A_DECAY, 0);
      random_queries(2);
    end
    iss_rate = 70;
    quiet_check("timer against command");

    // saturation of one page on both channels, then a halving
    command(0, 1, 0);
    page_mode = 1;
    iss_rate  = 100;
    bg_rate   = 0;
    run(66000);
    iss_rate = 90;
    query(0, hammer_page);
    query(1, hammer_page);
    quiet_check("saturation");
    check(model_est(0, hammer_page) == CNT_MAX, "saturation not reached by the model");
    command(0, 0, 1);
    query(0, hammer_page);
    quiet_check("halving after saturation");

    // a halving with no request behind it, so only the operation moves the list
    iss_rate = 0;
    wait_idle();
    command(0, 0, 1);
    quiet_check("halving of the list");
    check(hot[0][0].vld && hot[0][0].est < CNT_MAX / 2, "list not exercised by the halving");

    // snapshot during traffic after everything
    page_mode = 0;
    iss_rate  = 70;
    bg_rate   = 10;
    run(500);
    snapshot_check("final");
    traffic_on = 0;
    run(LAG + 8);

    $display("%0d queries, %0d commands, %0d timer halvings, %0d refusals", queries, ops_sw,
             ops_timer, refusals);
    $display("%0d walks checked against S + 132 + q, longest %0d cycles", walks_checked,
             walk_longest);
    check(walks_checked >= 20, "too few walks checked");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_tel unit test failed");
    $finish;
  end

  initial begin
    #50_000_000;
    $fatal(1, "watchdog");
  end

endmodule
