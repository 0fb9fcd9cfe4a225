module tb_pd_rsp;

  localparam int H = 4;
  localparam int C = 2;
  localparam int WATCHDOG = 200000;
  localparam logic [2:0] SRC_BG = 3'd4;
  localparam int SCRUB_SLOTS = 8;
  localparam int SCRUB_FREE_LAT = 3;

  // an index freed in this cycle is never handed out again in the same cycle, because the
  // tag table is written at once and the dut may still be reading that entry
  localparam int POOL_SPARE = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // dut ports
  logic [    C-1:0] mem_r_vld;
  logic [  C*8-1:0] mem_r_rdid;
  logic [ C*11-1:0] mem_r_rid;
  logic [ C*10-1:0] mem_r_hidx;
  logic [    C-1:0] mem_r_epoch;
  logic [C*512-1:0] mem_r_data;
  logic [    C-1:0] mem_r_poison;
  logic [    C-1:0] mem_r_corr;
  logic [    C-1:0] mem_b_vld;
  logic [ C*11-1:0] mem_b_rid;
  logic [ C*10-1:0] mem_b_hidx;
  logic [    C-1:0] mem_b_epoch;
  logic [    C-1:0] mem_b_err;
  logic [    C-1:0] rsp_rdid_free_vld;
  logic [  C*8-1:0] rsp_rdid_free;
  logic [    C-1:0] rsp_rd_retire_vld;
  logic [  C*3-1:0] rsp_rd_retire_src;
  logic [    H-1:0] map_err_vld;
  logic [  H*8-1:0] map_err_idx;
  logic [  H*2-1:0] map_err_status;
  logic [  H*8-1:0] rsp_dc_idx;
  logic [  H*8-1:0] rsp_ndc_idx;
  logic [ H*16-1:0] hin_dc_tag;
  logic [ H*16-1:0] hin_ndc_tag;
  logic [    H-1:0] rsp_dc_free;
  logic [    H-1:0] rsp_ndc_free;
  logic [    H-1:0] hin_dc_cdt_ok;
  logic [    H-1:0] hin_ndc_cdt_ok;
  logic [    H-1:0] rsp_dc_take;
  logic [    H-1:0] rsp_ndc_take;
  logic [    H-1:0] hin_port_rst;
  logic [    H-1:0] host_ready;
  logic [  H*2-1:0] qos_load;
  logic [    H-1:0] host_ndc_vld;
  logic [ H*16-1:0] host_ndc_tag;
  logic [  H*2-1:0] host_ndc_status;
  logic [    H-1:0] host_dc_vld;
  logic [ H*16-1:0] host_dc_tag;
  logic [H*512-1:0] host_dc_data;
  logic [    H-1:0] host_dc_poison;
  logic [  H*2-1:0] host_dc_load;

  pd_rsp dut (.*);

  // port state of pd_hin: the synchronized reset closes the port at once, hin_port_rst
  // follows a cycle later and holds until the port has nothing outstanding
  logic [H-1:0] rst_cmd;
  logic [H-1:0] port_rst_n;
  logic [H-1:0] port_rst_d;
  assign port_rst_n = ~rst_cmd;
  assign host_ready = port_rst_n & ~hin_port_rst;

  // tracker model of pd_hin: tags by index, credits
  logic [15:0] tag_tbl[H][256];
  for (genvar h = 0; h < H; h++) begin : g_tag
    assign hin_dc_tag[h*16+:16]  = tag_tbl[h][rsp_dc_idx[h*8+:8]];
    assign hin_ndc_tag[h*16+:16] = tag_tbl[h][rsp_ndc_idx[h*8+:8]];
  end

  typedef struct {
    bit           busy;
    bit           is_dc;
    logic [15:0]  tag;
    logic [511:0] data;
    bit           poison;
    logic [1:0]   status;
    int           born;
  } entry_t;

  typedef struct {
    bit           vld;
    logic [15:0]  tag;
    logic [511:0] data;
    bit           poison;
    logic [1:0]   load;
    logic [1:0]   status;
  } expect_t;

  entry_t         ent             [H] [        256];
  int             idx_pool        [H] [          $];
  int             rdid_pool       [C] [          $];
  int             rd_host         [C] [        256];
  int             rd_idx          [C] [        256];
  bit             rd_busy         [C] [        256];
  bit             scrub_busy      [C] [        256];
  int             scrub_due       [C] [        256];
  int             scrub_slot      [C] [        256];
  bit             scrub_slot_busy [C] [SCRUB_SLOTS];
  int             scrub_out       [C];
  int             scrub_sent;
  int             scrub_freed;
  int             dc_cdt          [H];
  int             ndc_cdt         [H];
  int             dc_taken        [H];
  int             dc_seen         [H];
  int             ndc_taken       [H];
  int             ndc_seen        [H];
  expect_t        exp_dc          [H];
  expect_t        exp_ndc         [H];
  int             dc_held         [H];
  int             ndc_held        [H];
  int             dc_held_first   [H];
  int             ndc_held_first  [H];
  int             outstanding     [H];
  logic    [15:0] next_tag        [H];

  // stimulus controls
  int             r_rate;
  int             scrub_rate;
  int             b_rate;
  int             e_rate;
  int             cdt_rate;
  int             read_chan;
  bit             withhold_dc     [H];
  bit             quiet           [H];
  int             host_limit      [H];
  int             dc_lat_max      [H];
  int             cycle;
  int             passed;
  int             failed;
  int             completions;
  int             last_completion;
  int             probe_rd        [H];
  int             probe_wr        [H];

  task automatic fail(string msg);
    failed++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endtask

  function automatic logic [511:0] rand_line();
    logic [511:0] d;
    for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic int pick_host();
    int cand[$];
    for (int h = 0; h < H; h++)
      if (!quiet[h] && idx_pool[h].size() > POOL_SPARE && outstanding[h] < host_limit[h])
        cand.push_back(h);
    if (cand.size() == 0) return -1;
    return cand[$urandom_range(cand.size()-1)];
  endfunction

  function automatic int take_idx(int h, bit is_dc, logic [511:0] data, bit poison,
                                  logic [1:0] status);
    int idx = idx_pool[h].pop_front();
    ent[h][idx].busy = 1;
    ent[h][idx].is_dc = is_dc;
    ent[h][idx].tag = next_tag[h];
    ent[h][idx].data = data;
    ent[h][idx].poison = poison;
    ent[h][idx].status = status;
    ent[h][idx].born = cycle;
    tag_tbl[h][idx] = next_tag[h];
    next_tag[h] = next_tag[h] + 16'd1;
    outstanding[h]++;
    return idx;
  endfunction

  // one clock of model, checks and stimulus
  // variables of the clocked block are static, so none is declared with an initializer
  int           index;
  int           id;
  int           host;
  logic [511:0] line_data;
  bit           p;
  bit           write_error;
  logic [  1:0] st;

  always @(posedge clk) begin
    if (!rst_n) begin
      hin_port_rst <= '0;
    end else begin
      cycle++;

      // port exit sees the tracker as it was before this cycle's frees
      for (host = 0; host < H; host++)
        port_rst_d[host] = !port_rst_n[host] || (hin_port_rst[host] && outstanding[host] != 0);

      // a completion freed last cycle leaves exactly when its port is ready
      for (host = 0; host < H; host++) begin
        if (host_dc_vld[host]) begin
          dc_seen[host]++;
          check(exp_dc[host].vld, $sformatf("host %0d data completion with nothing freed", host));
          check(host_ready[host], $sformatf("host %0d data completion while in reset", host));
          check(host_dc_tag[host*16+:16] == exp_dc[host].tag, $sformatf(
                "host %0d data tag %h, expected %h", host, host_dc_tag[host*16+:16], exp_dc[host].tag));
          check(host_dc_data[host*512+:512] == exp_dc[host].data, $sformatf("host %0d data mismatch", host));
          check(host_dc_poison[host] == exp_dc[host].poison, $sformatf("host %0d poison mismatch", host));
          check(host_dc_load[host*2+:2] == exp_dc[host].load, $sformatf("host %0d load mismatch", host));
          check(dc_seen[host] <= dc_taken[host], $sformatf("host %0d data completion without credit", host));
          completions++;
          last_completion = cycle;
        end else if (exp_dc[host].vld) begin
          check(!host_ready[host], $sformatf("host %0d data completion %h lost", host, exp_dc[host].tag));
          dc_held[host]++;
          if (!hin_port_rst[host]) dc_held_first[host]++;
        end
        if (host_ndc_vld[host]) begin
          ndc_seen[host]++;
          check(exp_ndc[host].vld, $sformatf("host %0d no-data completion with nothing freed", host));
          check(host_ready[host], $sformatf("host %0d no-data completion while in reset", host));
          check(host_ndc_tag[host*16+:16] == exp_ndc[host].tag, $sformatf(
                "host %0d no-data tag %h, expected %h", host, host_ndc_tag[host*16+:16], exp_ndc[host].tag));
          check(host_ndc_status[host*2+:2] == exp_ndc[host].status, $sformatf(
                "host %0d status mismatch", host));
          check(ndc_seen[host] <= ndc_taken[host], $sformatf(
                "host %0d no-data completion without credit", host));
          completions++;
          last_completion = cycle;
        end else if (exp_ndc[host].vld) begin
          check(!host_ready[host], $sformatf("host %0d no-data %h lost", host, exp_ndc[host].tag));
          ndc_held[host]++;
          if (!hin_port_rst[host]) ndc_held_first[host]++;
        end
        exp_dc[host].vld  = 0;
        exp_ndc[host].vld = 0;
      end

      // tracker frees this cycle
      for (host = 0; host < H; host++) begin
        if (rsp_dc_free[host]) begin
          index = rsp_dc_idx[host*8+:8];
          check(ent[host][index].busy && ent[host][index].is_dc, $sformatf(
                "host %0d frees idle data index %0d", host, index));
          exp_dc[host] = '{
              1,
              ent[host][index].tag,
              ent[host][index].data,
              ent[host][index].poison,
              qos_load[host*2+:2],
              2'd0
          };
          if (!hin_port_rst[host] && cycle - ent[host][index].born > dc_lat_max[host])
            dc_lat_max[host] = cycle - ent[host][index].born;
          ent[host][index].busy = 0;
          idx_pool[host].push_back(index);
          outstanding[host]--;
        end
        if (rsp_ndc_free[host]) begin
          index = rsp_ndc_idx[host*8+:8];
          check(ent[host][index].busy && !ent[host][index].is_dc, $sformatf(
                "host %0d frees idle no-data index %0d", host, index));
          exp_ndc[host] = '{1, ent[host][index].tag, '0, 0, 2'd0, ent[host][index].status};
          ent[host][index].busy = 0;
          idx_pool[host].push_back(index);
          outstanding[host]--;
        end
      end

      // read id release goes with the data completion, or a fixed time after a scrub return
      for (int c = 0; c < C; c++) begin
        check(rsp_rdid_free_vld[c] == rsp_rd_retire_vld[c], "read id and cap release differ");
        if (rsp_rdid_free_vld[c]) begin
          id = rsp_rdid_free[c*8+:8];
          if (scrub_busy[c][id]) begin
            check(rsp_rd_retire_src[c*3+:3] == SRC_BG, $sformatf(
                  "scrub read id %0d retired as source %0d", id, rsp_rd_retire_src[c*3+:3]));
            check(cycle == scrub_due[c][id], $sformatf(
                  "scrub read id %0d freed %0d cycles late", id, cycle - scrub_due[c][id]));
            scrub_busy[c][id] = 0;
            scrub_slot_busy[c][scrub_slot[c][id]] = 0;
            scrub_out[c]--;
            scrub_freed++;
          end else begin
            host = rd_host[c][id];
            check(rd_busy[c][id], $sformatf("channel %0d frees idle read id %0d", c, id));
            check(rsp_rd_retire_src[c*3+:3] == 3'(host), "cap release for the wrong source");
            check(rsp_dc_free[host] && rsp_dc_idx[host*8+:8] == 8'(rd_idx[c][id]),
                  "read id freed apart from its tracker index");
            rd_busy[c][id] = 0;
          end
          rdid_pool[c].push_back(id);
        end
        for (int i = 0; i < 256; i++)
        if (scrub_busy[c][i] && cycle > scrub_due[c][i])
          fail($sformatf("channel %0d scrub read id %0d not freed", c, i));
      end

      // credits inside pd_hin
      for (host = 0; host < H; host++) begin
        if (rsp_dc_take[host]) begin
          check(dc_cdt[host] > 0, $sformatf("host %0d data credit taken at zero", host));
          dc_cdt[host]--;
          dc_taken[host]++;
        end
        if (rsp_ndc_take[host]) begin
          check(ndc_cdt[host] > 0, $sformatf("host %0d no-data credit taken at zero", host));
          ndc_cdt[host]--;
          ndc_taken[host]++;
        end
        if (port_rst_d[host]) begin
          dc_cdt[host]  = 0;
          ndc_cdt[host] = 0;
        end else if (host_ready[host]) begin
          if (!withhold_dc[host] && $urandom_range(99) < cdt_rate) dc_cdt[host] += $urandom_range(3);
          if ($urandom_range(99) < cdt_rate) ndc_cdt[host] += $urandom_range(3);
          if (dc_cdt[host] > 255) dc_cdt[host] = 255;
          if (ndc_cdt[host] > 255) ndc_cdt[host] = 255;
        end
        hin_dc_cdt_ok[host]  <= dc_cdt[host] != 0;
        hin_ndc_cdt_ok[host] <= ndc_cdt[host] != 0;
        hin_port_rst[host]   <= port_rst_d[host];
        qos_load[host*2+:2]  <= 2'($urandom);
      end

      // returns from memory
      for (int c = 0; c < C; c++) begin
        mem_r_vld[c] <= 1'b0;
        mem_b_vld[c] <= 1'b0;
        mem_r_hidx[c*10+:10] <= 10'($urandom);
        mem_r_epoch[c] <= 1'($urandom);
        mem_r_corr[c] <= 1'($urandom);
        mem_b_hidx[c*10+:10] <= 10'($urandom);
        mem_b_epoch[c] <= 1'($urandom);
        host = pick_host();
        index = -1;
        for (int s = SCRUB_SLOTS - 1; s >= 0; s--) if (!scrub_slot_busy[c][s]) index = s;
        if (c == 0 && probe_rd[0] + probe_rd[1] + probe_rd[2] + probe_rd[3] != 0 &&
            rdid_pool[c].size() != 0) begin
          // one read of a probed host
          for (int k = 0; k < H; k++) if (probe_rd[k] != 0) host = k;
          probe_rd[host] = 0;
          id = rdid_pool[c].pop_front();
          line_data = rand_line();
          index = take_idx(host, 1, line_data, 0, 2'd0);
          rd_busy[c][id] = 1;
          rd_host[c][id] = host;
          rd_idx[c][id] = index;
          mem_r_vld[c] <= 1'b1;
          mem_r_rdid[c*8+:8] <= 8'(id);
          mem_r_rid[c*11+:11] <= {1'b0, 2'(host), 8'(index)};
          mem_r_data[c*512+:512] <= line_data;
          mem_r_poison[c] <= 1'b0;
        end else if ($urandom_range(99) < scrub_rate && index >= 0 && rdid_pool[c].size() != 0) begin
          // scrub read: background request id with index bit 7 set and its slot below
          id = rdid_pool[c].pop_front();
          scrub_busy[c][id] = 1;
          scrub_due[c][id] = cycle + 1 + SCRUB_FREE_LAT;
          scrub_slot[c][id] = index;
          scrub_slot_busy[c][index] = 1;
          scrub_out[c]++;
          scrub_sent++;
          mem_r_vld[c] <= 1'b1;
          mem_r_rdid[c*8+:8] <= 8'(id);
          mem_r_rid[c*11+:11] <= {SRC_BG, 5'b10000, 3'(index)};
          mem_r_data[c*512+:512] <= rand_line();
          mem_r_poison[c] <= 1'($urandom);
        end else if ($urandom_range(
                99
            ) < r_rate && host >= 0 && rdid_pool[c].size() != 0 && (read_chan < 0 || read_chan == c)) begin
          id = rdid_pool[c].pop_front();
          line_data = rand_line();
          p = ($urandom_range(7) == 0);
          index = take_idx(host, 1, line_data, p, 2'd0);
          rd_busy[c][id] = 1;
          rd_host[c][id] = host;
          rd_idx[c][id] = index;
          mem_r_vld[c] <= 1'b1;
          mem_r_rdid[c*8+:8] <= 8'(id);
          mem_r_rid[c*11+:11] <= {1'b0, 2'(host), 8'(index)};
          mem_r_data[c*512+:512] <= line_data;
          mem_r_poison[c] <= p;
        end
        host = pick_host();
        if (c == 0 && probe_wr[0] + probe_wr[1] + probe_wr[2] + probe_wr[3] != 0) begin
          // one write response of a probed host
          for (int k = 0; k < H; k++) if (probe_wr[k] != 0) host = k;
          probe_wr[host] = 0;
          index = take_idx(host, 0, '0, 0, 2'd0);
          mem_b_vld[c] <= 1'b1;
          mem_b_rid[c*11+:11] <= {1'b0, 2'(host), 8'(index)};
          mem_b_err[c] <= 1'b0;
        end else if ($urandom_range(99) < b_rate && host >= 0) begin
          write_error = ($urandom_range(7) == 0);
          index = take_idx(host, 0, '0, 0, write_error ? 2'd1 : 2'd0);
          mem_b_vld[c] <= 1'b1;
          mem_b_rid[c*11+:11] <= {1'b0, 2'(host), 8'(index)};
          mem_b_err[c] <= write_error;
        end
      end
      for (host = 0; host < H; host++) begin
        map_err_vld[host] <= 1'b0;
        if ($urandom_range(
                99
            ) < e_rate && !quiet[host] && idx_pool[host].size() > POOL_SPARE &&
                outstanding[host] < host_limit[host]) begin
          st  = $urandom_range(1) != 0 ? 2'd1 : 2'd2;
          index = take_idx(host, 0, '0, 0, st);
          map_err_vld[host] <= 1'b1;
          map_err_idx[host*8+:8] <= 8'(index);
          map_err_status[host*2+:2] <= st;
        end
      end

      if (cycle > WATCHDOG) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
      end
    end
  end

  task automatic set_rates(int r, int b, int e, int cdt);
    r_rate   = r;
    b_rate   = b;
    e_rate   = e;
    cdt_rate = cdt;
  endtask

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic drain(string phase, int limit);
    int t0 = cycle;
    set_rates(0, 0, 0, 100);
    scrub_rate = 0;
    for (int h = 0; h < H; h++) withhold_dc[h] = 0;
    while (cycle - t0 < limit) begin
      int total = 0;
      for (int h = 0; h < H; h++) total += outstanding[h];
      if (total == 0) break;
      @(posedge clk);
    end
    run(4);
    for (int h = 0; h < H; h++)
      check(outstanding[h] == 0, $sformatf(
            "%s: host %0d left %0d requests", phase, h, outstanding[h]));
    check(scrub_out[0] == 0 && scrub_out[1] == 0 && scrub_freed == scrub_sent, $sformatf(
          "%s: %0d scrub reads sent, %0d freed", phase, scrub_sent, scrub_freed));
    for (int c = 0; c < C; c++)
      check(rdid_pool[c].size() == 256, $sformatf(
            "%s: channel %0d holds %0d read ids", phase, c, 256 - rdid_pool[c].size()));
  endtask

  // one request alone, to time each path
  task automatic latency_probe();
    int t_in;
    int t_out;
    set_rates(0, 0, 0, 100);
    run(20);
    quiet  = '{0, 1, 1, 1};
    r_rate = 100;
    @(posedge clk);
    r_rate = 0;
    wait (mem_r_vld != 0);
    t_in = cycle;
    wait (host_dc_vld[0]);
    t_out = cycle;
    check(t_out - t_in == 4, $sformatf(
          "data completion %0d cycles after mem_r_vld, expected 4", t_out - t_in));
    $display("data completion latency %0d cycles from mem_r_vld", t_out - t_in);
    run(10);
    b_rate = 100;
    @(posedge clk);
    b_rate = 0;
    wait (mem_b_vld != 0);
    t_in = cycle;
    wait (host_ndc_vld[0]);
    t_out = cycle;
    check(t_out - t_in == 3, $sformatf(
          "no-data completion %0d cycles after mem_b_vld, expected 3", t_out - t_in));
    run(10);
    quiet = '{0, 0, 0, 0};
  endtask

  // one completion of a quiet host, its port reset starting at an offset from the cycle the
  // completion would leave: three cycles after the credit is taken for a data completion,
  // three cycles after the write response for a no-data completion
  task automatic reset_offsets(bit is_dc);
    set_rates(50, 25, 5, 60);
    scrub_rate = 5;
    for (int offset = -2; offset <= 2; offset++) begin
      for (int h = 0; h < H; h++) begin
        int seen0;
        int first0;
        quiet[h] = 1;
        while (outstanding[h] != 0) @(posedge clk);
        dc_cdt[h]  = 255;
        ndc_cdt[h] = 255;
        run(2);
        seen0  = is_dc ? dc_seen[h] : ndc_seen[h];
        first0 = is_dc ? dc_held_first[h] : ndc_held_first[h];
        if (is_dc) begin
          probe_rd[h] = 1;
          do @(posedge clk); while (!rsp_dc_take[h]);
        end else begin
          probe_wr[h] = 1;
          do @(posedge clk); while (!(mem_b_vld[0] && mem_b_rid[8+:3] == 3'(h)));
        end
        repeat (offset + 2) @(posedge clk);
        rst_cmd[h] <= 1'b1;
        run(8);
        check((is_dc ? dc_seen[h] : ndc_seen[h]) - seen0 == int'(offset > 0), $sformatf(
              "%s completion of host %0d, reset at offset %0d: %0d presented",
              is_dc ? "data" : "no-data",
              h,
              offset,
              (is_dc ? dc_seen[h] : ndc_seen[h]) - seen0
              ));
        if (offset == 0)
          check((is_dc ? dc_held_first[h] : ndc_held_first[h]) - first0 == 1, $sformatf(
                "host %0d: completion not held back in the first cycle of the reset", h));
        check(outstanding[h] == 0, $sformatf(
              "host %0d: %0d requests not retired in the reset", h, outstanding[h]));
        rst_cmd[h] <= 1'b0;
        while (!host_ready[h]) @(posedge clk);
        quiet[h] = 0;
        run($urandom_range(5, 30));
      end
    end
  endtask

  // A completion that waits only for its credit when the port reset starts in cycle T
  // retires in T + 4 (data) or T + 3 (no-data): dropped in T + 2, one cycle after
  // hin_port_rst rises.
  task automatic reset_drain_timing(bit is_dc);
    int h;
    int t_rst;
    int t_free;
    int n;
    set_rates(0, 0, 0, 100);
    scrub_rate = 0;
    h = $urandom_range(H - 1);
    quiet[h] = 1;
    while (outstanding[h] != 0) @(posedge clk);
    run(4);
    withhold_dc[h] = 1;
    dc_cdt[h] = 0;
    ndc_cdt[h] = 0;
    cdt_rate = 0;
    if (is_dc) probe_rd[h] = 1;
    else probe_wr[h] = 1;
    run(12);
    check(outstanding[h] == 1, $sformatf("host %0d: no completion waits for its credit", h));
    rst_cmd[h] <= 1'b1;
    @(posedge clk);
    t_rst = cycle;
    rst_cmd[h] <= 1'b0;
    t_free = -1;
    n = 0;
    while (t_free < 0 && n < 20) begin
      @(posedge clk);
      if (is_dc ? rsp_dc_free[h] : rsp_ndc_free[h]) t_free = cycle;
      n++;
    end
    check(t_free - t_rst == (is_dc ? 4 : 3), $sformatf(
          "host %0d: %s completion retired %0d cycles after the port reset began",
          h,
          is_dc ? "data" : "no-data",
          t_free - t_rst
          ));
    while (!host_ready[h]) @(posedge clk);
    withhold_dc[h] = 0;
    quiet[h] = 0;
  endtask

  // One host alone builds a long list on one channel while it withholds its credits, then
  // gets them all: that buffer must send to it in every cycle until the list is empty.
  task automatic one_host_burst(int h, int c, int n);
    int run_len;
    int sent;
    set_rates(0, 0, 0, 100);
    scrub_rate = 0;
    for (int k = 0; k < H; k++) quiet[k] = (k != h);
    while (outstanding[h] != 0) @(posedge clk);
    withhold_dc[h] = 1;
    dc_cdt[h] = 0;
    read_chan = c;
    r_rate = 100;
    while (outstanding[h] < n) @(posedge clk);
    r_rate = 0;
    run(8);
    sent = dc_seen[h];
    dc_cdt[h] = 255;
    while (!host_dc_vld[h]) @(posedge clk);
    run_len = 0;
    while (host_dc_vld[h]) begin
      run_len++;
      @(posedge clk);
    end
    check(run_len == dc_seen[h] - sent && dc_seen[h] - sent >= n, $sformatf(
          "host %0d on channel %0d: %0d completions, %0d of them back to back",
          h,
          c,
          dc_seen[h] - sent,
          run_len
          ));
    $display("host %0d on channel %0d: %0d data completions back to back", h, c, run_len);
    read_chan = -1;
    withhold_dc[h] = 0;
    for (int k = 0; k < H; k++) quiet[k] = 0;
  endtask

  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    mem_r_vld = '0;
    mem_b_vld = '0;
    map_err_vld = '0;
    rst_cmd = '0;
    hin_dc_cdt_ok = '0;
    hin_ndc_cdt_ok = '0;
    qos_load = '0;
    mem_r_rdid = '0;
    mem_r_rid = '0;
    mem_r_data = '0;
    mem_r_poison = '0;
    mem_b_rid = '0;
    mem_b_err = '0;
    map_err_idx = '0;
    map_err_status = '0;
    for (int h = 0; h < H; h++) begin
      for (int i = 0; i < 256; i++) begin
        idx_pool[h].push_back(i);
        ent[h][i].busy = 0;
        tag_tbl[h][i]  = '0;
      end
      dc_cdt[h] = 0;
      ndc_cdt[h] = 0;
      withhold_dc[h] = 0;
      quiet[h] = 0;
      host_limit[h] = 256;
      next_tag[h] = 16'(h * 16'h4000);
      exp_dc[h].vld = 0;
      exp_ndc[h].vld = 0;
      dc_held[h] = 0;
      ndc_held[h] = 0;
      dc_held_first[h] = 0;
      ndc_held_first[h] = 0;
      probe_rd[h] = 0;
      probe_wr[h] = 0;
    end
    for (int c = 0; c < C; c++) begin
      for (int i = 0; i < 256; i++) begin
        rdid_pool[c].push_back(i);
        rd_busy[c][i] = 0;
        scrub_busy[c][i] = 0;
      end
      for (int s = 0; s < SCRUB_SLOTS; s++) scrub_slot_busy[c][s] = 0;
      scrub_out[c] = 0;
    end
    scrub_rate = 0;
    read_chan = -1;
    set_rates(0, 0, 0, 0);
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    // idle latency of each path
    latency_probe();

    // random traffic with credit gaps, scrub reads among the returns
    set_rates(60, 30, 10, 40);
    scrub_rate = 10;
    run(6000);
    drain("random", 5000);
    check(scrub_sent > 500, $sformatf("random: only %0d scrub reads", scrub_sent));

    // one host withholds data credits, the others keep their latency
    for (int h = 0; h < H; h++) dc_lat_max[h] = 0;
    withhold_dc[3] = 1;
    host_limit[3]  = 64;
    set_rates(50, 20, 5, 100);
    scrub_rate = 5;
    run(6000);
    for (int h = 0; h < 3; h++)
      check(dc_lat_max[h] <= 12, $sformatf(
            "host %0d read latency %0d while host 3 withholds", h, dc_lat_max[h]));
    $display("max data completion latency with host 3 withholding: %0d %0d %0d", dc_lat_max[0],
             dc_lat_max[1], dc_lat_max[2]);
    check(outstanding[3] > 0, "host 3 withheld credits but holds nothing");
    host_limit[3] = 256;
    drain("withhold", 2000);

    // port resets in mid-traffic
    set_rates(60, 30, 10, 50);
    scrub_rate = 5;
    for (int round = 0; round < 12; round++) begin
      // a static variable of the initial block, so assigned apart from its declaration
      int h;
      h = $urandom_range(H - 1);
      run($urandom_range(50, 300));
      rst_cmd[h] <= 1'b1;
      run($urandom_range(5, 40));
      quiet[h] = 1;
      while (outstanding[h] != 0) @(posedge clk);
      run($urandom_range(1, 20));
      rst_cmd[h] <= 1'b0;
      while (!host_ready[h]) @(posedge clk);
      quiet[h] = 0;
    end
    drain("port reset", 5000);

    // one host back to back from one buffer
    one_host_burst($urandom_range(H - 1), 0, 150);
    one_host_burst($urandom_range(H - 1), 1, 40);
    drain("back to back", 2000);

    // drain timing of a completion held by its credit
    reset_drain_timing(1);
    reset_drain_timing(0);

    // port reset from 2 cycles before to 2 cycles after a completion, the other hosts busy
    reset_offsets(0);
    reset_offsets(1);
    drain("port reset offsets", 5000);

    // both channels at full rate with every credit given
    begin
      int t0;
      int n0;
      set_rates(100, 0, 0, 100);
      for (int h = 0; h < H; h++) dc_cdt[h] = 255;
      n0 = completions;
      t0 = cycle;
      run(3000);
      set_rates(0, 0, 0, 100);
      drain("full rate", 2000);
      check(completions - n0 == 6000, $sformatf("full rate: %0d completions", completions - n0));
      check(last_completion - t0 <= 3000 + 20, $sformatf(
            "full rate: 6000 completions took %0d cycles", last_completion - t0));
      $display("full rate: %0d data completions in %0d cycles", completions - n0,
               last_completion - t0);
    end

    // scrub reads take return slots at full rate; every host read still completes at once
    begin
      int t0;
      int n0;
      int s0;
      set_rates(100, 0, 0, 100);
      scrub_rate = 20;
      for (int h = 0; h < H; h++) dc_cdt[h] = 255;
      n0 = completions;
      s0 = scrub_sent;
      t0 = cycle;
      run(3000);
      drain("full rate with scrub", 2000);
      check(completions - n0 + scrub_sent - s0 == 6000 && scrub_sent - s0 > 600, $sformatf(
            "full rate with scrub: %0d completions and %0d scrub reads",
            completions - n0,
            scrub_sent - s0
            ));
      check(last_completion - t0 <= 3000 + 20, $sformatf(
            "full rate with scrub: completions took %0d cycles", last_completion - t0));
      $display("full rate with scrub: %0d data completions and %0d scrub reads in %0d cycles",
               completions - n0, scrub_sent - s0, last_completion - t0);
    end

    for (int h = 0; h < H; h++)
      $display(
          "host %0d held back %0d %0d, first cycle %0d %0d",
          h,
          dc_held[h],
          ndc_held[h],
          dc_held_first[h],
          ndc_held_first[h]
      );
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_rsp unit test failed");
    $finish;
  end

endmodule
