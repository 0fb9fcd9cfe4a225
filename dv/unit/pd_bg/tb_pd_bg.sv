// Bench functions and tasks are kept out of line so the build stays short.
/* verilator lint_off IMPURE */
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
  localparam int SLOTS = PD_SCRUB_SLOTS;
  localparam int SLOT_W = PD_SCRUB_SLOT_W;
  localparam logic [7:0] SCRUB_IDX = 8'h80;
  localparam longint SAN_WATCHDOG = 12_000_000;
  localparam longint SCRUB_WATCHDOG = 2_000_000;

  // register offsets and read timing of the unit
  localparam logic [7:0] REG_STATUS = 8'h00;
  localparam logic [7:0] REG_SENT = 8'h04;
  localparam logic [7:0] REG_ACKED = 8'h08;
  localparam logic [7:0] REG_ERR = 8'h0C;
  localparam logic [7:0] REG_SCRUB_CTRL = 8'h20;
  localparam logic [7:0] REG_SCRUB_POS = 8'h24;
  localparam logic [7:0] REG_SCRUB_STATUS = 8'h28;
  localparam logic [7:0] REG_SCRUB_READS = 8'h2C;
  localparam logic [7:0] REG_SCRUB_CORR = 8'h30;
  localparam logic [7:0] REG_SCRUB_UNCORR = 8'h34;
  localparam int DONE_LAT = 3;
  localparam int LOG_ANSWER_MAX = 10;
  localparam int CTRL_RESET = 64 << 16;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic                rcfg_san_vld;
  logic [PD_BLK_W-1:0] rcfg_san_block;
  logic                rcfg_epoch;
  logic [         2:0] csr_chan_gran;
  logic                bg_san_busy;
  logic                bg_san_done;
  logic                bg_req_vld;
  logic                bg_req_chan;
  logic [     LDW-1:0] bg_req_desc;
  logic                qos_bg_pop;
  logic [         1:0] mem_r_vld;
  logic [ 2*RID_W-1:0] mem_r_rid;
  logic [        19:0] mem_r_hidx;
  logic [        61:0] mem_r_line;
  logic [      1023:0] mem_r_data;
  logic [         1:0] mem_r_poison;
  logic [         1:0] mem_r_corr;
  logic [         1:0] mem_b_vld;
  logic [ 2*RID_W-1:0] mem_b_rid;
  logic [         1:0] mem_b_err;
  logic [        61:0] mem_b_line;
  logic [         1:0] bg_wb_vld;
  logic [   2*LDW-1:0] bg_wb_desc;
  logic [        19:0] bg_wb_hidx;
  logic [         1:0] haz_wb_take;
  logic [         1:0] mem_wb_rd_vld;
  logic [2*SLOT_W-1:0] mem_wb_rd_slot;
  logic [      1023:0] bg_wb_rd_data;
  logic                bg_rev_req;
  logic [        10:0] bg_rev_addr;
  logic                map_rev_bg_gnt;
  logic [        52:0] map_rev_rdata;
  logic                bg_xlt_vld;
  logic [         1:0] bg_xlt_host;
  logic [        31:0] bg_xlt_dpa_line;
  logic [         3:0] bg_err_event;
  logic                bg_fm_event;
  logic                csr_bg_req;
  logic                csr_bg_we;
  logic [         7:0] csr_bg_addr;
  logic [        31:0] csr_bg_wdata;
  logic [         3:0] csr_bg_strb;
  logic                bg_csr_done;
  logic [        31:0] bg_csr_rdata;
  logic                bg_csr_err;

  // pd_haz and pd_map stand-ins answer in the cycle of the request
  logic [         1:0] take_allow;
  logic                rev_allow;

  assign haz_wb_take    = bg_wb_vld & take_allow;
  assign map_rev_bg_gnt = bg_rev_req && rev_allow;

  pd_bg u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_chan_gran  (csr_chan_gran),
      .rcfg_san_vld   (rcfg_san_vld),
      .rcfg_san_block (rcfg_san_block),
      .rcfg_epoch     (rcfg_epoch),
      .bg_san_busy    (bg_san_busy),
      .bg_san_done    (bg_san_done),
      .bg_req_vld     (bg_req_vld),
      .bg_req_chan    (bg_req_chan),
      .bg_req_desc    (bg_req_desc),
      .qos_bg_pop     (qos_bg_pop),
      .mem_r_vld      (mem_r_vld),
      .mem_r_rid      (mem_r_rid),
      .mem_r_hidx     (mem_r_hidx),
      .mem_r_line     (mem_r_line),
      .mem_r_data     (mem_r_data),
      .mem_r_poison   (mem_r_poison),
      .mem_r_corr     (mem_r_corr),
      .mem_r_drop     (2'b0),
      .mem_r_drop_id  (2'b0),
      .mem_r_drop_last(2'b0),
      .mem_b_vld      (mem_b_vld),
      .mem_b_rid      (mem_b_rid),
      .mem_b_err      (mem_b_err),
      .mem_b_line     (mem_b_line),
      .mem_b_drop     (2'b0),
      .bg_wb_vld      (bg_wb_vld),
      .bg_wb_desc     (bg_wb_desc),
      .bg_wb_hidx     (bg_wb_hidx),
      .haz_wb_take    (haz_wb_take),
      .mem_wb_rd_vld  (mem_wb_rd_vld),
      .mem_wb_rd_slot (mem_wb_rd_slot),
      .bg_wb_rd_data  (bg_wb_rd_data),
      .bg_rev_req     (bg_rev_req),
      .bg_rev_addr    (bg_rev_addr),
      .map_rev_bg_gnt (map_rev_bg_gnt),
      .map_rev_rdata  (map_rev_rdata),
      .bg_xlt_vld     (bg_xlt_vld),
      .bg_xlt_host    (bg_xlt_host),
      .bg_xlt_dpa_line(bg_xlt_dpa_line),
      .dec_bg_xlt_vld (1'b0),
      .dec_bg_xlt_hit (1'b0),
      .dec_bg_xlt_line(46'd0),
      .sf_to_vld      (1'b0),
      .sf_to_hosts    (4'd0),
      .bg_err_event   (bg_err_event),
      .bg_fm_event    (bg_fm_event),
      .csr_bg_req     (csr_bg_req),
      .csr_bg_we      (csr_bg_we),
      .csr_bg_addr    (csr_bg_addr),
      .csr_bg_wdata   (csr_bg_wdata),
      .csr_bg_strb    (csr_bg_strb),
      .bg_csr_done    (bg_csr_done),
      .bg_csr_rdata   (bg_csr_rdata),
      .bg_csr_err     (bg_csr_err)
  );

  typedef struct {
    logic [RID_W-1:0] rid;
    longint           due;
  } write_t;

  typedef struct {
    logic [RID_W-1:0] rid;
    logic [30:0]      cline;
    longint           due;
    bit               poison;
    bit               corr;
    logic [511:0]     data;
    logic [9:0]       hidx;
  } read_t;

  typedef struct {
    int           slot;
    logic [69:0]  desc;
    logic [9:0]   hidx;
    logic [511:0] data;
    longint       due;
  } wb_t;

  typedef struct {
    bit          vld;
    bit          err;
    bit          log;
    longint      deadline;
    logic [31:0] data;
  } answer_t;

  typedef struct {
    bit          we;
    logic [7:0]  addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } access_t;

  typedef struct {
    longint      at;
    logic [7:0]  addr;
    logic [31:0] data;
  } effect_t;

  // pd_qos stand-in: per-channel lists, grants, caps
  logic    [LDW-1:0] buf_list        [    2] [    $];
  write_t            mem_list        [    2] [    $];
  int                outstanding     [    2];
  int                buf_peak;

  // sanitize model state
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
  logic    [   21:0] acked_model;
  int                ack_prev;
  int                err_prev;
  int                err_model;
  logic    [   10:0] err_block_model;
  answer_t           answer;
  int                reg_reads       [    4];
  bit                epoch_hist      [    8];

  // scrub model state: the walk runs two cycles behind the edge, in the
  // cycle in which the unit decided each step
  logic    [    2:0] rev_state       [ 2048];
  effect_t           effects         [    $];
  bit                m_en;
  int                m_interval;
  logic    [   31:0] m_pos;
  int                m_passes;
  bit                m_entering;
  bit                m_in_block;
  longint            m_scrub_from;
  longint            m_pace_until;
  bit                rev_pending;
  longint            rev_apply;
  logic    [   10:0] rev_block;
  bit                rev_turn_scrub;
  bit                rv_req;
  bit                rv_gnt;
  logic    [   10:0] rv_addr;
  bit                rv_log_req;
  logic    [   10:0] rv_log_addr;
  bit                rev_data_next;
  logic    [   52:0] rev_entry_next;
  logic    [   31:0] ctrl_now;
  int                scrub_sends;
  int                scrub_rev_reads;
  int                san_sends;

  // scrub slots and write-backs
  bit                slot_busy       [    2] [SLOTS];
  bit                slot_wb         [    2] [SLOTS];
  logic    [   30:0] slot_line       [    2] [SLOTS];
  bit                slot_epoch      [    2] [SLOTS];
  read_t             rd_list         [    2] [    $];
  wb_t               wb_expect       [    2] [    $];
  wb_t               wb_mem          [    2] [    $];
  wb_t               wb_check        [    2] [    $];
  write_t            wbb_list        [    2] [    $];
  int                sends_cum;
  int                frees_cum;
  int                ret_cum;
  int                corr_cum;
  int                unc_cum;
  int                ret_hist        [    4];
  int                corr_hist       [    4];
  int                unc_hist        [    4];
  int                peak_slots      [    2];
  int                wb_taken;
  bit                wb_hold         [    2];
  logic    [   69:0] wb_hold_desc    [    2];
  logic    [    9:0] wb_hold_hidx    [    2];

  // register port
  access_t           directed        [    $];
  bit                directed_done;
  logic    [   31:0] directed_data;
  bit                directed_err;
  bit                reg_busy;
  bit                reg_directed;

  // knobs, written by the test program only
  int                gnt_rate;
  int                cap;
  int                lat_min;
  int                lat_max;
  int                rd_lat_min;
  int                rd_lat_max;
  int                corr_rate;
  int                poison_rate;
  int                err_rate;
  int                foreign_rate;
  int                csr_rate;
  int                write_rate;
  int                epoch_rate;
  int                take_rate;
  int                rev_rate;
  bit                pause;
  bit                start_req;
  logic    [   10:0] start_block;
  int                start_gran;

  task automatic fail(string msg);
    // verilator no_inline_task
    failed++;
    if (failed < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // the message is formed only on a failure, because most checks run every cycle
  `define CHECK(ok, msg) if (ok) passed++; else fail(msg)

  task automatic check(bit ok, string msg);
    // verilator no_inline_task
    if (ok) passed++;
    else fail(msg);
  endtask

  // pool line offset of a channel line at a channel granularity
  function automatic int pool_offset(logic chan, logic [LOW_W-1:0] low, int g);
    // verilator no_inline_task
    int p = 2 + g;
    int upper = int'(low) >> p;
    int lower = int'(low) & ((1 << p) - 1);
    return (upper << (p + 1)) | (int'(chan) << p) | lower;
  endfunction

  // pool line of a channel line: the channel bit goes back in at 2 + granularity
  function automatic logic [31:0] pool_line(logic chan, logic [30:0] cline, int g);
    // verilator no_inline_task
    logic [31:0] wide = {1'b0, cline};
    int p = 2 + g;
    logic [31:0] low = wide & ((32'd1 << p) - 1);
    return ((wide >> p) << (p + 1)) | (32'(chan) << p) | low;
  endfunction

  function automatic logic [LDW-1:0] expected_desc(logic [30:0] cline, logic epoch);
    // verilator no_inline_task
    logic [LDW-1:0] d = '0;
    d[PD_LD_IDX_LSB+:8] = 8'h00;
    d[PD_LD_SRC_LSB+:PD_SRC_W] = PD_SRC_BG;
    d[PD_LD_OP_LSB+:3] = PD_LOP_SAN_WR;
    d[PD_LD_CLINE_LSB+:PD_CLINE_W] = cline;
    d[PD_LD_EPOCH] = epoch;
    return d;
  endfunction

  function automatic logic [LDW-1:0] scrub_desc(int slot, logic [2:0] op, logic [30:0] cline,
                                                logic epoch);
    // verilator no_inline_task
    logic [LDW-1:0] d = '0;
    d[PD_LD_IDX_LSB+:8] = SCRUB_IDX | 8'(slot);
    d[PD_LD_SRC_LSB+:PD_SRC_W] = PD_SRC_BG;
    d[PD_LD_OP_LSB+:3] = op;
    d[PD_LD_CLINE_LSB+:PD_CLINE_W] = cline;
    d[PD_LD_EPOCH] = epoch;
    return d;
  endfunction

  function automatic bit scrub_rid(logic [RID_W-1:0] rid);
    // verilator no_inline_task
    return rid[10:8] == PD_SRC_BG && rid[7];
  endfunction

  function automatic logic [RID_W-1:0] foreign_rid();
    // verilator no_inline_task
    logic [RID_W-1:0] r;
    r[7:0]  = 8'($urandom);
    r[10:8] = 3'($urandom_range(0, 3));
    return r;
  endfunction

  function automatic logic [511:0] random_line();
    // verilator no_inline_task
    logic [511:0] d;
    for (int i = 0; i < 16; i++) d[i*32+:32] = $urandom;
    return d;
  endfunction

  function automatic logic [52:0] rev_entry(logic [10:0] blk);
    // verilator no_inline_task
    logic [52:0] e = {21'($urandom), $urandom};
    e[PD_REV_STATE_LSB+:3] = rev_state[blk];
    e[PD_REV_HBLK_LSB+:11] = blk;
    return e;
  endfunction

  function automatic bit scrubbed_state(logic [2:0] s);
    // verilator no_inline_task
    return s == PD_BLK_OWNED || s == PD_BLK_SHARED;
  endfunction

  // the answer the log model gives, from the request alone
  function automatic logic [32:0] log_answer(logic we, logic [7:0] addr, logic [31:0] wdata);
    // verilator no_inline_task
    logic err = (addr[1:0] != 2'b00) || (we ? addr[3:2] != 2'b11 : addr[3:2] == 2'b11);
    return {err, 8'hA5, addr, 7'd0, we, wdata[7:0]};
  endfunction

  function automatic int in_flight();
    // verilator no_inline_task
    return sends_cum - frees_cum;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] data, logic [3:0] strb);
    // verilator no_inline_task
    logic [31:0] mask;
    for (int i = 0; i < 4; i++) mask[i*8+:8] = {8{strb[i]}};
    return (old & ~mask) | (data & mask);
  endfunction

  function automatic answer_t register_read(logic [7:0] addr);
    // verilator no_inline_task
    answer_t a;
    int t = int'(cycle);
    a.vld  = 1'b1;
    a.err  = 1'b0;
    a.log  = 1'b0;
    a.data = 32'd0;
    case (addr)
      REG_STATUS: a.data = {5'd0, block, 15'd0, model_busy()};
      REG_SENT: a.data = sent;
      REG_ACKED: a.data = 32'(acked_model);
      REG_ERR: a.data = {5'd0, err_block_model, 16'(err_model)};
      REG_SCRUB_CTRL: a.data = ctrl_now;
      REG_SCRUB_POS: a.data = m_pos;
      REG_SCRUB_STATUS: begin
        a.data[0] = ctrl_now[0] || in_flight() != 0;
        a.data[12:8] = 5'(in_flight());
        a.data[31:16] = 16'(m_passes);
      end
      REG_SCRUB_READS: a.data = ret_hist[(t-2)%4];
      REG_SCRUB_CORR: a.data = corr_hist[(t-2)%4];
      REG_SCRUB_UNCORR: a.data = unc_hist[(t-2)%4];
      default: a.err = 1'b1;
    endcase
    return a;
  endfunction

  function automatic bit model_busy();
    // verilator no_inline_task
    bit finished = last_b_cycle >= 0 && cycle >= last_b_cycle + DONE_LAT;
    return in_san && cycle > start_cycle && !finished;
  endfunction

  task automatic reset_scrub_model();
    // verilator no_inline_task
    effects.delete();
    m_en = 0;
    m_interval = 64;
    m_pos = '0;
    m_passes = 0;
    m_entering = 1;
    m_in_block = 0;
    m_scrub_from = 0;
    m_pace_until = 0;
    rev_pending = 0;
    rev_turn_scrub = 0;
    rv_req = 0;
    rv_gnt = 0;
    rv_log_req = 0;
    rev_data_next = 0;
    ctrl_now = CTRL_RESET;
    sends_cum = 0;
    frees_cum = 0;
    ret_cum = 0;
    corr_cum = 0;
    unc_cum = 0;
    for (int i = 0; i < 4; i++) begin
      ret_hist[i]  = 0;
      corr_hist[i] = 0;
      unc_hist[i]  = 0;
    end
    for (int c = 0; c < 2; c++) begin
      for (int s = 0; s < SLOTS; s++) begin
        slot_busy[c][s] = 0;
        slot_wb[c][s]   = 0;
      end
      rd_list[c].delete();
      wb_expect[c].delete();
      wb_mem[c].delete();
      wb_check[c].delete();
      wbb_list[c].delete();
      wb_hold[c] = 0;
    end
  endtask

  task automatic reset_model();
    // verilator no_inline_task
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
    reg_busy = 0;
    reg_directed = 0;
    reset_scrub_model();
  endtask

  // register writes reach the walk model in the cycle they take effect
  task automatic apply_effects(longint d);
    // verilator no_inline_task
    while (effects.size() != 0 && effects[0].at == d) begin
      effect_t e = effects.pop_front();
      if (e.addr == REG_SCRUB_POS) begin
        m_pos = e.data;
        m_entering = 1;
        m_in_block = 0;
      end else begin
        if (m_en != e.data[0]) begin
          rev_pending = 0;
          m_entering  = 1;
          m_in_block  = 0;
        end
        m_en = e.data[0];
        m_interval = int'(e.data[31:16]);
      end
    end
  endtask

  // reverse-port requests of decision cycle d, seen at the last edge
  task automatic check_rev(longint d);
    // verilator no_inline_task
    bit scrub_req = m_en && m_entering && !rev_pending;
    bit pick_scrub = scrub_req && (!rv_log_req || rev_turn_scrub);
    `CHECK(rv_req == (scrub_req || rv_log_req), $sformatf(
           "reverse request %0d, expected scrub %0d log %0d", rv_req, scrub_req, rv_log_req));
    if (rv_req) begin
      `CHECK(rv_addr == (pick_scrub ? m_pos[31:21] : rv_log_addr), $sformatf(
             "reverse address %0d, scrub %0d (block %0d), log %0d",
             rv_addr,
             pick_scrub,
             m_pos[31:21],
             rv_log_addr
             ));
    end
    if (rv_gnt) begin
      rev_turn_scrub = !pick_scrub;
      if (pick_scrub) begin
        rev_pending = 1;
        rev_apply   = d + 2;
        rev_block   = m_pos[31:21];
        scrub_rev_reads++;
      end
    end
  endtask

  // block state arrives: scrub the block or move to the next
  task automatic rev_outcome(longint d);
    // verilator no_inline_task
    if (!rev_pending || rev_apply != d) return;
    rev_pending = 0;
    if (scrubbed_state(rev_state[rev_block])) begin
      m_entering   = 0;
      m_in_block   = 1;
      m_scrub_from = d + 1;
    end else begin
      if (m_pos[31:21] == 11'h7FF && m_passes < 16'hFFFF) m_passes++;
      m_pos = {m_pos[31:21] + 11'd1, 21'd0};
    end
  endtask

  // a scrub read sent in decision cycle d
  task automatic scrub_send(longint d);
    // verilator no_inline_task
    logic [LDW-1:0] desc = bg_req_desc;
    logic [30:0] cline = desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
    logic [31:0] line = pool_line(bg_req_chan, cline, gran);
    int c = int'(bg_req_chan);
    int slot = int'(desc[SLOT_W-1:0]);
    bit epoch = epoch_hist[(d+1)%8];
    int used = 0;
    `CHECK(m_en && m_in_block && d >= m_scrub_from, $sformatf(
           "scrub read of line 0x%08x while the walk is not in a block (en %0d)", line, m_en));
    `CHECK(line == m_pos, $sformatf("scrub read of line 0x%08x, expected 0x%08x", line, m_pos));
    `CHECK(d >= m_pace_until, $sformatf(
           "scrub read %0d cycles early for interval %0d", m_pace_until - d, m_interval));
    `CHECK(!slot_busy[c][slot], $sformatf("scrub slot %0d of channel %0d reused", slot, c));
    `CHECK(desc == scrub_desc(slot, PD_LOP_SCRUB_RD, cline, epoch), $sformatf(
           "scrub descriptor 0x%0x, expected 0x%0x",
           desc,
           scrub_desc(
               slot, PD_LOP_SCRUB_RD, cline, epoch
           )));
    slot_busy[c][slot]  = 1;
    slot_line[c][slot]  = cline;
    slot_epoch[c][slot] = epoch;
    for (int s = 0; s < SLOTS; s++) used += int'(slot_busy[c][s]);
    if (used > peak_slots[c]) peak_slots[c] = used;
    sends_cum++;
    scrub_sends++;
    m_pace_until = d + ((m_interval == 0) ? 1 : m_interval);
    m_pos++;
    if (m_pos[20:0] == 21'd0) begin
      m_entering = 1;
      m_in_block = 0;
      if (m_pos == 32'd0 && m_passes < 16'hFFFF) m_passes++;
    end
  endtask

  // a read return seen at this edge
  task automatic scrub_return(int c);
    // verilator no_inline_task
    logic [RID_W-1:0] rid = mem_r_rid[c*RID_W+:RID_W];
    int slot = int'(rid[SLOT_W-1:0]);
    bit keep = mem_r_corr[c] && !mem_r_poison[c];
    wb_t w;
    `CHECK(slot_busy[c][slot] && !slot_wb[c][slot], $sformatf(
           "return to scrub slot %0d of channel %0d that holds no read", slot, c));
    ret_cum++;
    if (mem_r_poison[c]) unc_cum++;
    if (keep) begin
      corr_cum++;
      w.slot = slot;
      w.desc = scrub_desc(slot, PD_LOP_SCRUB_WB, slot_line[c][slot], slot_epoch[c][slot]);
      w.hidx = mem_r_hidx[c*10+:10];
      w.data = mem_r_data[c*512+:512];
      w.due  = 0;
      wb_expect[c].push_back(w);
      slot_wb[c][slot] = 1;
    end else begin
      slot_busy[c][slot] = 0;
      frees_cum++;
    end
  endtask

  // a write-back taken by the pd_haz stand-in at this edge
  task automatic scrub_take(int c);
    // verilator no_inline_task
    logic [LDW-1:0] desc = bg_wb_desc[c*LDW+:LDW];
    int slot = int'(desc[SLOT_W-1:0]);
    int found = -1;
    foreach (wb_expect[c][i]) if (wb_expect[c][i].slot == slot) found = i;
    `CHECK(found >= 0, $sformatf("write-back of slot %0d with no corrected return", slot));
    if (found >= 0) begin
      wb_t w = wb_expect[c][found];
      `CHECK(desc == w.desc, $sformatf("write-back descriptor 0x%0x, expected 0x%0x", desc, w.desc
             ));
      `CHECK(bg_wb_hidx[c*10+:10] == w.hidx, $sformatf(
             "write-back hazard index %0d, expected %0d", bg_wb_hidx[c*10+:10], w.hidx));
      wb_expect[c].delete(found);
      w.due = cycle + $urandom_range(1, 20);
      wb_mem[c].push_back(w);
      wb_taken++;
    end
  endtask

  task automatic scrub_decide(longint d);
    // verilator no_inline_task
    apply_effects(d);
    check_rev(d);
    rev_outcome(d);
  endtask

  // variables of the clocked block
  int                  pick;
  int                  channel;
  int                  due_count;
  int                  off;
  int                  ack_now;
  int                  err_now;
  bit                  start_now;
  bit                  clear_now;
  logic    [  LDW-1:0] descriptor;
  logic    [     30:0] cache_line;
  write_t              write_entry;
  read_t               read_entry;
  wb_t                 x;
  logic    [RID_W-1:0] read_id;
  access_t             acc;
  logic    [     32:0] la;
  bit                  write_enable;
  bit                  is_scrub;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      rcfg_san_vld <= 1'b0;
      qos_bg_pop <= 1'b0;
      mem_b_vld <= 2'b00;
      mem_r_vld <= 2'b00;
      mem_wb_rd_vld <= 2'b00;
      take_allow <= 2'b00;
      rev_allow <= 1'b0;
      csr_bg_req <= 1'b0;
    end else begin
      cycle++;
      epoch_hist[cycle%8] = rcfg_epoch;

      // register answer of the last request
      if (answer.vld) begin
        if (bg_csr_done) begin
          `CHECK(bg_csr_err == answer.err, $sformatf(
                 "register error %0d, expected %0d", bg_csr_err, answer.err));
          `CHECK(bg_csr_rdata == answer.data, $sformatf(
                 "register data 0x%08x, expected 0x%08x", bg_csr_rdata, answer.data));
          answer.vld = 0;
          reg_busy   = 0;
          if (reg_directed) begin
            directed_data = bg_csr_rdata;
            directed_err  = bg_csr_err;
            directed_done = 1;
            reg_directed  = 0;
          end
        end else if (!answer.log || cycle > answer.deadline) begin
          fail("register access not answered in time");
          answer.vld = 0;
          reg_busy = 0;
          reg_directed = 0;
        end
      end else begin
        `CHECK(!bg_csr_done, "register answer with no request");
      end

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

      // walk of decision cycle cycle - 2, then the request it sent
      scrub_decide(cycle - 2);
      is_scrub = 0;
      if (bg_req_vld) begin
        descriptor = bg_req_desc;
        is_scrub = descriptor[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_RD;
        `CHECK(buf_list[0].size() + buf_list[1].size() < BUF_DEPTH, $sformatf(
               "push into a full background buffer (%0d entries)",
               buf_list[0].size() + buf_list[1].size()
               ));
        if (is_scrub) begin
          scrub_send(cycle - 2);
        end else begin
          `CHECK(in_san && model_busy(), "zero write while not sanitizing");
          cache_line = descriptor[PD_LD_CLINE_LSB+:PD_CLINE_W];
          `CHECK(cache_line[30:LOW_W] == block, $sformatf(
                 "zero write to block %0d, expected %0d", cache_line[30:LOW_W], block));
          `CHECK(descriptor == expected_desc(cache_line, epoch_hist[(cycle-1)%8]), $sformatf(
                 "descriptor 0x%0x, expected 0x%0x",
                 descriptor,
                 expected_desc(
                     cache_line, epoch_hist[(cycle-1)%8]
                 )
                 ));
          sent++;
          san_sends++;
        end
      end

      // register request seen by the unit this cycle
      if (csr_bg_req) begin
        if (csr_bg_addr >= 8'h40 && csr_bg_addr <= 8'h8F) begin
          la = log_answer(csr_bg_we, csr_bg_addr, csr_bg_wdata);
          answer.vld = 1;
          answer.log = 1;
          answer.err = la[32];
          answer.data = la[31:0];
          answer.deadline = cycle + LOG_ANSWER_MAX;
        end else begin
          answer = register_read(csr_bg_addr);
          if (csr_bg_we) begin
            answer.err = !(csr_bg_addr == REG_ERR || csr_bg_addr == REG_SCRUB_CTRL ||
                           (csr_bg_addr == REG_SCRUB_POS && !ctrl_now[0]));
            answer.data = 32'd0;
            if (csr_bg_addr == REG_SCRUB_CTRL) begin
              ctrl_now = merge(ctrl_now, csr_bg_wdata, csr_bg_strb) & 32'hFFFF_0001;
              effects.push_back('{cycle, csr_bg_addr, ctrl_now});
            end else if (!answer.err && csr_bg_addr == REG_SCRUB_POS) begin
              effects.push_back('{cycle, csr_bg_addr, merge(m_pos, csr_bg_wdata, csr_bg_strb)});
            end
          end else if (!answer.err && csr_bg_addr < 8'h10) begin
            reg_reads[csr_bg_addr[3:2]]++;
          end
        end
      end

      // write responses of this cycle: acknowledged lines and errors count two cycles later
      ack_now = 0;
      err_now = 0;
      for (int c = 0; c < 2; c++) begin
        read_id = mem_b_rid[c*RID_W+:RID_W];
        if (mem_b_vld[c] && read_id[10:8] == PD_SRC_BG && !read_id[7]) begin
          ack_now++;
          err_now += int'(mem_b_err[c]);
        end
        if (mem_b_vld[c] && scrub_rid(read_id)) begin
          `CHECK(slot_busy[c][read_id[SLOT_W-1:0]] && slot_wb[c][read_id[SLOT_W-1:0]],
                 "write-back response to a free slot");
          slot_busy[c][read_id[SLOT_W-1:0]] = 0;
          slot_wb[c][read_id[SLOT_W-1:0]]   = 0;
          frees_cum++;
        end
        if (mem_r_vld[c] && scrub_rid(mem_r_rid[c*RID_W+:RID_W])) scrub_return(c);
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
      ret_hist[cycle%4]  = ret_cum;
      corr_hist[cycle%4] = corr_cum;
      unc_hist[cycle%4]  = unc_cum;

      // write-backs: offered until taken, taken once, data read two cycles later
      for (int c = 0; c < 2; c++) begin
        if (wb_hold[c]) begin
          `CHECK(
              bg_wb_vld[c] && bg_wb_desc[c*LDW+:LDW] == wb_hold_desc[c] &&
                 bg_wb_hidx[c*10+:10] == wb_hold_hidx[c],
              "write-back changed before its take");
        end
        wb_hold[c] = bg_wb_vld[c] && !haz_wb_take[c];
        wb_hold_desc[c] = bg_wb_desc[c*LDW+:LDW];
        wb_hold_hidx[c] = bg_wb_hidx[c*10+:10];
        if (haz_wb_take[c]) scrub_take(c);
        if (wb_check[c].size() != 0 && wb_check[c][0].due == cycle) begin
          `CHECK(
              bg_wb_rd_data[c*512+:512] == wb_check[c][0].data, $sformatf(
              "write-back data of slot %0d differs from its corrected return", wb_check[c][0].slot
              ));
          write_entry.rid = {PD_SRC_BG, SCRUB_IDX | 8'(wb_check[c][0].slot)};
          write_entry.due = cycle + $urandom_range(1, 40);
          wbb_list[c].push_back(write_entry);
          void'(wb_check[c].pop_front());
        end
      end

      // grant one entry of the background buffer, popped in the next cycle
      qos_bg_pop <= 1'b0;
      if (!pause && $urandom_range(0, 99) < gnt_rate) begin
        channel = $urandom_range(0, 1);
        if (buf_list[channel].size() == 0 || outstanding[channel] >= cap) channel = 1 - channel;
        if (buf_list[channel].size() != 0 && outstanding[channel] < cap) begin
          descriptor = buf_list[channel].pop_front();
          cache_line = descriptor[PD_LD_CLINE_LSB+:PD_CLINE_W];
          outstanding[channel]++;
          if (descriptor[PD_LD_OP_LSB+:3] == PD_LOP_SCRUB_RD) begin
            read_entry.rid = descriptor[PD_LD_RID_LSB+:RID_W];
            read_entry.cline = cache_line;
            read_entry.due = cycle + $urandom_range(rd_lat_min, rd_lat_max);
            read_entry.poison = $urandom_range(0, 99) < poison_rate;
            read_entry.corr = $urandom_range(0, 99) < corr_rate;
            read_entry.data = random_line();
            read_entry.hidx = 10'($urandom);
            rd_list[channel].push_back(read_entry);
          end else begin
            off = pool_offset(channel[0], cache_line[LOW_W-1:0], gran);
            `CHECK(!seen[off], $sformatf("pool line offset 0x%0x written twice", off));
            seen[off] = 1;
            granted++;
            write_entry.rid = descriptor[PD_LD_RID_LSB+:RID_W];
            write_entry.due = cycle + $urandom_range(lat_min, lat_max);
            mem_list[channel].push_back(write_entry);
          end
          qos_bg_pop <= 1'b1;
        end
      end
      if (bg_req_vld) begin
        buf_list[bg_req_chan].push_back(bg_req_desc);
        if (buf_list[0].size() + buf_list[1].size() > buf_peak) begin
          buf_peak = buf_list[0].size() + buf_list[1].size();
        end
      end

      // memory stand-in: a random response that is due, else now and then a foreign one
      for (int c = 0; c < 2; c++) begin
        due_count = 0;
        foreach (mem_list[c][i]) if (mem_list[c][i].due <= cycle) due_count++;
        foreach (wbb_list[c][i]) if (wbb_list[c][i].due <= cycle) due_count++;
        mem_b_vld[c] <= 1'b0;
        mem_b_line[c*31+:31] <= 31'($urandom);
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
                pick = -1;
                break;
              end
              pick--;
            end
          end
          if (pick >= 0) begin
            foreach (wbb_list[c][i]) begin
              if (wbb_list[c][i].due <= cycle) begin
                if (pick == 0) begin
                  mem_b_vld[c] <= 1'b1;
                  mem_b_rid[c*RID_W+:RID_W] <= wbb_list[c][i].rid;
                  mem_b_err[c] <= 1'($urandom_range(0, 1));
                  wbb_list[c].delete(i);
                  break;
                end
                pick--;
              end
            end
          end
        end else if ($urandom_range(0, 99) < foreign_rate) begin
          mem_b_vld[c] <= 1'b1;
          mem_b_rid[c*RID_W+:RID_W] <= foreign_rid();
          mem_b_err[c] <= 1'($urandom_range(0, 1));
        end

        // read returns out of order
        due_count = 0;
        foreach (rd_list[c][i]) if (rd_list[c][i].due <= cycle) due_count++;
        mem_r_vld[c] <= 1'b0;
        mem_r_hidx[c*10+:10] <= 10'($urandom);
        mem_r_data[c*512+:512] <= {16{$urandom}};
        mem_r_line[c*31+:31] <= 31'($urandom);
        mem_r_poison[c] <= 1'($urandom_range(0, 1));
        mem_r_corr[c] <= 1'($urandom_range(0, 1));
        if (due_count != 0) begin
          pick = $urandom_range(0, due_count - 1);
          foreach (rd_list[c][i]) begin
            if (rd_list[c][i].due <= cycle) begin
              if (pick == 0) begin
                read_entry = rd_list[c][i];
                mem_r_vld[c] <= 1'b1;
                mem_r_rid[c*RID_W+:RID_W] <= read_entry.rid;
                mem_r_hidx[c*10+:10] <= read_entry.hidx;
                mem_r_data[c*512+:512] <= read_entry.data;
                mem_r_line[c*31+:31] <= read_entry.cline;
                mem_r_poison[c] <= read_entry.poison;
                mem_r_corr[c] <= read_entry.corr;
                rd_list[c].delete(i);
                outstanding[c]--;
                break;
              end
              pick--;
            end
          end
        end else if ($urandom_range(0, 99) < foreign_rate) begin
          mem_r_vld[c] <= 1'b1;
          mem_r_rid[c*RID_W+:RID_W] <= foreign_rid();
        end

        // write-back data reads of pd_mem, one a cycle
        mem_wb_rd_vld[c] <= 1'b0;
        if (wb_mem[c].size() != 0 && wb_mem[c][0].due <= cycle) begin
          x = wb_mem[c].pop_front();
          mem_wb_rd_vld[c] <= 1'b1;
          mem_wb_rd_slot[c*SLOT_W+:SLOT_W] <= SLOT_W'(x.slot);
          x.due = cycle + 3;
          wb_check[c].push_back(x);
        end
        take_allow[c] <= $urandom_range(0, 99) < take_rate;
      end

      // reverse-table stand-in: the entry two cycles after the grant, noise otherwise
      map_rev_rdata <= rev_data_next ? rev_entry_next : {21'($urandom), $urandom};
      rev_data_next = bg_rev_req && map_rev_bg_gnt;
      if (rev_data_next) rev_entry_next = rev_entry(bg_rev_addr);
      rv_req = bg_rev_req;
      rv_gnt = map_rev_bg_gnt;
      rv_addr = bg_rev_addr;
      rv_log_req = u_dut.u_log.log_rev_req;
      rv_log_addr = u_dut.u_log.log_rev_addr;
      rev_allow <= $urandom_range(0, 99) < rev_rate;

      // sanitize start and epoch
      if ($urandom_range(0, 999) < epoch_rate) rcfg_epoch <= !rcfg_epoch;
      rcfg_san_vld <= 1'b0;
      if (start_req && !in_san && !rcfg_san_vld) begin
        rcfg_san_vld   <= 1'b1;
        rcfg_san_block <= start_block;
        gran = start_gran;
      end

      // register accesses, one at a time, directed ones first
      csr_bg_req <= 1'b0;
      if (!reg_busy && !csr_bg_req && directed.size() != 0) begin
        acc = directed.pop_front();
        reg_busy = 1;
        reg_directed = 1;
        csr_bg_req <= 1'b1;
        csr_bg_we <= acc.we;
        csr_bg_addr <= acc.addr;
        csr_bg_wdata <= acc.data;
        csr_bg_strb <= acc.strb;
      end else if (!reg_busy && !csr_bg_req && $urandom_range(0, 99) < csr_rate) begin
        write_enable = ($urandom_range(0, 99) < write_rate);
        case ($urandom_range(
            0, 9
        ))
          0, 1, 2, 3: acc.addr = {4'd0, 2'($urandom), 2'b00};
          4, 5: acc.addr = 8'h20 + {3'd0, 3'($urandom), 2'b00};
          6, 7: acc.addr = 8'h40 + 8'($urandom_range(0, 79));
          default: acc.addr = {6'($urandom), 2'b00};
        endcase
        // the test program alone writes the scrub control and position
        if (write_enable && (acc.addr == REG_SCRUB_CTRL || acc.addr == REG_SCRUB_POS)) acc.addr = 8'h28;
        reg_busy = 1;
        csr_bg_req <= 1'b1;
        csr_bg_we <= write_enable;
        csr_bg_addr <= acc.addr;
        csr_bg_wdata <= $urandom;
        csr_bg_strb <= 4'($urandom);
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

  task automatic scrub_knobs(int lo, int hi, int corr, int poison, int take);
    rd_lat_min  = lo;
    rd_lat_max  = hi;
    corr_rate   = corr;
    poison_rate = poison;
    take_rate   = take;
  endtask

  // one directed register access, returning its answer
  task automatic reg_access(bit we, logic [7:0] addr, logic [31:0] data, logic [3:0] strb,
                            output logic [31:0] rdata, output bit err);
    access_t a;
    a.we = we;
    a.addr = addr;
    a.data = data;
    a.strb = strb;
    directed_done = 0;
    directed.push_back(a);
    while (!directed_done) @(posedge clk);
    rdata = directed_data;
    err   = directed_err;
  endtask

  task automatic reg_write(logic [7:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit err;
    reg_access(1, addr, data, 4'hF, rdata, err);
  endtask

  task automatic reg_read(logic [7:0] addr, output logic [31:0] rdata);
    bit err;
    reg_access(0, addr, 32'd0, 4'hF, rdata, err);
  endtask

  // start a sanitize, wait for its done, then check the block and the registers
  task automatic sanitize_start(logic [10:0] blk, int g);
    start_block = blk;
    start_gran  = g;
    start_req   = 1;
    while (!in_san) @(posedge clk);
    start_req = 0;
    buf_peak  = 0;
  endtask

  task automatic sanitize_finish(string name, longint t0, logic [10:0] blk, int g, bit with_pause);
    int reads0[4];
    int missing;
    int san_left;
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
    san_left = 0;
    for (int c = 0; c < 2; c++) begin
      foreach (buf_list[c][i]) begin
        san_left += int'(buf_list[c][i][PD_LD_OP_LSB+:3] == PD_LOP_SAN_WR);
      end
    end
    check(san_left == 0, $sformatf("%s: zero writes left in the buffer", name));
    if (with_pause) begin
      check(buf_peak == BUF_DEPTH, $sformatf(
            "%s: buffer peak %0d, expected %0d", name, buf_peak, BUF_DEPTH));
    end
    $display("%s: block %0d, granularity %0d, about %0d cycles, buffer peak %0d", name, blk, g,
             cycle - t0, buf_peak);
  endtask

  task automatic sanitize(string name, logic [10:0] blk, int g, bit with_pause);
    longint t0 = cycle;
    sanitize_start(blk, g);
    sanitize_finish(name, t0, blk, g, with_pause);
  endtask

  // blocks that scrub skips, in every state but owned and shared
  task automatic fill_blocks(int owned_pct);
    logic [2:0] skip_states[6] = '{
        PD_BLK_FREE,
        PD_BLK_RELEASING,
        PD_BLK_SANITIZING,
        PD_BLK_DIRTY,
        3'd6,
        3'd7
    };
    for (int b = 0; b < 2048; b++) begin
      if ($urandom_range(0, 99) < owned_pct) begin
        rev_state[b] = $urandom_range(0, 1) != 0 ? PD_BLK_OWNED : PD_BLK_SHARED;
      end else begin
        rev_state[b] = skip_states[$urandom_range(0, 5)];
      end
    end
  endtask

  // stop scrub and wait until every read and write-back has finished
  task automatic scrub_stop(string name);
    logic [31:0] status;
    longint t0 = cycle;
    reg_write(REG_SCRUB_CTRL, ctrl_now & 32'hFFFF_0000);
    while (in_flight() != 0 && cycle - t0 < SCRUB_WATCHDOG) run(50);
    run(10);
    reg_read(REG_SCRUB_STATUS, status);
    check(status[0] == 0 && status[12:8] == 0, $sformatf(
          "%s: status 0x%08x after the drain", name, status));
    check(wb_expect[0].size() + wb_expect[1].size() + wb_mem[0].size() + wb_mem[1].size() == 0,
          $sformatf("%s: corrected returns left without a write-back", name));
  endtask

  // scrub from a position for a number of reads, then stop and drain
  task automatic scrub_walk(string name, int g, logic [31:0] pos, int interval, int reads);
    longint t0 = cycle;
    int sends0 = scrub_sends;
    int passes0 = m_passes;
    int revs0 = scrub_rev_reads;
    logic [31:0] value;
    bit err;
    gran = g;
    csr_chan_gran <= 3'(g);
    reg_write(REG_SCRUB_POS, pos);
    reg_read(REG_SCRUB_POS, value);
    reg_write(REG_SCRUB_CTRL, {16'(interval), 16'd1});
    reg_access(1, REG_SCRUB_POS, 32'h1234_5678, 4'hF, value, err);
    check(err, $sformatf("%s: position written while enabled", name));
    while (scrub_sends - sends0 < reads && cycle - t0 < SCRUB_WATCHDOG) run(100);
    check(scrub_sends - sends0 >= reads, $sformatf(
          "%s: %0d of %0d reads in %0d cycles", name, scrub_sends - sends0, reads, cycle - t0));
    scrub_stop(name);
    $display("%s: granularity %0d, %0d reads, %0d block entries, %0d passes, %0d cycles", name, g,
             scrub_sends - sends0, scrub_rev_reads - revs0, m_passes - passes0, cycle - t0);
  endtask

  int            seed;
  int            dones;
  logic   [31:0] word;
  bit            access_error;
  longint        t_start;
  int            sends_before;
  int            san_before;
  logic   [10:0] home;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rcfg_san_vld = 0;
    rcfg_san_block = 0;
    rcfg_epoch = 0;
    csr_chan_gran = 0;
    qos_bg_pop = 0;
    mem_r_vld = 0;
    mem_r_rid = '0;
    mem_b_vld = 0;
    mem_b_rid = '0;
    mem_b_err = 0;
    mem_wb_rd_vld = 0;
    mem_wb_rd_slot = 0;
    take_allow = 0;
    rev_allow = 0;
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
    rev_rate = 60;
    gran = 0;
    for (int b = 0; b < 2048; b++) rev_state[b] = PD_BLK_FREE;
    knobs(100, 20, 160, 0, 0);
    scrub_knobs(20, 160, 30, 10, 50);

    run(4);
    rst_n = 1;
    run(50);

    // reset values
    reg_read(REG_SCRUB_CTRL, word);
    check(word == CTRL_RESET, $sformatf("SCRUB_CTRL resets to 0x%08x", word));

    // sanitize alone at two granularities
    knobs(100, 20, 160, 0, 20);
    sanitize("full rate", 11'($urandom), 0, 0);
    knobs(60, 1, 400, 10, 30);
    sanitize("slow grants", 11'($urandom), 1, 0);

    // scrub: a block end, skipped blocks, the next scrubbed block from line 0
    knobs(100, 20, 160, 5, 20);
    for (int g = 0; g < 5; g++) begin
      fill_blocks(2);
      home = 11'($urandom);
      rev_state[home] = (g % 2 == 0) ? PD_BLK_OWNED : PD_BLK_SHARED;
      scrub_walk($sformatf("scrub walk %0d", g), g, {home, 21'h1FFF00 + 21'($urandom_range(0, 200))
                 }, $urandom_range(0, 3), 600);
    end

    // a whole pass: every block skipped but one, entered at line 0 after the wrap
    fill_blocks(0);
    home = 11'($urandom_range(1, 2046));
    rev_state[home] = PD_BLK_SHARED;
    scrub_knobs(2, 60, 50, 20, 30);
    word = m_passes;
    scrub_walk("scrub pass", 2, {home, 21'h1FFFC0}, 0, 64 + 400);
    check(m_passes == word + 1, "scrub pass: no pass counted at the wrap");
    reg_read(REG_SCRUB_POS, word);

    // pacing at the reset interval
    fill_blocks(100);
    knobs(100, 2, 20, 0, 10);
    scrub_knobs(2, 20, 30, 10, 100);
    reg_write(REG_SCRUB_POS, {11'($urandom), 21'd0});
    reg_write(REG_SCRUB_CTRL, CTRL_RESET | 1);
    run(1000);
    sends_before = scrub_sends;
    run(64 * 300);
    check(scrub_sends - sends_before >= 299 && scrub_sends - sends_before <= 301, $sformatf(
          "scrub pacing: %0d reads in 300 intervals of 64", scrub_sends - sends_before));
    $display("scrub pacing: %0d reads in %0d cycles", scrub_sends - sends_before, 64 * 300);
    reg_access(1, REG_SCRUB_CTRL, 32'h0002_0000, 4'b0100, word, access_error);
    run(4000);
    scrub_stop("scrub pacing");

    // out-of-order returns, every return corrected or poisoned, slow write-back takes
    scrub_knobs(1, 300, 70, 30, 5);
    knobs(80, 1, 300, 5, 30);
    fill_blocks(30);
    scrub_walk("scrub slow takes", 3, {11'($urandom), 21'h1FFE00}, 0, 3000);
    scrub_knobs(100, 200, 100, 0, 70);
    scrub_walk("scrub all corrected", 4, {11'($urandom), 21'($urandom)}, 1, 2000);
    check(peak_slots[0] == SLOTS && peak_slots[1] == SLOTS, $sformatf(
          "scrub slots: peak %0d and %0d in use", peak_slots[0], peak_slots[1]));

    // sanitize and scrub share the buffer while grants are scarce
    fill_blocks(100);
    knobs(30, 2, 12, 0, 10);
    scrub_knobs(2, 12, 30, 10, 100);
    gran = 2;
    csr_chan_gran <= 3'd2;
    reg_write(REG_SCRUB_POS, {11'($urandom), 21'd0});
    reg_write(REG_SCRUB_CTRL, 32'd1);
    t_start = cycle;
    sanitize_start(11'($urandom), 2);
    run(2000);
    sends_before = scrub_sends;
    san_before   = san_sends;
    run(40000);
    word = scrub_sends - sends_before;
    check(word * 100 >= 20 * (word + san_sends - san_before), $sformatf(
          "shared buffer: %0d scrub reads and %0d zero writes", word, san_sends - san_before));
    $display("shared buffer: %0d scrub reads and %0d zero writes", word, san_sends - san_before);
    knobs(100, 50, 250, 2, 10);
    scrub_knobs(50, 250, 30, 10, 60);
    sanitize_finish("shared with scrub", t_start, block, 2, 1);
    scrub_stop("shared with scrub");

    cap = 8;
    knobs(100, 2, 12, 5, 50);
    reg_write(REG_SCRUB_CTRL, 32'h0003_0001);
    sanitize("small cap with scrub", 11'($urandom), 2, 0);
    scrub_stop("small cap with scrub");
    cap = 64;
    write_rate = 0;
    knobs(90, 100, 130, 100, 5);
    sanitize("many errors", 11'($urandom), 4, 0);
    check(err_model == 16'hFFFF, $sformatf("error count %0d, expected to saturate", err_model));
    write_rate = 10;

    // PASSES saturates and holds: every block is skipped and the walk restarts on the last line
    // of the pool, so each start wraps once within a few cycles
    fill_blocks(0);
    begin
      automatic int wraps = 0;
      automatic int stuck = 0;
      int passes_before;
      longint t0;
      while (wraps < 65535 + 8 && stuck == 0) begin
        passes_before = m_passes;
        t0 = cycle;
        reg_write(REG_SCRUB_POS, 32'hFFFF_FFFF);
        reg_write(REG_SCRUB_CTRL, 32'd1);
        while (m_pos[31:21] == 11'h7FF && cycle - t0 < 2000) @(posedge clk);
        reg_write(REG_SCRUB_CTRL, 32'd0);
        if (m_pos[31:21] == 11'h7FF) stuck = 1;
        check(m_passes == ((passes_before == 16'hFFFF) ? passes_before : passes_before + 1),
              $sformatf("pass %0d: PASSES model %0d after %0d", wraps, m_passes, passes_before));
        wraps++;
        if (wraps == 65534 || wraps == 65535 + 8) begin
          reg_read(REG_SCRUB_STATUS, word);
          check(word[31:16] == 16'(m_passes), $sformatf(
                "SCRUB_STATUS.PASSES %0d after %0d wraps", word[31:16], wraps));
        end
      end
      check(stuck == 0, "scrub walk did not leave block 2047");
      check(word[31:16] == 16'hFFFF && m_passes == 16'hFFFF, $sformatf(
            "PASSES %0d after %0d wraps, expected to hold at 0xFFFF", word[31:16], wraps));
      $display("scrub passes: %0d wraps, PASSES 0x%04x", wraps, word[31:16]);
    end
    scrub_stop("passes saturated");

    // reset in the middle of a sanitize and a scrub, then a whole sanitize
    dones = done_count;
    knobs(100, 20, 160, 1, 20);
    reg_write(REG_SCRUB_CTRL, 32'd1);
    start_block = 11'($urandom);
    start_gran  = 2;
    start_req   = 1;
    while (!in_san) @(posedge clk);
    start_req = 0;
    run(20000 + $urandom_range(0, 1000));
    rst_n = 0;
    run(3);
    rst_n = 1;
    run(400);
    check(done_count == dones, "done after a reset in the middle of a sanitize");
    reg_read(REG_SCRUB_CTRL, word);
    check(word == CTRL_RESET, $sformatf("SCRUB_CTRL 0x%08x after reset", word));
    reg_read(REG_SCRUB_READS, word);
    check(word == 0, $sformatf("SCRUB_READS %0d after reset", word));
    sanitize("after reset", 11'($urandom), $urandom_range(0, 4), 0);

    check(u_dut.u_log.errors == 0 && u_dut.u_log.grants > 100, $sformatf(
          "log model: %0d errors, %0d reverse reads", u_dut.u_log.errors, u_dut.u_log.grants));
    $display("%0d scrub reads, %0d write-backs, %0d block entries", scrub_sends, wb_taken,
             scrub_rev_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_bg unit test failed");
    $finish;
  end

endmodule

`undef CHECK
