module tb_pd_bg;

  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int LINE_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W;
  localparam int LINES = 1 << LINE_W;
  localparam int LOW_W = LINE_W - 1;
  localparam int LDW = PD_LD_W;
  localparam int RID_W = PD_RID_W;
  localparam int BUF_DEPTH = PD_QBUF_BG_DEPTH;
  localparam longint SAN_WATCHDOG = 12_000_000;

  // register offsets and read timing of the unit
  localparam logic [7:0] REG_STATUS = 8'h00;
  localparam logic [7:0] REG_SENT = 8'h04;
  localparam logic [7:0] REG_ACKED = 8'h08;
  localparam logic [7:0] REG_ERR = 8'h0C;
  localparam int DONE_LAT = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                rcfg_san_vld;
  logic [PD_BLK_W-1:0] rcfg_san_block;
  logic                rcfg_epoch;
  logic                bg_san_busy;
  logic                bg_san_done;
  logic                bg_req_vld;
  logic                bg_req_chan;
  logic [     LDW-1:0] bg_req_desc;
  logic                qos_bg_pop;
  logic [         1:0] mem_b_vld;
  logic [ 2*RID_W-1:0] mem_b_rid;
  logic [         1:0] mem_b_err;
  logic                csr_bg_req;
  logic                csr_bg_we;
  logic [         7:0] csr_bg_addr;
  logic [        31:0] csr_bg_wdata;
  logic [         3:0] csr_bg_strb;
  logic                bg_csr_done;
  logic [        31:0] bg_csr_rdata;
  logic                bg_csr_err;

  pd_bg u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .rcfg_san_vld  (rcfg_san_vld),
      .rcfg_san_block(rcfg_san_block),
      .rcfg_epoch    (rcfg_epoch),
      .bg_san_busy   (bg_san_busy),
      .bg_san_done   (bg_san_done),
      .bg_req_vld    (bg_req_vld),
      .bg_req_chan   (bg_req_chan),
      .bg_req_desc   (bg_req_desc),
      .qos_bg_pop    (qos_bg_pop),
      .mem_b_vld     (mem_b_vld),
      .mem_b_rid     (mem_b_rid),
      .mem_b_err     (mem_b_err),
      .csr_bg_req    (csr_bg_req),
      .csr_bg_we     (csr_bg_we),
      .csr_bg_addr   (csr_bg_addr),
      .csr_bg_wdata  (csr_bg_wdata),
      .csr_bg_strb   (csr_bg_strb),
      .bg_csr_done   (bg_csr_done),
      .bg_csr_rdata  (bg_csr_rdata),
      .bg_csr_err    (bg_csr_err)
  );

  typedef struct {
    logic [RID_W-1:0] rid;
    longint           due;
  } write_t;

  typedef struct {
    bit          vld;
    bit          err;
    logic [31:0] data;
  } answer_t;

  // pd_qos stand-in: per-channel lists, grants, caps
  logic    [LDW-1:0] buf_list        [    2] [$];
  write_t            mem_list        [    2] [$];
  int                outstanding     [    2];
  int                buf_peak;

  // memory check and model state
  bit                seen            [LINES];
  longint            cycle;
  int                passed;
  int                failed;
  bit                in_san;
  longint            start_cycle;
  longint            last_b_cycle;
  logic    [   10:0] block;
  int                gran;
  int                sent;
  int                granted;
  int                b_count;
  int                done_count;
  logic              epoch_prev;
  logic    [   21:0] acked_model;
  int                ack_prev;
  int                err_prev;
  int                err_model;
  logic    [   10:0] err_block_model;
  answer_t           answer;
  int                reg_reads       [    4];

  // knobs, written by the test program only
  int                gnt_rate;
  int                cap;
  int                lat_min;
  int                lat_max;
  int                err_rate;
  int                foreign_rate;
  int                csr_rate;
  int                write_rate;
  int                epoch_rate;
  bit                pause;
  bit                start_req;
  logic    [   10:0] start_block;
  int                start_gran;

  task automatic fail(string msg);
    failed++;
    if (failed < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // the message is formed only on a failure, because most checks run every cycle
  `define CHECK(ok, msg) if (ok) passed++; else fail(msg)

  task automatic check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endtask

  // pool line offset of a channel line at a channel granularity
  function automatic int pool_offset(logic chan, logic [LOW_W-1:0] low, int g);
    int p = 2 + g;
    int upper = int'(low) >> p;
    int lower = int'(low) & ((1 << p) - 1);
    return (upper << (p + 1)) | (int'(chan) << p) | lower;
  endfunction

  function automatic logic [LDW-1:0] expected_desc(logic [30:0] cline, logic epoch);
    logic [LDW-1:0] d = '0;
    d[PD_LD_IDX_LSB+:8] = 8'h00;
    d[PD_LD_SRC_LSB+:PD_SRC_W] = PD_SRC_BG;
    d[PD_LD_OP_LSB+:3] = PD_LOP_SAN_WR;
    d[PD_LD_CLINE_LSB+:PD_CLINE_W] = cline;
    d[PD_LD_EPOCH] = epoch;
    return d;
  endfunction

  function automatic logic [RID_W-1:0] foreign_rid();
    logic [RID_W-1:0] r;
    r[7:0] = 8'($urandom);
    if ($urandom_range(0, 3) == 0) begin
      r[10:8] = PD_SRC_BG;
      r[7] = 1'b1;
    end else begin
      r[10:8] = 3'($urandom_range(0, 3));
    end
    return r;
  endfunction

  function automatic answer_t register_read(logic [7:0] addr);
    answer_t a;
    a.vld  = 1'b1;
    a.err  = 1'b0;
    a.data = 32'd0;
    case (addr)
      REG_STATUS: a.data = {5'd0, block, 15'd0, model_busy()};
      REG_SENT: a.data = 32'(sent);
      REG_ACKED: a.data = 32'(acked_model);
      REG_ERR: a.data = {5'd0, err_block_model, 16'(err_model)};
      default: a.err = 1'b1;
    endcase
    return a;
  endfunction

  function automatic bit model_busy();
    bit finished = last_b_cycle >= 0 && cycle >= last_b_cycle + DONE_LAT;
    return in_san && cycle > start_cycle && !finished;
  endfunction

  task automatic reset_model();
    for (int c = 0; c < 2; c++) begin
      buf_list[c].delete();
      mem_list[c].delete();
      outstanding[c] = 0;
    end
    in_san = 0;
    last_b_cycle = -1;
    sent = 0;
    granted = 0;
    b_count = 0;
    block = '0;
    acked_model = '0;
    ack_prev = 0;
    err_prev = 0;
    err_model = 0;
    err_block_model = '0;
    answer.vld = 0;
    rcfg_san_vld <= 1'b0;
    qos_bg_pop <= 1'b0;
    mem_b_vld <= 2'b00;
    csr_bg_req <= 1'b0;
  endtask

  // variables of the clocked block
  int                 pick;
  int                 chan;
  int                 due_count;
  int                 off;
  int                 ack_now;
  int                 err_now;
  bit                 start_now;
  bit                 clear_now;
  logic   [  LDW-1:0] desc;
  logic   [     30:0] cline;
  write_t             w;
  logic   [RID_W-1:0] rid;
  logic   [      7:0] addr;
  bit                 we;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
    end else begin
      cycle++;

      // register answer of the last request
      if (answer.vld) begin
        `CHECK(bg_csr_done, "register access not answered in the next cycle");
        `CHECK(bg_csr_err == answer.err, $sformatf(
               "register error %0d, expected %0d", bg_csr_err, answer.err));
        `CHECK(bg_csr_rdata == answer.data, $sformatf(
               "register data 0x%08x, expected 0x%08x", bg_csr_rdata, answer.data));
      end else begin
        `CHECK(!bg_csr_done, "register answer with no request");
      end
      answer.vld = 0;

      // busy and done against the last write response
      `CHECK(bg_san_busy == model_busy(), $sformatf(
             "busy %0d, expected %0d", bg_san_busy, model_busy()));
      if (in_san && last_b_cycle >= 0 && cycle == last_b_cycle + DONE_LAT) begin
        `CHECK(bg_san_done, "done not pulsed after the last write response");
        done_count++;
        in_san = 0;
      end else begin
        `CHECK(!bg_san_done, "done out of place");
      end

      // the request sent this cycle lands in the buffer unless a grant frees room first
      if (bg_req_vld) begin
        `CHECK(in_san && model_busy(), "zero write while not sanitizing");
        `CHECK(buf_list[0].size() + buf_list[1].size() < BUF_DEPTH, $sformatf(
               "push into a full background buffer (%0d entries)",
               buf_list[0].size() + buf_list[1].size()
               ));
        desc  = bg_req_desc;
        cline = desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
        `CHECK(cline[30:LOW_W] == block, $sformatf(
               "zero write to block %0d, expected %0d", cline[30:LOW_W], block));
        `CHECK(desc == expected_desc(cline, epoch_prev), $sformatf(
               "descriptor 0x%0x, expected 0x%0x", desc, expected_desc(cline, epoch_prev)));
        sent++;
      end

      // register request seen by the unit this cycle
      if (csr_bg_req) begin
        answer = register_read(csr_bg_addr);
        if (csr_bg_we) begin
          answer.err  = (csr_bg_addr != REG_ERR);
          answer.data = 32'd0;
        end else if (!answer.err) begin
          reg_reads[csr_bg_addr[3:2]]++;
        end
      end

      // write responses of this cycle: acknowledged lines and errors count two cycles later
      ack_now = 0;
      err_now = 0;
      for (int c = 0; c < 2; c++) begin
        rid = mem_b_rid[c*RID_W+:RID_W];
        if (mem_b_vld[c] && rid[10:8] == PD_SRC_BG && !rid[7]) begin
          ack_now++;
          err_now += int'(mem_b_err[c]);
        end
      end
      start_now   = rcfg_san_vld && !model_busy();
      clear_now   = csr_bg_req && csr_bg_we && (csr_bg_addr == REG_ERR);
      acked_model = start_now ? 22'd0 : acked_model + 22'(ack_prev);
      err_model   = (clear_now ? 0 : err_model) + err_prev;
      if (err_model > 16'hFFFF) err_model = 16'hFFFF;
      if (err_prev != 0) err_block_model = block;
      ack_prev = ack_now;
      err_prev = err_now;
      if (ack_now != 0) begin
        b_count += ack_now;
        if (b_count == LINES) last_b_cycle = cycle;
      end
      if (start_now) begin
        in_san = 1;
        start_cycle = cycle;
        last_b_cycle = -1;
        block = rcfg_san_block;
        sent = 0;
        granted = 0;
        b_count = 0;
        acked_model = '0;
        for (int i = 0; i < LINES; i++) seen[i] = 0;
      end

      // grant one entry of the background buffer, popped in the next cycle
      qos_bg_pop <= 1'b0;
      if (!pause && $urandom_range(0, 99) < gnt_rate) begin
        chan = $urandom_range(0, 1);
        if (buf_list[chan].size() == 0 || outstanding[chan] >= cap) chan = 1 - chan;
        if (buf_list[chan].size() != 0 && outstanding[chan] < cap) begin
          desc  = buf_list[chan].pop_front();
          cline = desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
          off   = pool_offset(chan[0], cline[LOW_W-1:0], gran);
          `CHECK(!seen[off], $sformatf("pool line offset 0x%0x written twice", off));
          seen[off] = 1;
          granted++;
          outstanding[chan]++;
          w.rid = desc[PD_LD_RID_LSB+:RID_W];
          w.due = cycle + $urandom_range(lat_min, lat_max);
          mem_list[chan].push_back(w);
          qos_bg_pop <= 1'b1;
        end
      end
      if (bg_req_vld) begin
        buf_list[bg_req_chan].push_back(bg_req_desc);
        if (buf_list[0].size() + buf_list[1].size() > buf_peak) begin
          buf_peak = buf_list[0].size() + buf_list[1].size();
        end
      end

      // memory stand-in: a random write that is due, else now and then a foreign response
      for (int c = 0; c < 2; c++) begin
        due_count = 0;
        foreach (mem_list[c][i]) if (mem_list[c][i].due <= cycle) due_count++;
        mem_b_vld[c] <= 1'b0;
        if (due_count != 0) begin
          pick = $urandom_range(0, due_count - 1);
          foreach (mem_list[c][i]) begin
            if (mem_list[c][i].due <= cycle) begin
              if (pick == 0) begin
                mem_b_vld[c] <= 1'b1;
                mem_b_rid[c*RID_W+:RID_W] <= mem_list[c][i].rid;
                mem_b_err[c] <= ($urandom_range(0, 999) < err_rate);
                mem_list[c].delete(i);
                outstanding[c]--;
                break;
              end
              pick--;
            end
          end
        end else if ($urandom_range(0, 99) < foreign_rate) begin
          mem_b_vld[c] <= 1'b1;
          mem_b_rid[c*RID_W+:RID_W] <= foreign_rid();
          mem_b_err[c] <= $urandom_range(0, 1);
        end
      end

      // sanitize start and epoch
      epoch_prev = rcfg_epoch;
      if ($urandom_range(0, 999) < epoch_rate) rcfg_epoch <= !rcfg_epoch;
      rcfg_san_vld <= 1'b0;
      if (start_req && !in_san && !rcfg_san_vld) begin
        rcfg_san_vld   <= 1'b1;
        rcfg_san_block <= start_block;
        gran = start_gran;
      end

      // register accesses, one at a time
      csr_bg_req <= 1'b0;
      if (!csr_bg_req && $urandom_range(0, 99) < csr_rate) begin
        we = ($urandom_range(0, 99) < write_rate);
        case ($urandom_range(
            0, 7
        ))
          0, 1, 2, 3, 4: addr = {4'd0, 2'($urandom), 2'b00};
          5: addr = 8'h10 + {3'd0, 3'($urandom), 2'b00};
          default: addr = {6'($urandom), 2'b00};
        endcase
        csr_bg_req   <= 1'b1;
        csr_bg_we    <= we;
        csr_bg_addr  <= addr;
        csr_bg_wdata <= $urandom;
        csr_bg_strb  <= 4'($urandom);
      end
    end
  end

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic knobs(int gnt, int lo, int hi, int err, int foreign);
    gnt_rate = gnt;
    lat_min = lo;
    lat_max = hi;
    err_rate = err;
    foreign_rate = foreign;
  endtask

  // start a sanitize, wait for its done, then check the block and the registers
  task automatic sanitize(string name, logic [10:0] blk, int g, bit with_pause);
    longint t0 = cycle;
    int reads0[4];
    int missing;
    start_block = blk;
    start_gran  = g;
    start_req   = 1;
    while (!in_san) @(posedge clk);
    start_req = 0;
    buf_peak  = 0;
    while (in_san && cycle - t0 < SAN_WATCHDOG) begin
      if (with_pause && $urandom_range(0, 999) < 2) begin
        pause = 1;
        run(400);
        pause = 0;
      end
      run(500);
    end
    check(!in_san, $sformatf(
          "%s: no done after %0d cycles (%0d sent, %0d granted, %0d answered)",
          name,
          cycle - t0,
          sent,
          granted,
          b_count
          ));
    foreach (reads0[i]) reads0[i] = reg_reads[i];
    csr_rate = 60;
    run(300);
    csr_rate = 10;
    foreach (reads0[i]) begin
      check(reg_reads[i] > reads0[i], $sformatf(
            "%s: register 0x%02x not read after done", name, i * 4));
    end
    missing = 0;
    for (int i = 0; i < LINES; i++) missing += int'(!seen[i]);
    check(missing == 0 && sent == LINES && granted == LINES && b_count == LINES, $sformatf(
          "%s: %0d lines never written, %0d sent, %0d granted, %0d answered",
          name,
          missing,
          sent,
          granted,
          b_count
          ));
    check(buf_list[0].size() + buf_list[1].size() == 0, $sformatf("%s: buffer not empty", name));
    if (with_pause) begin
      check(buf_peak == BUF_DEPTH, $sformatf(
            "%s: buffer peak %0d, expected %0d", name, buf_peak, BUF_DEPTH));
    end
    $display("%s: block %0d, granularity %0d, about %0d cycles, buffer peak %0d", name, blk, g,
             cycle - t0, buf_peak);
  endtask

  int seed;
  int dones;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rcfg_san_vld = 0;
    rcfg_san_block = 0;
    rcfg_epoch = 0;
    qos_bg_pop = 0;
    mem_b_vld = 0;
    mem_b_rid = '0;
    mem_b_err = 0;
    csr_bg_req = 0;
    csr_bg_we = 0;
    csr_bg_addr = 0;
    csr_bg_wdata = 0;
    csr_bg_strb = 0;
    start_req = 0;
    pause = 0;
    cap = 64;
    csr_rate = 10;
    write_rate = 10;
    epoch_rate = 2;
    gran = 0;
    knobs(100, 20, 160, 0, 0);

    run(4);
    rst_n = 1;
    run(50);

    // every channel granularity, with different grant, latency and error mixes
    knobs(100, 20, 160, 0, 20);
    sanitize("full rate", 11'($urandom), 0, 0);
    knobs(60, 1, 400, 10, 30);
    sanitize("slow grants", 11'($urandom), 1, 0);
    knobs(100, 50, 250, 2, 10);
    sanitize("pauses", 11'($urandom), 2, 1);
    cap = 8;
    knobs(100, 2, 12, 5, 50);
    sanitize("small cap", 11'($urandom), 3, 0);
    cap = 64;
    write_rate = 0;
    knobs(90, 100, 130, 100, 5);
    sanitize("many errors", 11'($urandom), 4, 0);
    check(err_model == 16'hFFFF, $sformatf("error count %0d, expected to saturate", err_model));
    write_rate = 10;

    // reset in the middle of a sanitize, then a whole one
    dones = done_count;
    knobs(100, 20, 160, 1, 20);
    start_block = 11'($urandom);
    start_gran  = 1;
    start_req   = 1;
    while (!in_san) @(posedge clk);
    start_req = 0;
    run(20000 + $urandom_range(0, 1000));
    rst_n = 0;
    run(3);
    rst_n = 1;
    run(400);
    check(done_count == dones, "done after a reset in the middle of a sanitize");
    sanitize("after reset", 11'($urandom), $urandom_range(0, 4), 0);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_bg unit test failed");
    $finish;
  end

endmodule

`undef CHECK
