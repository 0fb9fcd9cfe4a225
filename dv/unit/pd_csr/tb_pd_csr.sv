// bench tasks and functions are kept out of line, because inlining each call site
// multiplied the generated code and made the build take a quarter of an hour.
// helpers that the stand-ins and monitors call to read shared state stay inline, as do
// the tasks that drive the DUT directly, so the scheduler sees what they read and write.
/* verilator lint_off IMPURE */
module tb_pd_csr;

  localparam int Watchdog = 400_000;
  localparam int InitCycles = 2048;
  localparam int DecLat = 5;
  localparam int MapLat = 2;
  localparam int DcfgW = 80;
  localparam int LdW = 70;

  // register addresses
  localparam logic [15:0] A_ID = 16'h0000;
  localparam logic [15:0] A_INSTANCE = 16'h0004;
  localparam logic [15:0] A_STATUS = 16'h0008;
  localparam logic [15:0] A_CTRL = 16'h000C;
  localparam logic [15:0] A_FM_STATUS = 16'h0010;
  localparam logic [15:0] A_FM_ENABLE = 16'h0014;
  localparam logic [15:0] A_FM_MASK = 16'h0018;
  localparam logic [15:0] A_PERR_LOG = 16'h001C;
  localparam logic [15:0] A_PORT_ERR = 16'h0020;
  localparam logic [15:0] A_EPOCH_CNT0 = 16'h0024;
  localparam logic [15:0] A_EPOCH_CNT1 = 16'h0028;
  localparam logic [15:0] A_MAP_CMD = 16'h0100;
  localparam logic [15:0] A_COMMIT = 16'h0104;
  localparam logic [15:0] A_RCFG_STATUS = 16'h0108;
  localparam logic [15:0] A_TBL_ADDR = 16'h0110;
  localparam logic [15:0] A_TBL_DATA0 = 16'h0114;
  localparam logic [15:0] A_TBL_DATA1 = 16'h0118;
  localparam logic [15:0] A_SF_CTRL = 16'h0200;
  localparam logic [15:0] A_SF_STATUS = 16'h0204;
  localparam logic [15:0] A_SF_TO_CNT = 16'h0210;

  // block states and refusal codes
  localparam int St_Free = 0;
  localparam int St_Owned = 1;
  localparam int St_Shared = 2;
  localparam int St_Releasing = 3;
  localparam int St_Sanitizing = 4;
  localparam int St_Dirty = 5;
  localparam int E_Init = 1, E_Commit = 2, E_Full = 3, E_Unsupported = 4, E_NotFree = 5;
  localparam int E_Mapped = 6, E_Conflict = 7, E_Field = 8, E_Overlap = 9, E_Beyond = 10;
  localparam int E_Gran = 11, E_Cap = 12, E_Park = 13, E_Weight = 14, E_Share = 15;

  // map commands and forward entry fields
  localparam int Op_AddOwned = 1, Op_AddSharer = 2, Op_RemoveSharer = 3, Op_ClearOmh = 4;
  localparam int Op_Release = 5;
  localparam int F_Omh = 11, F_Shared = 12, F_Valid = 13;

  // fabric-manager interrupt bits
  localparam int Fm_SnpTimeout = 16, Fm_ShareDone = 32, Fm_ReleaseDone = 64;
  localparam int Fm_UnshareDone = 128, Fm_ErrLog = 256, Fm_DirtyAddDone = 512;

  // forwarded regions
  localparam logic [15:0] A_BG = 16'h0300;
  localparam logic [15:0] A_TEL = 16'h0400;

  logic                clk;
  logic                rst_n;

  // apb
  logic                psel;
  logic                penable;
  logic                pwrite;
  logic [        15:0] paddr;
  logic [        31:0] pwdata;
  logic [         3:0] pstrb;
  logic [        31:0] prdata;
  logic                pready;
  logic                pslverr;

  // block status
  logic [         1:0] instance_id;
  logic [         3:0] host_ready;
  logic [         3:0] hin_port_rst;
  logic [         3:0] hin_perr_vld;
  logic [        11:0] hin_perr_kind;
  logic [        63:0] hin_perr_tag;
  logic [         3:0] hin_perr_lost;
  logic [         3:0] bg_err_event;
  logic [         3:0] irq_host;
  logic                irq_fm;

  // qos vectors
  logic [        39:0] csr_qos_weight;
  logic [        79:0] csr_qos_peak_int;
  logic [       119:0] csr_qos_peak_tol;
  logic [        79:0] csr_qos_sust_int;
  logic [       119:0] csr_qos_sust_tol;
  logic [        79:0] csr_qos_guar_int;
  logic [       119:0] csr_qos_guar_lim;
  logic [        89:0] csr_qos_cap;
  logic [        69:0] csr_qos_park;
  logic [       107:0] csr_qos_load_thr;

  // csr to rcfg
  logic [        15:0] csr_dec_en;
  logic [        47:0] csr_dec_ways;
  logic [        47:0] csr_dec_gran;
  logic [        63:0] csr_dec_pos;
  logic [       383:0] csr_dec_base;
  logic [       175:0] csr_dec_size;
  logic [       159:0] csr_dec_dbase;
  logic [         2:0] csr_chan_gran;
  logic                csr_rc_req;
  logic [         1:0] csr_rc_kind;
  logic [        31:0] csr_rc_wdata;
  logic [        10:0] csr_tbl_index;
  logic [         1:0] csr_tbl_host;
  logic                csr_tbl_sel;
  logic                rcfg_rc_done;
  logic                rcfg_rc_err;
  logic [         3:0] rcfg_rc_code;
  logic [         3:0] rcfg_rc_index;
  logic [        31:0] rcfg_rc_rdata;
  logic [        20:0] rcfg_tbl_data1;
  logic                rcfg_init_done;
  logic                rcfg_commit_busy;
  logic [         3:0] rcfg_queued;
  logic                rcfg_chan_lock;
  logic                rcfg_commit_done;
  logic                rcfg_epoch;
  logic [        15:0] rcfg_epoch_cnt0;
  logic [        15:0] rcfg_epoch_cnt1;

  // path
  logic [         3:0] rcfg_hold;
  logic [16*DcfgW-1:0] rcfg_dcfg;
  logic [         2:0] rcfg_chan_gran;
  logic [         3:0] dec_busy;
  logic [         3:0] dec_vld;
  logic [        31:0] dec_idx;
  logic [         7:0] dec_op;
  logic [        27:0] dec_slot;
  logic [         3:0] dec_perr;
  logic [         3:0] dec_err;
  logic [       127:0] dec_dpa_line;
  logic [         3:0] map_req_vld;
  logic [         3:0] map_req_chan;
  logic [   4*LdW-1:0] map_req_desc;
  logic [         3:0] map_err_vld;
  logic [        31:0] map_err_idx;
  logic [         7:0] map_err_status;
  logic [         3:0] map_slot_free_vld;
  logic [        27:0] map_slot_free;
  logic [         3:0] map_busy;
  logic [         1:0] mem_r_vld;
  logic [         1:0] mem_b_vld;
  logic [         1:0] mem_r_epoch;
  logic [         1:0] mem_b_epoch;

  // table ports
  logic [         3:0] rcfg_fwd_en;
  logic                rcfg_fwd_we;
  logic [        43:0] rcfg_fwd_addr;
  logic [        63:0] rcfg_fwd_wdata;
  logic [        63:0] map_fwd_rdata;
  logic                rcfg_rev_en;
  logic                rcfg_rev_we;
  logic [        10:0] rcfg_rev_addr;
  logic [        52:0] rcfg_rev_wdata;
  logic [        52:0] map_rev_rdata;

  // snoop filter side
  logic                sf_rev_req;
  logic [        10:0] sf_rev_addr;
  logic                map_rev_gnt;
  // snoop pipe 1 reads the table copy, which this bench leaves idle
  logic                copy_gnt;
  logic                sf_to_vld;
  logic [         3:0] sf_to_hosts;
  logic [         6:0] sf_trk_count;
  logic [        15:0] csr_sf_tick;
  logic                rcfg_share_busy;
  logic                rcfg_share_done;
  logic                rcfg_release_done;
  logic                rcfg_unshare_done;
  logic                rcfg_dirty_add_done;
  logic                bg_fm_event;

  // forwarding buses
  logic                csr_bg_req;
  logic                csr_bg_we;
  logic [         7:0] csr_bg_addr;
  logic [        31:0] csr_bg_wdata;
  logic [         3:0] csr_bg_strb;
  logic                bg_csr_done;
  logic [        31:0] bg_csr_rdata;
  logic                bg_csr_err;
  logic                csr_tel_req;
  logic                csr_tel_we;
  logic [         9:0] csr_tel_addr;
  logic [        31:0] csr_tel_wdata;
  logic [         3:0] csr_tel_strb;
  logic                tel_csr_done;
  logic [        31:0] tel_csr_rdata;
  logic                tel_csr_err;

  // sweeps and sanitize
  logic                rcfg_sw_vld;
  logic [        10:0] rcfg_sw_block;
  logic                rcfg_sw_host_only;
  logic [         1:0] rcfg_sw_host;
  logic                sf_sw_busy;
  logic                sf_sw_done;
  logic                rcfg_san_vld;
  logic [        10:0] rcfg_san_block;
  logic                bg_san_busy;
  logic                bg_san_done;

  pd_csr u_csr (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_psel           (psel),
      .apb_penable        (penable),
      .apb_pwrite         (pwrite),
      .apb_paddr          (paddr),
      .apb_pwdata         (pwdata),
      .apb_pstrb          (pstrb),
      .apb_pprot          (3'd0),
      .apb_prdata         (prdata),
      .apb_pready         (pready),
      .apb_pslverr        (pslverr),
      .instance_id        (instance_id),
      .host_ready         (host_ready),
      .hin_port_rst       (hin_port_rst),
      .hin_perr_vld       (hin_perr_vld),
      .hin_perr_kind      (hin_perr_kind),
      .hin_perr_tag       (hin_perr_tag),
      .hin_perr_lost      (hin_perr_lost),
      .bg_err_event       (bg_err_event),
      .sf_to_vld          (sf_to_vld),
      .sf_to_hosts        (sf_to_hosts),
      .sf_trk_count       (sf_trk_count),
      .irq_host           (irq_host),
      .irq_fm             (irq_fm),
      .csr_qos_weight     (csr_qos_weight),
      .csr_qos_peak_int   (csr_qos_peak_int),
      .csr_qos_peak_tol   (csr_qos_peak_tol),
      .csr_qos_sust_int   (csr_qos_sust_int),
      .csr_qos_sust_tol   (csr_qos_sust_tol),
      .csr_qos_guar_int   (csr_qos_guar_int),
      .csr_qos_guar_lim   (csr_qos_guar_lim),
      .csr_qos_cap        (csr_qos_cap),
      .csr_qos_park       (csr_qos_park),
      .csr_qos_load_thr   (csr_qos_load_thr),
      .csr_sf_tick        (csr_sf_tick),
      .csr_dec_en         (csr_dec_en),
      .csr_dec_ways       (csr_dec_ways),
      .csr_dec_gran       (csr_dec_gran),
      .csr_dec_pos        (csr_dec_pos),
      .csr_dec_base       (csr_dec_base),
      .csr_dec_size       (csr_dec_size),
      .csr_dec_dbase      (csr_dec_dbase),
      .csr_chan_gran      (csr_chan_gran),
      .csr_rc_req         (csr_rc_req),
      .csr_rc_kind        (csr_rc_kind),
      .csr_rc_wdata       (csr_rc_wdata),
      .csr_tbl_index      (csr_tbl_index),
      .csr_tbl_host       (csr_tbl_host),
      .csr_tbl_sel        (csr_tbl_sel),
      .rcfg_rc_done       (rcfg_rc_done),
      .rcfg_rc_err        (rcfg_rc_err),
      .rcfg_rc_code       (rcfg_rc_code),
      .rcfg_rc_index      (rcfg_rc_index),
      .rcfg_rc_rdata      (rcfg_rc_rdata),
      .rcfg_tbl_data1     (rcfg_tbl_data1),
      .rcfg_init_done     (rcfg_init_done),
      .rcfg_commit_busy   (rcfg_commit_busy),
      .rcfg_share_busy    (rcfg_share_busy),
      .rcfg_share_done    (rcfg_share_done),
      .rcfg_release_done  (rcfg_release_done),
      .rcfg_unshare_done  (rcfg_unshare_done),
      .rcfg_dirty_add_done(rcfg_dirty_add_done),
      .bg_fm_event        (bg_fm_event),
      .csr_bg_req         (csr_bg_req),
      .csr_bg_we          (csr_bg_we),
      .csr_bg_addr        (csr_bg_addr),
      .csr_bg_wdata       (csr_bg_wdata),
      .csr_bg_strb        (csr_bg_strb),
      .bg_csr_done        (bg_csr_done),
      .bg_csr_rdata       (bg_csr_rdata),
      .bg_csr_err         (bg_csr_err),
      .csr_tel_req        (csr_tel_req),
      .csr_tel_we         (csr_tel_we),
      .csr_tel_addr       (csr_tel_addr),
      .csr_tel_wdata      (csr_tel_wdata),
      .csr_tel_strb       (csr_tel_strb),
      .tel_csr_done       (tel_csr_done),
      .tel_csr_rdata      (tel_csr_rdata),
      .tel_csr_err        (tel_csr_err),
      .rcfg_queued        (rcfg_queued),
      .rcfg_chan_lock     (rcfg_chan_lock),
      .rcfg_commit_done   (rcfg_commit_done),
      .rcfg_epoch         (rcfg_epoch),
      .rcfg_epoch_cnt0    (rcfg_epoch_cnt0),
      .rcfg_epoch_cnt1    (rcfg_epoch_cnt1)
  );

  pd_rcfg u_rcfg (
      .clk                (clk),
      .rst_n              (rst_n),
      .csr_rc_req         (csr_rc_req),
      .csr_rc_kind        (csr_rc_kind),
      .csr_rc_wdata       (csr_rc_wdata),
      .csr_tbl_index      (csr_tbl_index),
      .csr_tbl_host       (csr_tbl_host),
      .csr_tbl_sel        (csr_tbl_sel),
      .rcfg_rc_done       (rcfg_rc_done),
      .rcfg_rc_err        (rcfg_rc_err),
      .rcfg_rc_code       (rcfg_rc_code),
      .rcfg_rc_index      (rcfg_rc_index),
      .rcfg_rc_rdata      (rcfg_rc_rdata),
      .rcfg_tbl_data1     (rcfg_tbl_data1),
      .csr_dec_en         (csr_dec_en),
      .csr_dec_ways       (csr_dec_ways),
      .csr_dec_gran       (csr_dec_gran),
      .csr_dec_pos        (csr_dec_pos),
      .csr_dec_base       (csr_dec_base),
      .csr_dec_size       (csr_dec_size),
      .csr_dec_dbase      (csr_dec_dbase),
      .csr_chan_gran      (csr_chan_gran),
      .rcfg_init_done     (rcfg_init_done),
      .rcfg_commit_busy   (rcfg_commit_busy),
      .rcfg_share_busy    (rcfg_share_busy),
      .rcfg_share_done    (rcfg_share_done),
      .rcfg_release_done  (rcfg_release_done),
      .rcfg_unshare_done  (rcfg_unshare_done),
      .rcfg_dirty_add_done(rcfg_dirty_add_done),
      .rcfg_queued        (rcfg_queued),
      .rcfg_chan_lock     (rcfg_chan_lock),
      .rcfg_commit_done   (rcfg_commit_done),
      .rcfg_epoch_cnt0    (rcfg_epoch_cnt0),
      .rcfg_epoch_cnt1    (rcfg_epoch_cnt1),
      .rcfg_hold          (rcfg_hold),
      .rcfg_dcfg          (rcfg_dcfg),
      .rcfg_chan_gran     (rcfg_chan_gran),
      .rcfg_epoch         (rcfg_epoch),
      .dec_busy           (dec_busy),
      .map_busy           (map_busy),
      .map_req_vld        (map_req_vld),
      .map_req_desc       (map_req_desc),
      .mem_r_vld          (mem_r_vld),
      .mem_r_epoch        (mem_r_epoch),
      .mem_b_vld          (mem_b_vld),
      .mem_b_epoch        (mem_b_epoch),
      .rcfg_fwd_en        (rcfg_fwd_en),
      .rcfg_fwd_we        (rcfg_fwd_we),
      .rcfg_fwd_addr      (rcfg_fwd_addr),
      .rcfg_fwd_wdata     (rcfg_fwd_wdata),
      .map_fwd_rdata      (map_fwd_rdata),
      .rcfg_rev_en        (rcfg_rev_en),
      .rcfg_rev_we        (rcfg_rev_we),
      .rcfg_rev_addr      (rcfg_rev_addr),
      .rcfg_rev_wdata     (rcfg_rev_wdata),
      .map_rev_rdata      (map_rev_rdata),
      .rcfg_sw_vld        (rcfg_sw_vld),
      .rcfg_sw_block      (rcfg_sw_block),
      .rcfg_sw_host_only  (rcfg_sw_host_only),
      .rcfg_sw_host       (rcfg_sw_host),
      .sf_sw_busy         (sf_sw_busy),
      .sf_sw_done         (sf_sw_done),
      .rcfg_san_vld       (rcfg_san_vld),
      .rcfg_san_block     (rcfg_san_block),
      .bg_san_busy        (bg_san_busy),
      .bg_san_done        (bg_san_done)
  );

  pd_map u_map (
      .clk              (clk),
      .rst_n            (rst_n),
      .dec_vld          (dec_vld),
      .dec_idx          (dec_idx),
      .dec_op           (dec_op),
      .dec_slot         (dec_slot),
      .dec_perr         (dec_perr),
      .dec_err          (dec_err),
      .dec_dpa_line     (dec_dpa_line),
      .rcfg_chan_gran   (rcfg_chan_gran),
      .rcfg_epoch       (rcfg_epoch),
      .map_req_vld      (map_req_vld),
      .map_req_chan     (map_req_chan),
      .map_req_desc     (map_req_desc),
      .map_err_vld      (map_err_vld),
      .map_err_idx      (map_err_idx),
      .map_err_status   (map_err_status),
      .map_slot_free_vld(map_slot_free_vld),
      .map_slot_free    (map_slot_free),
      .map_busy         (map_busy),
      .rcfg_fwd_en      (rcfg_fwd_en),
      .rcfg_fwd_we      (rcfg_fwd_we),
      .rcfg_fwd_addr    (rcfg_fwd_addr),
      .rcfg_fwd_wdata   (rcfg_fwd_wdata),
      .map_fwd_rdata    (map_fwd_rdata),
      .rcfg_rev_en      (rcfg_rev_en),
      .rcfg_rev_we      (rcfg_rev_we),
      .rcfg_rev_addr    (rcfg_rev_addr),
      .rcfg_rev_wdata   (rcfg_rev_wdata),
      .map_rev_rdata    (map_rev_rdata),
      .map_rev_copy_rdata(),
      .sf_rev_req       ({1'b0, sf_rev_req}),
      .sf_rev_addr      ({11'd0, sf_rev_addr}),
      .map_rev_gnt      ({copy_gnt, map_rev_gnt}),
      .bg_rev_req       (1'b0),
      .bg_rev_addr      (11'd0),
      .map_rev_bg_gnt   ()
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned ncycle = 0;
  always @(posedge clk) ncycle <= ncycle + 1;

  int passed = 0;
  int failed = 0;
  int code_seen  [16];

  function automatic void check(bit cond, string msg);
    // verilator no_inline_task
    if (cond) passed++;
    else begin
      failed++;
      if (failed <= 200) $display("FAIL cycle %0d: %s", ncycle, msg);
    end
  endfunction

  initial begin
    #(Watchdog * 10);
    $display("watchdog: test still running after %0d cycles", Watchdog);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

  // reference model

  // decoder shadows, decoder i = host * 4 + d
  typedef struct {
    bit en;
    int ways;
    int gran;
    int pos;
    longint base;
    int size;
    int dbase;
  } dec_t;

  typedef struct {
    int op;
    int host;
    int hblk;
    int pool;
  } cmd_t;

  dec_t shadow[16];
  logic [16*DcfgW-1:0] exp_dcfg;
  logic [15:0] fwd[4][2048];
  int rev_state[2048];
  int rev_owner[2048];
  int rev_hvalid[2048];
  int rev_hblk[2048][4];
  cmd_t queue[$];
  int exp_last_err;
  int exp_last_index;
  int exp_chan_gran;
  bit gran_locked;
  int exp_fm_enable;
  int exp_fm_mask;
  int exp_fm_status;
  int model_epoch;

  // new sharers whose forward entries wait for the drain
  cmd_t pend_sharers[$];

  // commands with work after the commit (remove sharer, release, dirty add), in queue order
  typedef struct {
    int op;
    int host;
    int hblk;
    int pool;
    bit last;
    int owner;
  } job_t;

  // sweep (kind 0) and sanitize (kind 1) requests, expected and seen
  typedef struct {
    int kind;
    int block;
    bit host_only;
    int host;
  } event_t;

  job_t jobs[$];
  event_t ev_exp[$];
  event_t ev_seen[$];
  bit sw_done_blk[2048];
  bit san_done_blk[2048];

  // future forward entries of jobs, which turn valid or private when the job ends
  typedef struct {
    int host;
    int hblk;
    logic [15:0] entry;
  } entry_t;
  entry_t pend_entries[$];

  // qos: requester r, registers 0 (weight) to 9 (load thresholds)
  int qos[5][10];

  function automatic int ways_value(int code);
    // verilator no_inline_task
    case (code)
      0: return 1;
      1: return 2;
      2: return 4;
      3: return 8;
      4: return 3;
      5: return 6;
      6: return 12;
      default: return 0;
    endcase
  endfunction

  function automatic void model_reset();
    // verilator no_inline_task
    foreach (shadow[i]) shadow[i] = '{0, 0, 0, 0, 0, 0, 0};
    exp_dcfg = '0;
    for (int h = 0; h < 4; h++) for (int b = 0; b < 2048; b++) fwd[h][b] = '0;
    for (int b = 0; b < 2048; b++) begin
      rev_state[b]  = St_Dirty;
      rev_owner[b]  = 0;
      rev_hvalid[b] = 0;
      for (int h = 0; h < 4; h++) rev_hblk[b][h] = 0;
    end
    queue.delete();
    pend_sharers.delete();
    jobs.delete();
    ev_exp.delete();
    ev_seen.delete();
    pend_entries.delete();
    model_epoch = 0;
    exp_last_err = 0;
    exp_last_index = 0;
    exp_chan_gran = 0;
    gran_locked = 0;
    exp_fm_enable = 0;
    exp_fm_mask = 0;
    exp_fm_status = 0;
    for (int r = 0; r < 5; r++) begin
      qos[r][0] = 1;
      for (int q = 1; q < 7; q++) qos[r][q] = 0;
      qos[r][7] = (r == 4) ? (64 | (64 << 16)) : (48 | (48 << 16));
      qos[r][8] = (r == 4) ? (8 | (8 << 16)) : (14 | (14 << 16));
      qos[r][9] = (r == 4) ? 0 : (24 | (48 << 10) | (72 << 20));
    end
  endfunction

  // commit checks in the order the specification lists them
  function automatic void model_commit_check(output int code, output int index);
    // verilator no_inline_task
    longint lim[16];
    int dlim[16];
    code  = 0;
    index = 0;
    for (int i = 0; i < 16; i++) begin
      dec_t s = shadow[i];
      lim[i]  = s.base + longint'(s.size) * ways_value(s.ways);
      dlim[i] = s.dbase + s.size;
    end
    for (int i = 0; i < 16; i++) begin
      dec_t s = shadow[i];
      if (!s.en) continue;
      if (s.size == 0 || s.ways > 6 || s.gran > 6 || s.pos >= ways_value(s.ways)) begin
        code = E_Field;
      end else if (lim[i] > (longint'(1) << 24) || dlim[i] > 1024) begin
        code = E_Beyond;
      end else begin
        for (int k = (i / 4) * 4; k < i; k++) begin
          if (!shadow[k].en) continue;
          if ((shadow[k].base < lim[i] && s.base < lim[k]) ||
              (shadow[k].dbase < dlim[i] && s.dbase < dlim[k]))
            code = E_Overlap;
        end
      end
      if (code != 0) begin
        index = i;
        return;
      end
    end
    // decoders that move or disable an active range holding a mapped block of their host
    for (int i = 0; i < 16; i++) begin
      logic [DcfgW-1:0] act = exp_dcfg[i*DcfgW+:DcfgW];
      if (!act[0] || act == next_dcfg(i)) continue;
      for (int b = 2 * int'(act[68:59]); b < 2 * int'(act[79:69]) && b < 2048; b++) begin
        if (fwd[i/4][b][F_Valid]) begin
          code  = E_Unsupported;
          index = i;
          return;
        end
      end
    end
    // queued commands: add owned against the tables before the commit; add sharer against
    // the block's state and owner as left by the earlier commands and its host's valid bit and
    // entry before the commit; clear owner-may-hold against the block as left; code 7 last
    begin
      int st [int];
      int own[int];
      bit omh[int];
      int hv [int];
      foreach (queue[n]) begin
        cmd_t c = queue[n];
        bit   conflict = 0;
        int   s_left;
        int   o_left;
        bit   m_left;
        int   v_left;
        s_left = st.exists(c.pool) ? st[c.pool] : rev_state[c.pool];
        o_left = own.exists(c.pool) ? own[c.pool] : rev_owner[c.pool];
        m_left = omh.exists(c.pool) ? omh[c.pool] : block_omh(c.pool);
        v_left = hv.exists(c.pool) ? hv[c.pool] : rev_hvalid[c.pool];
        for (int j = 0; j < n; j++) begin
          cmd_t e = queue[j];
          bit   maps = (e.op == Op_AddOwned) || (e.op == Op_AddSharer);
          bit   same_hblk = (e.host == c.host) && (e.hblk == c.hblk);
          if (c.op == Op_AddOwned && (e.pool == c.pool || (maps && same_hblk))) conflict = 1;
          if (c.op == Op_AddSharer && maps && (same_hblk || (e.pool == c.pool && e.host == c.host)))
            conflict = 1;
          if (e.pool == c.pool && (unmaps(e.op) || unmaps(c.op))) conflict = 1;
        end
        case (c.op)
          Op_AddOwned: begin
            if (rev_state[c.pool] != St_Free && rev_state[c.pool] != St_Dirty) code = E_NotFree;
            else if (fwd[c.host][c.hblk][F_Valid]) code = E_Mapped;
            else if (conflict) code = E_Conflict;
          end
          Op_AddSharer: begin
            if (s_left != St_Owned && s_left != St_Shared) code = E_Share;
            else if (o_left == c.host || rev_hvalid[c.pool][c.host]) code = E_Share;
            else if (fwd[c.host][c.hblk][F_Valid]) code = E_Mapped;
            else if (conflict) code = E_Conflict;
          end
          Op_RemoveSharer: begin
            if (s_left != St_Shared || o_left == c.host || !v_left[c.host]) code = E_Share;
            else if (conflict) code = E_Conflict;
          end
          Op_Release: begin
            if (s_left != St_Owned && s_left != St_Shared) code = E_Share;
            else if (conflict) code = E_Conflict;
          end
          default: begin
            if (s_left != St_Shared || !m_left) code = E_Share;
            else if (conflict) code = E_Conflict;
          end
        endcase
        if (code != 0) begin
          index = n;
          return;
        end
        case (c.op)
          Op_AddOwned: begin
            st[c.pool]  = (rev_state[c.pool] == St_Dirty) ? St_Sanitizing : St_Owned;
            own[c.pool] = c.host;
            omh[c.pool] = 0;
            hv[c.pool]  = 1 << c.host;
          end
          Op_AddSharer: begin
            omh[c.pool] = m_left || (s_left == St_Owned);
            st[c.pool]  = St_Shared;
            own[c.pool] = o_left;
            hv[c.pool]  = v_left | (1 << c.host);
          end
          Op_RemoveSharer: begin
            st[c.pool]  = s_left;
            own[c.pool] = o_left;
            omh[c.pool] = m_left;
            hv[c.pool]  = v_left;
          end
          Op_Release: begin
            st[c.pool]  = St_Releasing;
            own[c.pool] = o_left;
            omh[c.pool] = 0;
            hv[c.pool]  = v_left;
          end
          default: begin
            omh[c.pool] = 0;
            st[c.pool]  = s_left;
            own[c.pool] = o_left;
            hv[c.pool]  = v_left;
          end
        endcase
      end
    end
  endfunction

  // owner-may-hold of a block is the flag in its owner's forward entry
  function automatic bit block_omh(int pool);
    // verilator no_inline_task
    if (rev_state[pool] != St_Owned && rev_state[pool] != St_Shared) return 0;
    return fwd[rev_owner[pool]][rev_hblk[pool][rev_owner[pool]]][F_Omh];
  endfunction

  function automatic logic [15:0] fwd_word(int owner, bit shared, bit omh, int pool);
    // verilator no_inline_task
    logic [15:0] v = '0;
    v[15:14] = 2'(owner);
    v[F_Valid] = 1'b1;
    v[F_Shared] = shared;
    v[F_Omh] = omh;
    v[10:0] = 11'(pool);
    return v;
  endfunction

  function automatic bit unmaps(int op);
    // verilator no_inline_task
    return op == Op_RemoveSharer || op == Op_Release;
  endfunction

  // the active setting a commit would load for decoder i
  function automatic logic [DcfgW-1:0] next_dcfg(int i);
    // verilator no_inline_task
    dec_t s = shadow[i];
    longint lim = s.base + longint'(s.size) * ways_value(s.ways);
    int dlim = s.dbase + s.size;
    logic [DcfgW-1:0] v;
    v = '0;
    v[0] = s.en;
    v[3:1] = 3'(s.ways);
    v[6:4] = 3'(s.gran);
    v[10:7] = 4'(s.pos);
    v[34:11] = 24'(s.base);
    v[58:35] = 24'(lim);
    v[68:59] = 10'(s.dbase);
    v[79:69] = 11'(dlim);
    return v;
  endfunction

  function automatic void model_commit_apply();
    // verilator no_inline_task
    bit drains = 0;
    for (int i = 0; i < 16; i++) exp_dcfg[i*DcfgW+:DcfgW] = next_dcfg(i);
    foreach (queue[n]) begin
      cmd_t c = queue[n];
      int   o = rev_owner[c.pool];
      int   ob = rev_hblk[c.pool][o];
      case (c.op)
        Op_AddOwned: begin
          bit dirty = (rev_state[c.pool] == St_Dirty);
          if (dirty) begin
            jobs.push_back('{c.op, c.host, c.hblk, c.pool, 0, c.host});
            ev_exp.push_back('{1, c.pool, 0, 0});
            pend_entries.push_back('{c.host, c.hblk, fwd_word(c.host, 0, 0, c.pool)});
          end else begin
            fwd[c.host][c.hblk] = fwd_word(c.host, 0, 0, c.pool);
          end
          rev_state[c.pool]  = dirty ? St_Sanitizing : St_Owned;
          rev_owner[c.pool]  = c.host;
          rev_hvalid[c.pool] = 1 << c.host;
          for (int h = 0; h < 4; h++) rev_hblk[c.pool][h] = (h == c.host) ? c.hblk : 0;
        end
        Op_RemoveSharer: begin
          bit last = ((rev_hvalid[c.pool] & ~(1 << c.host) & ~(1 << o)) == 0);
          fwd[c.host][rev_hblk[c.pool][c.host]] = '0;
          jobs.push_back('{c.op, c.host, rev_hblk[c.pool][c.host], c.pool, last, o});
          ev_exp.push_back('{0, c.pool, !last, last ? 0 : c.host});
          if (last) pend_entries.push_back('{o, ob, fwd_word(o, 0, 0, c.pool)});
          drains = 1;
        end
        Op_Release: begin
          for (int h = 0; h < 4; h++)
            if ((rev_hvalid[c.pool] >> h) & 1) fwd[h][rev_hblk[c.pool][h]] = '0;
          rev_state[c.pool] = St_Releasing;
          jobs.push_back('{c.op, c.host, 0, c.pool, 0, o});
          ev_exp.push_back('{0, c.pool, 0, 0});
          ev_exp.push_back('{1, c.pool, 0, 0});
          drains = 1;
        end
        Op_AddSharer: begin
          fwd[o][ob][F_Shared] = 1;
          if (rev_state[c.pool] == St_Owned) fwd[o][ob][F_Omh] = 1;
          rev_state[c.pool] = St_Shared;
          rev_hvalid[c.pool] |= 1 << c.host;
          rev_hblk[c.pool][c.host] = c.hblk;
          pend_sharers.push_back(c);
        end
        default: begin
          for (int h = 0; h < 4; h++)
          if ((rev_hvalid[c.pool] >> h) & 1) fwd[h][rev_hblk[c.pool][h]][F_Omh] = 0;
        end
      endcase
    end
    foreach (jobs[n]) begin
      sw_done_blk[jobs[n].pool]  = 0;
      san_done_blk[jobs[n].pool] = 0;
    end
    if (pend_sharers.size() != 0 || drains) model_epoch ^= 1;
    queue.delete();
    gran_locked = 1;
  endfunction

  // the entry a pending sharer gets after the drain
  function automatic logic [15:0] sharer_entry(cmd_t c);
    int o = rev_owner[c.pool];
    return fwd_word(o, 1, fwd[o][rev_hblk[c.pool][o]][F_Omh], c.pool);
  endfunction

  function automatic void model_share_done();
    // verilator no_inline_task
    foreach (pend_sharers[n])
      fwd[pend_sharers[n].host][pend_sharers[n].hblk] = sharer_entry(pend_sharers[n]);
    pend_sharers.delete();
  endfunction

  // tables once every job has ended
  function automatic void model_jobs_done();
    // verilator no_inline_task
    foreach (jobs[n]) begin
      job_t j = jobs[n];
      case (j.op)
        Op_AddOwned: begin
          rev_state[j.pool]   = St_Owned;
          fwd[j.host][j.hblk] = fwd_word(j.host, 0, 0, j.pool);
        end
        Op_RemoveSharer: begin
          rev_hvalid[j.pool] &= ~(1 << j.host);
          rev_hblk[j.pool][j.host] = 0;
          if (j.last) begin
            rev_state[j.pool] = St_Owned;
            fwd[j.owner][rev_hblk[j.pool][j.owner]] = fwd_word(j.owner, 0, 0, j.pool);
          end
        end
        default: begin
          rev_state[j.pool]  = St_Free;
          rev_owner[j.pool]  = 0;
          rev_hvalid[j.pool] = 0;
          for (int h = 0; h < 4; h++) rev_hblk[j.pool][h] = 0;
        end
      endcase
    end
    jobs.delete();
    pend_entries.delete();
  endfunction

  function automatic int count_jobs(int op);
    // verilator no_inline_task
    int n = 0;
    foreach (jobs[k]) if (jobs[k].op == op) n++;
    return n;
  endfunction

  function automatic logic [52:0] model_rev(int b);
    logic [52:0] v = '0;
    v[2:0] = 3'(rev_state[b]);
    v[4:3] = 2'(rev_owner[b]);
    v[8:5] = 4'(rev_hvalid[b]);
    for (int h = 0; h < 4; h++) v[9+11*h+:11] = 11'(rev_hblk[b][h]);
    return v;
  endfunction

  // apb driver

  task automatic apb(input bit write, input logic [15:0] a, input logic [31:0] d, input logic [3:0] s,
                     output logic [31:0] read_value, output bit err);
    int waits;
    @(negedge clk);
    psel = 1;
    penable = 0;
    pwrite = write;
    paddr = a;
    pwdata = d;
    pstrb = s;
    @(negedge clk);
    penable = 1;
    #1;
    waits = 0;
    while (!pready) begin
      @(negedge clk);
      #1;
      waits++;
    end
    // only the command registers, the table read and the forwarded regions may wait
    if (!((write && (a == A_MAP_CMD || a == A_COMMIT)) || (!write && a == A_TBL_DATA0) ||
          (a[1:0] == 0 && a >= A_BG && a < 16'h0800)))
      check(waits == 0, $sformatf("no wait state on 0x%04h", a));
    read_value = prdata;
    err = pslverr;
    @(posedge clk);
    #1;
    psel = 0;
    penable = 0;
  endtask

  task automatic wr(input logic [15:0] a, input logic [31:0] d, output bit err);
    // verilator no_inline_task
    logic [31:0] unused;
    apb(1, a, d, 4'hf, unused, err);
  endtask

  task automatic rd(input logic [15:0] a, output logic [31:0] d, output bit err);
    // verilator no_inline_task
    apb(0, a, 32'd0, 4'h0, d, err);
  endtask

  // Fill PERR_LOG to `fill` entries, then present events of ports 1 and 2 in the cycle in
  // which a PERR_LOG read completes. The read's pop frees one place, so the log has
  // 9 - fill places for them, taken in port order; an event without a place sets LOST at
  // the end of that cycle, and the read returns LOST as it was before.
  task automatic perr_pop_room(input int fill, input string what);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    int room;
    int lost;
    logic [15:0] tags[$];
    int hosts[$];
    int kinds[$];
    logic [11:0] kind_before = hin_perr_kind;
    logic [63:0] tag_before = hin_perr_tag;

    for (int n = 0; n < fill; n++) begin
      @(negedge clk);
      hin_perr_vld  = 4'b0001 << (n % 4);
      hin_perr_kind = {4{3'(n % 5 + 1)}};
      hin_perr_tag  = {4{16'h6000 + 16'(n)}};
      tags.push_back(16'h6000 + 16'(n));
      hosts.push_back(n % 4);
      kinds.push_back(n % 5 + 1);
    end
    @(negedge clk);
    hin_perr_vld = 4'b0000;

    room = 9 - fill;
    lost = (room < 2) ? 1 : 0;
    fork
      rd(A_PERR_LOG, d, err);
      begin
        // the access phase is the second cycle of rd
        @(negedge clk);
        @(negedge clk);
        hin_perr_vld  = 4'b0110;
        hin_perr_kind = {3'd0, 3'd3, 3'd2, 3'd0};
        hin_perr_tag  = {16'h0, 16'h7202, 16'h7101, 16'h0};
        @(negedge clk);
        hin_perr_vld = 4'b0000;
      end
    join
    check(!err && d == {tags[0], 9'd0, 1'b0, 2'(hosts[0]), 3'(kinds[0]), 1'b1}, $sformatf(
          "%s: popping read 0x%08h", what, d));
    void'(tags.pop_front());
    void'(hosts.pop_front());
    void'(kinds.pop_front());
    tags.push_back(16'h7101);
    hosts.push_back(1);
    kinds.push_back(2);
    if (room >= 2) begin
      tags.push_back(16'h7202);
      hosts.push_back(2);
      kinds.push_back(3);
    end
    for (int n = 0; n < tags.size(); n++)
      expect_read(A_PERR_LOG, {tags[n], 9'd0, (n == 0 && lost != 0), 2'(hosts[n]),
                               3'(kinds[n]), 1'b1}, $sformatf("%s: entry %0d", what, n));
    expect_read(A_PERR_LOG, 0, $sformatf("%s: empty", what));
    hin_perr_kind = kind_before;
    hin_perr_tag  = tag_before;
  endtask

  task automatic expect_read(input logic [15:0] a, input logic [31:0] exp, input string what);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    rd(a, d, err);
    check(!err && d == exp, $sformatf(
          "%s: read 0x%04h = 0x%08h err %0d, expected 0x%08h", what, a, d, err, exp));
  endtask

  // LAST_ERR and LAST_INDEX as a refusal leaves them
  function automatic void note_refusal(int code, int index);
    exp_last_err   = code;
    exp_last_index = index;
    code_seen[code]++;
  endfunction

  // a write the model expects to be refused with a code, or accepted (code 0)
  task automatic expect_write(input logic [15:0] a, input logic [31:0] d, input int code,
                              input int index, input string what);
    // verilator no_inline_task
    bit err;
    wr(a, d, err);
    check(err == (code != 0), $sformatf(
          "%s: write 0x%04h err %0d, expected code %0d", what, a, err, code));
    if (code != 0) note_refusal(code, index);
    check_rcfg_status(what);
  endtask

  task automatic check_rcfg_status(input string what);
    // verilator no_inline_task
    logic [31:0] v;
    v = '0;
    v[3:0] = 4'(queue.size());
    v[5] = !rcfg_init_done;
    v[11:8] = 4'(exp_last_err);
    v[15:12] = 4'(exp_last_index);
    expect_read(A_RCFG_STATUS, v, {what, " RCFG_STATUS"});
  endtask

  function automatic logic [31:0] cmd_word(int op, int host, int hblk, int pool);
    // verilator no_inline_task
    return (op << 28) | (host << 24) | (hblk << 12) | pool;
  endfunction

  task automatic push_op(input int op, input int host, input int hblk, input int pool,
                         input string what);
    // verilator no_inline_task
    int code;
    code = (queue.size() == 8) ? E_Full : 0;
    if (code == 0) queue.push_back('{op, host, hblk, pool});
    expect_write(A_MAP_CMD, cmd_word(op, host, hblk, pool), code, 0, what);
  endtask

  task automatic push_cmd(input int host, input int hblk, input int pool, input string what);
    // verilator no_inline_task
    push_op(Op_AddOwned, host, hblk, pool, what);
  endtask

  task automatic discard();
    // verilator no_inline_task
    bit err;
    wr(A_COMMIT, 32'h2, err);
    check(!err, "discard accepted");
    queue.delete();
  endtask

  int commit_done_seen;
  int share_done_seen;
  int release_done_seen;
  int unshare_done_seen;
  int dirty_add_done_seen;
  always @(posedge clk) if (rcfg_commit_done) commit_done_seen++;
  always @(posedge clk) if (rcfg_share_done) share_done_seen++;
  always @(posedge clk) if (rcfg_release_done) release_done_seen++;
  always @(posedge clk) if (rcfg_unshare_done) unshare_done_seen++;
  always @(posedge clk) if (rcfg_dirty_add_done) dirty_add_done_seen++;

  // event counts before the last commit
  int share_count;
  int release_count;
  int unshare_count;
  int dirty_add_count;

  // STATUS read until RCFG_BUSY falls, at most limit times
  task automatic wait_rcfg_idle(input int limit, input string what);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    int polls = 0;
    do begin
      rd(A_STATUS, d, err);
      polls++;
    end while (d[2] && polls < limit);
    check(!d[2], what);
  endtask

  // after a commit that left jobs: busy until every job has ended, then the sweeps and
  // sanitizes seen are exactly those expected, in queue order
  task automatic wait_jobs_done(input string what, input int release_base,
                                input int unshare_base);
    // verilator no_inline_task
    int releases = count_jobs(Op_Release);
    int removes = count_jobs(Op_RemoveSharer);
    int adds = count_jobs(Op_AddOwned);
    wait_rcfg_idle(50000, {what, ": RCFG_BUSY falls after the jobs"});
    repeat (2) @(posedge clk);
    check(release_done_seen == release_base + releases, $sformatf(
          "%s: %0d RELEASE_DONE events, expected %0d",
          what,
          release_done_seen - release_base,
          releases
          ));
    check(unshare_done_seen == unshare_base + removes, $sformatf(
          "%s: %0d UNSHARE_DONE events, expected %0d",
          what,
          unshare_done_seen - unshare_base,
          removes
          ));
    check(dirty_add_done_seen == dirty_add_count + adds, $sformatf(
          "%s: %0d DIRTY_ADD_DONE events, expected %0d",
          what,
          dirty_add_done_seen - dirty_add_count,
          adds
          ));
    check(ev_seen.size() == ev_exp.size(), $sformatf(
          "%s: %0d sweeps and sanitizes, expected %0d", what, ev_seen.size(), ev_exp.size()));
    foreach (ev_exp[n]) begin
      if (n < ev_seen.size())
        check(ev_seen[n] == ev_exp[n], $sformatf(
              "%s: request %0d kind %0d block %0d host only %0d host %0d, expected %0d %0d %0d %0d",
              what,
              n,
              ev_seen[n].kind,
              ev_seen[n].block,
              ev_seen[n].host_only,
              ev_seen[n].host,
              ev_exp[n].kind,
              ev_exp[n].block,
              ev_exp[n].host_only,
              ev_exp[n].host
              ));
    end
    ev_seen.delete();
    ev_exp.delete();
    if (releases > 0 && (exp_fm_enable & Fm_ReleaseDone)) exp_fm_status |= Fm_ReleaseDone;
    if (removes > 0 && (exp_fm_enable & Fm_UnshareDone)) exp_fm_status |= Fm_UnshareDone;
    if (adds > 0 && (exp_fm_enable & Fm_DirtyAddDone)) exp_fm_status |= Fm_DirtyAddDone;
    model_jobs_done();
  endtask

  // after a commit with new sharers: busy until the drain has written every entry
  task automatic wait_share_done(input string what, input int done_count);
    // verilator no_inline_task
    wait_rcfg_idle(5000, {what, ": RCFG_BUSY falls"});
    repeat (2) @(posedge clk);
    check(share_done_seen == done_count + 1, {what, ": one SHARE_DONE event"});
    model_share_done();
    pend_sharers.delete();
    if (exp_fm_enable & Fm_ShareDone) exp_fm_status |= Fm_ShareDone;
  endtask

  task automatic commit(input string what);
    // verilator no_inline_task
    commit_start(what);
    commit_finish(what);
  endtask

  task automatic commit_start(input string what);
    // verilator no_inline_task
    int code;
    int index;
    int done_count;
    bit err;
    model_commit_check(code, index);
    done_count    = commit_done_seen;
    share_count   = share_done_seen;
    release_count = release_done_seen;
    unshare_count = unshare_done_seen;
    dirty_add_count = dirty_add_done_seen;
    wr(A_COMMIT, 32'h1, err);
    check(err == (code != 0), $sformatf(
          "%s: commit err %0d, expected code %0d index %0d", what, err, code, index));
    if (code != 0) begin
      note_refusal(code, index);
    end else begin
      model_commit_apply();
      if ((exp_fm_enable >> 1) & 1) exp_fm_status |= 2;
    end
    repeat (20) @(posedge clk);
    check(commit_done_seen == done_count + (code == 0), {what, ": COMMIT_DONE events"});
    check_rcfg_status(what);
    begin
      bit same = (masked_dcfg(rcfg_dcfg) == masked_dcfg(exp_dcfg));
      if (!same)
        for (int i = 0; i < 16; i++)
        if (rcfg_dcfg[i*DcfgW+:DcfgW] != exp_dcfg[i*DcfgW+:DcfgW])
          $display(
              "  decoder %0d: 0x%020h, expected 0x%020h",
              i,
              rcfg_dcfg[i*DcfgW+:DcfgW],
              exp_dcfg[i*DcfgW+:DcfgW]
          );
      check(same, {what, ": active decoders"});
    end
    check(rcfg_chan_gran == 3'(exp_chan_gran) || !gran_locked, {what, ": channel granularity"});
  endtask

  task automatic commit_finish(input string what);
    // verilator no_inline_task
    if (jobs.size() != 0) begin
      bit sharers = (pend_sharers.size() != 0);
      wait_jobs_done(what, release_count, unshare_count);
      if (sharers) wait_share_done(what, share_count);
    end else if (pend_sharers.size() != 0) begin
      wait_share_done(what, share_count);
    end
  endtask

  // the limits of a disabled decoder are never used
  function automatic logic [16*DcfgW-1:0] masked_dcfg(logic [16*DcfgW-1:0] v);
    // verilator no_inline_task
    for (int i = 0; i < 16; i++) begin
      if (!v[i*DcfgW]) begin
        v[i*DcfgW+35+:24] = '0;
        v[i*DcfgW+69+:11] = '0;
      end
    end
    return v;
  endfunction

  task automatic write_shadow(input int i);
    // verilator no_inline_task
    dec_t s = shadow[i];
    logic [15:0] base = 16'h1000 + 16'(i / 4) * 16'h100 + 16'(i % 4) * 16'h10;
    bit err;
    wr(base + 0, 32'(s.base), err);
    check(!err, "DEC_BASE write");
    wr(base + 4, s.size, err);
    check(!err, "DEC_SIZE write");
    wr(base + 8, {12'd0, 4'(s.pos), 5'd0, 3'(s.gran), 1'b0, 3'(s.ways), 3'd0, s.en}, err);
    check(!err, "DEC_CTRL write");
    wr(base + 12, s.dbase, err);
    check(!err, "DEC_DPA_BASE write");
  endtask

  task automatic check_table(input int sel, input int host, input int index);
    // verilator no_inline_task
    logic [31:0] d0;
    logic [31:0] d1;
    logic [52:0] rv;
    bit err;
    wr(A_TBL_ADDR, (sel << 16) | (host << 12) | index, err);
    check(!err, "TBL_ADDR write");
    rd(A_TBL_DATA0, d0, err);
    check(!err, "TBL_DATA0 read");
    rd(A_TBL_DATA1, d1, err);
    if (sel == 0) begin
      logic [31:0] exp = 32'(fwd[host][index]);
      check(d0 == exp && d1 == 0, $sformatf(
            "forward h%0d[%0d] = 0x%08h, expected 0x%08h", host, index, d0, exp));
    end else begin
      rv = model_rev(index);
      check({d1[20:0], d0} == rv, $sformatf(
            "reverse [%0d] = 0x%014h, expected 0x%014h", index, {d1[20:0], d0}, rv));
    end
  endtask

  // decoder stand-in and scoreboard

  typedef struct {
    int idx;
    int op;
    int slot;
    bit perr;
    bit err;
    logic [31:0] line;
  } dreq_t;

  dreq_t stage[4][DecLat];
  bit stage_vld[4][DecLat];
  dreq_t inflight[4][$];
  bit traffic_on;
  int launch_pct;
  int mapped_out;
  int req_seen;
  int returned;
  int map_ok_seen;
  int map_err_seen;
  int launched_in_hold;

  // one host block per host that traffic favours, or -1
  int hot_hblk[4] = '{-1, -1, -1, -1};

  function automatic dreq_t random_req(int h);
    dreq_t r;
    int hblk;
    r.idx  = $urandom_range(0, 255);
    r.op   = $urandom_range(0, 2);
    r.slot = $urandom_range(0, 127);
    r.perr = ($urandom_range(0, 19) == 0);
    r.err  = !r.perr && ($urandom_range(0, 19) == 0);
    hblk   = ($urandom_range(0, 1) == 0) ? $urandom_range(0, 15) : $urandom_range(0, 2047);
    if (hot_hblk[h] >= 0 && $urandom_range(0, 2) == 0) hblk = hot_hblk[h];
    r.line = {11'(hblk), 21'($urandom())};
    return r;
  endfunction

  always @(posedge clk) begin
    for (int h = 0; h < 4; h++) begin
      for (int s = DecLat - 1; s > 0; s--) begin
        stage[h][s] <= stage[h][s-1];
        stage_vld[h][s] <= stage_vld[h][s-1];
      end
      // the stand-in launches nothing while held, like the ingress unit
      if (traffic_on && rst_n && !rcfg_hold[h] && $urandom_range(0, 99) < launch_pct) begin
        stage[h][0] <= random_req(h);
        stage_vld[h][0] <= 1'b1;
      end else begin
        stage_vld[h][0] <= 1'b0;
      end
    end
  end

  always @(*) begin
    for (int h = 0; h < 4; h++) begin
      dec_vld[h] = rst_n && stage_vld[h][DecLat-1];
      dec_idx[h*8+:8] = 8'(stage[h][DecLat-1].idx);
      dec_op[h*2+:2] = 2'(stage[h][DecLat-1].op);
      dec_slot[h*7+:7] = 7'(stage[h][DecLat-1].slot);
      dec_perr[h] = stage[h][DecLat-1].perr;
      dec_err[h] = stage[h][DecLat-1].err;
      dec_dpa_line[h*32+:32] = stage[h][DecLat-1].line;
      dec_busy[h] = 1'b0;
      for (int s = 0; s < DecLat; s++) dec_busy[h] |= stage_vld[h][s];
    end
  end

  // requests of each epoch mapped and not yet answered by the memory stand-in
  int tb_epoch_cnt  [2];
  bit inflight_epoch[$];
  bit hold_returns;

  // the old epoch has drained once no request of it is in flight
  function automatic bit old_epoch_drained();
    return tb_epoch_cnt[model_epoch^1] == 0;
  endfunction

  // a pending sharer's entry may be written once the old epoch has drained
  function automatic int pending_sharer(int h, int hblk);
    foreach (pend_sharers[n])
      if (pend_sharers[n].host == h && pend_sharers[n].hblk == hblk) return n;
    return -1;
  endfunction

  function automatic int pending_entry(int h, int hblk);
    foreach (pend_entries[n])
      if (pend_entries[n].host == h && pend_entries[n].hblk == hblk) return n;
    return -1;
  endfunction

  function automatic logic [LdW-1:0] expected_desc(int h, dreq_t r, logic [15:0] e);
    logic [LdW-1:0] v;
    logic [20:0] off = r.line[20:0];
    logic [20:0] shifted;
    int g = exp_chan_gran;
    v = '0;
    shifted = off >> (g + 3);
    v[7:0] = 8'(r.idx);
    v[10:8] = 3'(h);
    v[13:11] = 3'(r.op);
    v[33:14] = 20'((shifted << (g + 2)) | (off & ((21'd1 << (g + 2)) - 1)));
    v[44:34] = e[10:0];
    v[51:45] = 7'(r.slot);
    v[53:52] = 2'(h);
    v[54] = e[F_Shared];
    v[55] = e[F_Omh];
    v[66:56] = r.line[31:21];
    v[67] = 1'(model_epoch);
    v[69:68] = e[15:14];
    return v;
  endfunction

  // expected result of each request, from the model tables at the time it leaves
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < 4; h++) begin
        if (map_req_vld[h] || map_err_vld[h]) begin
          dreq_t r;
          int hblk;
          int ps;
          logic [15:0] e;
          bit ok;
          bit either;
          if (inflight[h].size() == 0) begin
            check(0, $sformatf("host %0d: map output with no request", h));
          end else begin
            r = inflight[h].pop_front();
            hblk = int'(r.line[31:21]);
            e = fwd[h][hblk];
            ps = pending_sharer(h, hblk);
            // a new sharer's entry turns valid at some point after the old epoch drained, and
            // a job's entry turns valid or private at some point while the job runs
            either = (ps >= 0) && old_epoch_drained();
            if (either && map_req_vld[h]) e = sharer_entry(pend_sharers[ps]);
            if (pending_entry(h, hblk) >= 0 && map_req_vld[h]) begin
              logic [15:0] later;
              later = pend_entries[pending_entry(h, hblk)].entry;
              if (map_req_desc[h*LdW+54] == later[F_Shared] || !e[F_Valid]) e = later;
              either = !fwd[h][hblk][F_Valid];
            end
            ok = !r.perr && !r.err && e[F_Valid];
            check(
                (map_req_vld[h] == ok && map_err_vld[h] == !ok) ||
                  (either && !r.perr && !r.err && map_err_vld[h]),
                $sformatf(
                "host %0d idx %0d hblk %0d: outcome req %0d err %0d, expected ok %0d",
                h,
                r.idx,
                hblk,
                map_req_vld[h],
                map_err_vld[h],
                ok
                ));
            if (map_req_vld[h]) begin
              logic [LdW-1:0] exp_desc;
              exp_desc = expected_desc(h, r, e);
              check(map_req_desc[h*LdW+:LdW] == exp_desc, $sformatf(
                    "host %0d descriptor 0x%018h, expected 0x%018h",
                    h,
                    map_req_desc[h*LdW+:LdW],
                    exp_desc
                    ));
              check(map_req_chan[h] == r.line[exp_chan_gran+2], $sformatf("host %0d channel", h));
              mapped_out++;
              map_ok_seen++;
            end else begin
              check(map_err_idx[h*8+:8] == 8'(r.idx), "error index");
              check(map_err_status[h*2+:2] == (r.perr ? 2'd2 : 2'd1), "error status");
              check(map_slot_free_vld[h] == (!r.perr && r.op != 0), "slot release");
              if (map_slot_free_vld[h]) check(map_slot_free[h*7+:7] == 7'(r.slot), "released slot");
              map_err_seen++;
            end
          end
        end
        if (dec_vld[h]) inflight[h].push_back(stage[h][DecLat-1]);
      end
    end
  end

  // +trace_tables prints every table write after the initialization sweep
  bit trace_tables;

  always @(posedge clk) begin
    if (trace_tables && rst_n && rcfg_init_done) begin
      for (int h = 0; h < 4; h++)
        if (rcfg_fwd_en[h] && rcfg_fwd_we)
          $display(
              "cycle %0d: forward h%0d[%0d] <= 0x%04h, state %0d",
              ncycle,
              h,
              rcfg_fwd_addr[h*11+:11],
              rcfg_fwd_wdata[h*16+:16],
              u_rcfg.state_q
          );
      if (rcfg_rev_en && rcfg_rev_we)
        $display(
            "cycle %0d: reverse [%0d] <= 0x%014h, state %0d",
            ncycle,
            rcfg_rev_addr,
            rcfg_rev_wdata,
            u_rcfg.state_q
        );
    end
  end

  // a new sharer's forward entry is written only after the old epoch has drained
  int sharer_writes;
  int job_writes;

  always @(posedge clk) begin
    if (rst_n && rcfg_fwd_we && rcfg_init_done) begin
      for (int h = 0; h < 4; h++) begin
        if (rcfg_fwd_en[h]) begin
          int b;
          int ps;
          b  = int'(rcfg_fwd_addr[h*11+:11]);
          ps = pending_sharer(h, b);
          if (pending_entry(h, b) >= 0) begin
            int j;
            j = pending_entry(h, b);
            job_writes++;
            check(rcfg_fwd_wdata[h*16+:16] == pend_entries[j].entry, $sformatf(
                  "job entry h%0d[%0d] = 0x%04h, expected 0x%04h",
                  h,
                  b,
                  rcfg_fwd_wdata[h*16+:16],
                  pend_entries[j].entry
                  ));
            check(
                san_done_blk[pend_entries[j].entry[10:0]] ||
                      sw_done_blk[pend_entries[j].entry[10:0]],
                "job entry written only after its sanitize or sweep");
            check(rcfg_hold == 4'(1 << h),
                  "only the job's host is held while its entry is written");
            fwd[h][b] = pend_entries[j].entry;
            pend_entries.delete(j);
          end else if (ps >= 0 && rcfg_fwd_wdata[h*16+F_Valid]) begin
            sharer_writes++;
            check(old_epoch_drained(), $sformatf(
                  "sharer entry h%0d[%0d] written with %0d requests of the old epoch in flight",
                  h,
                  b,
                  tb_epoch_cnt[model_epoch^1]
                  ));
            check(rcfg_fwd_wdata[h*16+:16] == sharer_entry(pend_sharers[ps]), $sformatf(
                  "sharer entry h%0d[%0d] = 0x%04h, expected 0x%04h",
                  h,
                  b,
                  rcfg_fwd_wdata[h*16+:16],
                  sharer_entry(
                      pend_sharers[ps]
                  )
                  ));
            check(rcfg_hold == 4'(1 << h),
                  "only the new sharer is held while its entry is written");
          end
        end
      end
    end
  end

  // memory returns for mapped requests, each with the epoch it was stamped with
  always @(posedge clk) begin
    if (!rst_n) begin
      req_seen  <= 0;
      returned  <= 0;
      mem_r_vld <= 2'b00;
      mem_b_vld <= 2'b00;
      inflight_epoch.delete();
      tb_epoch_cnt = '{0, 0};
    end else begin
      logic [1:0] r;
      logic [1:0] b;
      logic [1:0] re;
      logic [1:0] be;
      int n;
      n = 0;
      for (int h = 0; h < 4; h++) begin
        if (map_req_vld[h]) begin
          bit e;
          e = map_req_desc[h*LdW+67];
          inflight_epoch.push_back(e);
          tb_epoch_cnt[e]++;
          n++;
        end
      end
      req_seen <= req_seen + n;
      r  = '0;
      b  = '0;
      re = '0;
      be = '0;
      for (int c = 0; c < 2; c++) begin
        if (!hold_returns && inflight_epoch.size() > 0 && $urandom_range(0, 2) == 0) begin
          int i;
          i     = $urandom_range(0, inflight_epoch.size() - 1);
          r[c]  = 1'b1;
          re[c] = inflight_epoch[i];
          tb_epoch_cnt[re[c]]--;
          inflight_epoch.delete(i);
        end
        if (!hold_returns && inflight_epoch.size() > 0 && $urandom_range(0, 2) == 0) begin
          int i;
          i     = $urandom_range(0, inflight_epoch.size() - 1);
          b[c]  = 1'b1;
          be[c] = inflight_epoch[i];
          tb_epoch_cnt[be[c]]--;
          inflight_epoch.delete(i);
        end
      end
      returned <= returned + int'(r[0]) + int'(r[1]) + int'(b[0]) + int'(b[1]);
      mem_r_vld <= r;
      mem_b_vld <= b;
      mem_r_epoch <= re;
      mem_b_epoch <= be;
    end
  end

  // snoop-filter sweep stand-in: one sweep at a time, done after a random delay; it may also
  // be busy on its own (a port-reset clear) with no done pulse
  int sw_delay_max = 40;
  int sw_left;
  bit sw_foreign;
  bit sw_foreign_on;
  int sweeps_started;

  function automatic logic [52:0] rev_backdoor(int b);
    return u_map.u_rev_ram.g_flop.mem_q[b];
  endfunction

  function automatic logic [15:0] fwd_backdoor(int h, int b);
    case (h)
      0: return u_map.g_host[0].u_host.u_fwd_ram.g_flop.mem_q[b];
      1: return u_map.g_host[1].u_host.u_fwd_ram.g_flop.mem_q[b];
      2: return u_map.g_host[2].u_host.u_fwd_ram.g_flop.mem_q[b];
      default: return u_map.g_host[3].u_host.u_fwd_ram.g_flop.mem_q[b];
    endcase
  endfunction

  // no host reaches the block through a valid forward entry
  function automatic bit block_unmapped(int b, logic [52:0] v);
    for (int h = 0; h < 4; h++)
      if (v[5+h] && fwd_backdoor(h, int'(v[9+11*h+:11])) [F_Valid]) return 0;
    return 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_sw_busy <= 1'b0;
      sf_sw_done <= 1'b0;
      sw_left    <= 0;
      sw_foreign <= 1'b0;
    end else begin
      sf_sw_done <= 1'b0;
      if (rcfg_sw_vld) begin
        logic [52:0] v;
        int b;
        b = int'(rcfg_sw_block);
        v = rev_backdoor(b);
        sweeps_started++;
        check(!sf_sw_busy, "sweep started while the filter walker is busy");
        check(old_epoch_drained(), $sformatf(
              "sweep of %0d started with %0d requests of the old epoch in flight",
              b,
              tb_epoch_cnt[model_epoch^1]
              ));
        if (rcfg_sw_host_only) begin
          check(v[2:0] == 3'(St_Shared) && v[5+rcfg_sw_host] && !fwd_backdoor(
                int'(rcfg_sw_host), int'(v[9+11*rcfg_sw_host+:11])) [F_Valid], $sformatf(
                "host sweep of %0d: the reverse entry still maps host %0d, 0x%014h",
                b,
                rcfg_sw_host,
                v
                ));
        end else begin
          check(v[2:0] == 3'(St_Releasing) || v[2:0] == 3'(St_Shared), $sformatf(
                "block sweep of %0d in state %0d", b, v[2:0]));
          if (v[2:0] == 3'(St_Releasing))
            check(block_unmapped(b, v), $sformatf("block %0d swept while still mapped", b));
        end
        ev_seen.push_back('{0, b, rcfg_sw_host_only, rcfg_sw_host_only ? int'(rcfg_sw_host) : 0});
        sf_sw_busy <= 1'b1;
        sw_left    <= $urandom_range(1, sw_delay_max);
      end else if (sf_sw_busy && !sw_foreign) begin
        sw_left <= sw_left - 1;
        if (sw_left == 1) begin
          sf_sw_busy <= 1'b0;
          sf_sw_done <= 1'b1;
          sw_done_blk[int'(rcfg_sw_block)] = 1;
        end
      end else if (sw_foreign) begin
        sw_left <= sw_left - 1;
        if (sw_left == 1) begin
          sf_sw_busy <= 1'b0;
          sw_foreign <= 1'b0;
        end
      end else if (sw_foreign_on && $urandom_range(0, 199) == 0) begin
        sw_foreign <= 1'b1;
        sf_sw_busy <= 1'b1;
        sw_left    <= $urandom_range(1, 60);
      end
    end
  end

  // sanitize stand-in: done after a random delay, or never while san_stall is set
  int san_delay_max = 200;
  int san_left;
  bit san_stall;
  int sanitizes_started;
  int san_block;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_san_busy <= 1'b0;
      bg_san_done <= 1'b0;
      san_left    <= 0;
    end else begin
      bg_san_done <= 1'b0;
      if (rcfg_san_vld) begin
        logic [52:0] v;
        int b;
        b = int'(rcfg_san_block);
        v = rev_backdoor(b);
        sanitizes_started++;
        check(!bg_san_busy, "sanitize started while one runs");
        check(v[2:0] == 3'(St_Sanitizing), $sformatf("sanitize of %0d in state %0d", b, v[2:0]));
        check(block_unmapped(b, v), $sformatf("block %0d sanitized while mapped", b));
        ev_seen.push_back('{1, b, 0, 0});
        if (rev_state[b] == St_Releasing) rev_state[b] = St_Sanitizing;
        san_block = b;
        bg_san_busy <= 1'b1;
        san_left    <= $urandom_range(1, san_delay_max);
      end else if (bg_san_busy && !san_stall) begin
        san_left <= san_left - 1;
        if (san_left == 1) begin
          bg_san_busy <= 1'b0;
          bg_san_done <= 1'b1;
          san_done_blk[san_block] = 1;
        end
      end
    end
  end

  // a background reverse write follows the sweep or sanitize it depends on
  always @(posedge clk) begin
    if (rst_n && rcfg_init_done && rcfg_rev_en && rcfg_rev_we && !rcfg_commit_busy) begin
      int b;
      logic [2:0] st;
      b  = int'(rcfg_rev_addr);
      st = rcfg_rev_wdata[2:0];
      check(rcfg_share_busy, "reverse entry written outside a commit or job");
      if (st == 3'(St_Free) || rev_backdoor(b) [2:0] == 3'(St_Sanitizing))
        check(san_done_blk[b], $sformatf("block %0d leaves sanitizing before its sanitize", b));
      else check(sw_done_blk[b], $sformatf("reverse entry of %0d changed before its sweep", b));
    end
  end

  // forwarded register targets: answer after a random delay with random data and error
  typedef struct {
    bit we;
    int addr;
    logic [31:0] wdata;
    logic [3:0] strb;
  } fwd_req_t;

  fwd_req_t bg_reqs[$];
  fwd_req_t tel_reqs[$];
  int bg_left;
  int tel_left;
  bit bg_pend;
  bit tel_pend;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_csr_done  <= 1'b0;
      tel_csr_done <= 1'b0;
      bg_pend      <= 1'b0;
      tel_pend     <= 1'b0;
    end else begin
      bg_csr_done  <= 1'b0;
      tel_csr_done <= 1'b0;
      if (csr_bg_req) begin
        check(!bg_pend && !csr_tel_req, "one forwarded access at a time");
        bg_reqs.push_back('{csr_bg_we, int'(csr_bg_addr), csr_bg_wdata, csr_bg_strb});
        bg_pend <= 1'b1;
        bg_left <= $urandom_range(0, 6);
      end else if (bg_pend) begin
        bg_left <= bg_left - 1;
        if (bg_left == 0) begin
          bg_pend      <= 1'b0;
          bg_csr_done  <= 1'b1;
          bg_csr_rdata <= $urandom();
          bg_csr_err   <= ($urandom_range(0, 3) == 0);
        end
      end
      if (csr_tel_req) begin
        check(!tel_pend, "one forwarded access at a time");
        tel_reqs.push_back('{csr_tel_we, int'(csr_tel_addr), csr_tel_wdata, csr_tel_strb});
        tel_pend <= 1'b1;
        tel_left <= $urandom_range(0, 6);
      end else if (tel_pend) begin
        tel_left <= tel_left - 1;
        if (tel_left == 0) begin
          tel_pend      <= 1'b0;
          tel_csr_done  <= 1'b1;
          tel_csr_rdata <= $urandom();
          tel_csr_err   <= ($urandom_range(0, 3) == 0);
        end
      end
    end
  end

  // the testbench frees blocks through both arrays of the reverse table, so tests not about
  // sanitizing start from free blocks
  task automatic free_blocks(input int first, input int last);
    for (int b = first; b <= last; b++) begin
      u_map.u_rev_ram.g_flop.mem_q[b]  = '0;
      u_map.u_rev_copy.g_flop.mem_q[b] = '0;
      rev_state[b] = St_Free;
    end
  endtask

  // directed sections

  task automatic reset_block();
    rst_n = 0;
    traffic_on = 0;
    repeat (4) @(posedge clk);
    model_reset();
    @(negedge clk);
    rst_n = 1;
  endtask

  task automatic test_init_busy();
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    longint unsigned start;
    int polls;
    start = ncycle;

    // every table command is refused while the sweep runs
    push_cmd_busy();
    expect_write(A_COMMIT, 32'h1, E_Init, 0, "commit during init");
    rd(A_TBL_DATA0, d, err);
    check(err, "table read refused during init");
    exp_last_err   = E_Init;
    exp_last_index = 0;
    check_rcfg_status("init");
    expect_read(A_STATUS, 32'h0, "STATUS during init");
    expect_write(A_FM_ENABLE, 32'hf, 0, 0, "FM_IRQ_ENABLE during init");
    exp_fm_enable = 15;

    // poll until the sweep ends, then the first command is accepted
    polls = 0;
    do begin
      rd(A_STATUS, d, err);
      polls++;
    end while (!d[0] && polls < 2000);
    check(d[0], "INIT_DONE rises");
    check(ncycle - start >= InitCycles - 4 && ncycle - start <= InitCycles + 40, $sformatf(
          "sweep length %0d cycles", ncycle - start));
    push_cmd(0, 3, 40, "first command after init");
    check(queue.size() == 1, "queued after init");
    exp_fm_status |= 4;
    expect_read(A_FM_STATUS, exp_fm_status, "INIT_DONE interrupt");
    check(irq_fm, "irq_fm on INIT_DONE");
    expect_write(A_FM_STATUS, 32'h4, 0, 0, "clear INIT_DONE");
    exp_fm_status &= ~4;
    check(!irq_fm, "irq_fm cleared");
    discard();
  endtask

  task automatic push_cmd_busy();
    // verilator no_inline_task
    expect_write(A_MAP_CMD, cmd_word(1, 0, 1, 1), E_Init, 0, "map command during init");
  endtask

  task automatic test_reset_values();
    // verilator no_inline_task
    expect_read(A_ID, 32'h5044_0001, "ID");
    expect_read(A_INSTANCE, 32'(instance_id), "INSTANCE");
    expect_read(A_CTRL, 0, "CTRL");
    expect_read(A_FM_MASK, 0, "FM_IRQ_MASK");
    expect_read(A_PERR_LOG, 0, "PERR_LOG empty");
    expect_read(A_PORT_ERR, 0, "PORT_ERR");
    expect_read(A_EPOCH_CNT0, 0, "EPOCH_CNT0");
    expect_read(A_EPOCH_CNT1, 0, "EPOCH_CNT1");
    expect_read(A_TBL_ADDR, 0, "TBL_ADDR");
    for (int r = 0; r < 5; r++) begin
      for (int q = 0; q < ((r == 4) ? 9 : 10); q++) begin
        expect_read(16'h1080 + 16'(r) * 16'h100 + 16'(q) * 4, qos[r][q], $sformatf(
                    "QoS r%0d reg %0d", r, q));
      end
    end
    for (int h = 0; h < 4; h++) begin
      for (int o = 0; o < 64; o += 4) expect_read(16'h1000 + 16'(h) * 16'h100 + 16'(o), 0, "DEC");
      expect_read(16'h10C0 + 16'(h) * 16'h100, 0, "HOST_IRQ_STATUS");
      expect_read(16'h10C4 + 16'(h) * 16'h100, 0, "HOST_IRQ_ENABLE");
      expect_read(16'h10C8 + 16'(h) * 16'h100, 0, "HOST_IRQ_MASK");
    end
  endtask

  task automatic test_bad_access();
    // verilator no_inline_task
    logic [15:0] unmapped[] = '{
        16'h002C,
        16'h010C,
        16'h011C,
        16'h0208,
        16'h020C,
        16'h0220,
        16'h0900,
        16'h1040,
        16'h10A8,
        16'h10CC,
        16'h14A4,
        16'h14C0,
        16'h1400,
        16'h2000,
        16'h0006
    };
    logic [15:0] read_only[] = '{
        A_ID,
        A_INSTANCE,
        A_STATUS,
        A_PERR_LOG,
        A_EPOCH_CNT0,
        A_RCFG_STATUS,
        A_TBL_DATA0,
        A_TBL_DATA1,
        A_SF_STATUS
    };
    logic [31:0] d;
    bit err;
    foreach (unmapped[i]) begin
      rd(unmapped[i], d, err);
      check(err, $sformatf("read of unmapped 0x%04h refused", unmapped[i]));
      wr(unmapped[i], 32'h1, err);
      check(err, $sformatf("write of unmapped 0x%04h refused", unmapped[i]));
    end
    foreach (read_only[i]) begin
      wr(read_only[i], 32'hffff_ffff, err);
      check(err, $sformatf("write of read-only 0x%04h refused", read_only[i]));
    end
    expect_read(A_ID, 32'h5044_0001, "ID unchanged");
    apb(1, A_MAP_CMD, cmd_word(1, 0, 1, 1), 4'h7, d, err);
    check(err, "MAP_CMD with partial strobes refused");
    apb(1, A_COMMIT, 32'h1, 4'h1, d, err);
    check(err, "COMMIT with partial strobes refused");
    rd(A_MAP_CMD, d, err);
    check(err, "MAP_CMD is write-only");
    check_rcfg_status("bad accesses leave LAST_ERR");
  endtask

  task automatic test_commands();
    // verilator no_inline_task
    for (int op = 0; op < 8; op++) begin
      if (op >= Op_AddOwned && op <= Op_Release) continue;
      expect_write(A_MAP_CMD, cmd_word(op, 1, 2, 3), E_Unsupported, 0, $sformatf("op %0d", op));
    end
    for (int n = 0; n < 9; n++) push_cmd(n % 4, 100 + n, 300 + n, "fill queue");
    check(queue.size() == 8, "queue holds eight");
    discard();
    check_rcfg_status("after discard");
  endtask

  task automatic test_chan_gran();
    // verilator no_inline_task
    expect_write(A_CTRL, 32'h5, E_Gran, 0, "CHAN_GRAN 5");
    expect_write(A_CTRL, 32'h7, E_Gran, 0, "CHAN_GRAN 7");
    expect_write(A_CTRL, 32'h2, 0, 0, "CHAN_GRAN 2");
    exp_chan_gran = 2;
    expect_read(A_CTRL, 32'h2, "CTRL");
  endtask

  // a valid layout: host h decoder d at HPA 64*d + 512*h, DPA 128*d + 8*h (units of 256 MB)
  function automatic void valid_layout();
    // verilator no_inline_task
    for (int i = 0; i < 16; i++) begin
      int h = i / 4;
      int d = i % 4;
      shadow[i].en = (d < 2) || (h == 0);
      shadow[i].ways = $urandom_range(0, 6);
      shadow[i].gran = $urandom_range(0, 6);
      shadow[i].pos = $urandom_range(0, ways_value(shadow[i].ways) - 1);
      shadow[i].size = $urandom_range(1, 5);
      shadow[i].base = 64 * d + 512 * h;
      shadow[i].dbase = 128 * d + 8 * h;
    end
  endfunction

  task automatic write_all_shadows();
    // verilator no_inline_task
    for (int i = 0; i < 16; i++) write_shadow(i);
  endtask

  task automatic test_decoder_refusals();
    // verilator no_inline_task
    dec_t keep;
    dec_t keep12;
    valid_layout();
    write_all_shadows();

    // field ranges
    keep = shadow[6];
    shadow[6].size = 0;
    write_shadow(6);
    commit("size zero");
    shadow[6] = keep;
    shadow[6].ways = 7;
    write_shadow(6);
    commit("ways code 7");
    shadow[6] = keep;
    shadow[6].gran = 7;
    write_shadow(6);
    commit("granularity code 7");
    shadow[6] = keep;
    shadow[6].ways = 4;
    shadow[6].pos = 3;
    write_shadow(6);
    commit("position beyond ways");
    shadow[6] = keep;
    write_shadow(6);

    // beyond the host space and the pool
    keep = shadow[9];
    shadow[9].base = 24'hffffff;
    shadow[9].ways = 0;
    shadow[9].size = 2;
    write_shadow(9);
    commit("beyond 2^52");
    shadow[9].base = 24'hfffffe;
    write_shadow(9);
    commit("ends at 2^52");
    shadow[9] = keep;
    shadow[9].dbase = 1020;
    shadow[9].size = 5;
    write_shadow(9);
    commit("beyond the pool");
    shadow[9].size = 4;
    write_shadow(9);
    commit("ends at the pool");
    shadow[9] = keep;
    write_shadow(9);

    // overlaps within one host, none across hosts
    keep = shadow[13];
    shadow[13].base = shadow[12].base;
    write_shadow(13);
    commit("HPA overlap");
    shadow[13] = keep;
    shadow[13].dbase = shadow[12].dbase;
    write_shadow(13);
    commit("DPA overlap");
    shadow[13] = keep;
    shadow[13].dbase = shadow[9].dbase;
    shadow[13].base = shadow[9].base;
    write_shadow(13);
    commit("overlap across hosts is allowed");
    shadow[13] = keep;
    keep12 = shadow[12];
    shadow[13].base = shadow[12].base + shadow[12].size * ways_value(shadow[12].ways);
    shadow[13].dbase = shadow[12].dbase + shadow[12].size;
    write_shadow(13);
    commit("touching ranges are allowed");
    shadow[12].base  = shadow[13].base + shadow[13].size * ways_value(shadow[13].ways);
    shadow[12].dbase = shadow[13].dbase + shadow[13].size;
    write_shadow(12);
    commit("touching ranges in reverse order");
    shadow[12].base = shadow[12].base - 1;
    write_shadow(12);
    commit("one unit of HPA overlap");
    shadow[12].base  = shadow[12].base + 1;
    shadow[12].dbase = shadow[12].dbase - 1;
    write_shadow(12);
    commit("one unit of DPA overlap");
    shadow[12] = keep12;
    shadow[13] = keep;
    write_shadow(12);
    write_shadow(13);
    commit("valid layout");
  endtask

  task automatic test_random_decoders(input int rounds);
    // verilator no_inline_task
    for (int n = 0; n < rounds; n++) begin
      valid_layout();
      for (int f = $urandom_range(0, 2); f > 0; f--) begin
        int i = $urandom_range(0, 15);
        case ($urandom_range(
            0, 6
        ))
          0: shadow[i].size = 0;
          1: shadow[i].pos = $urandom_range(0, 15);
          2: shadow[i].base = shadow[(i&12)|$urandom_range(0, 3)].base + $urandom_range(0, 3);
          3: shadow[i].dbase = shadow[(i&12)|$urandom_range(0, 3)].dbase + $urandom_range(0, 2);
          4: shadow[i].dbase = $urandom_range(1000, 1023);
          5: shadow[i].base = 24'hffffff - $urandom_range(0, 40);
          default: shadow[i].en = !shadow[i].en;
        endcase
      end
      for (int i = 0; i < 16; i++) shadow[i].size = shadow[i].size % 2048;
      write_all_shadows();
      commit($sformatf("random decoders %0d", n));
    end
    valid_layout();
    write_all_shadows();
    commit("restore decoders");
  endtask

  task automatic test_map_commands();
    // verilator no_inline_task
    // two owned blocks, then a queue with a refused command changes nothing
    push_cmd(0, 5, 100, "A");
    push_cmd(1, 7, 200, "B");
    commit("commit A and B");
    check_table(0, 0, 5);
    check_table(0, 1, 7);
    check_table(1, 0, 100);
    check_table(1, 0, 200);
    check_table(1, 0, 101);
    push_cmd(2, 1, 300, "C");
    push_cmd(3, 2, 100, "D names an owned block");
    // a decoder change that is no move of a mapped range, so the queue decides
    shadow[3].size = shadow[3].size + 1;
    write_shadow(3);
    commit("refused on D");
    check_table(0, 2, 1);
    check_table(1, 0, 300);
    check_rcfg_status("queue kept");
    discard();
    push_cmd(0, 5, 400, "host block already mapped");
    commit("refused as mapped");
    discard();
    push_cmd(1, 10, 500, "E");
    push_cmd(2, 11, 500, "same pool block");
    commit("refused as conflicting");
    discard();
    push_cmd(1, 10, 501, "F");
    push_cmd(1, 10, 502, "same host block");
    commit("refused as conflicting host block");
    discard();
  endtask

  // add owned mostly, some add sharer and clear owner-may-hold
  task automatic push_random(input int pools, input string what);
    // verilator no_inline_task
    int pick = $urandom_range(0, 9);
    int op = (pick < 6) ? Op_AddOwned : ((pick < 9) ? Op_AddSharer : Op_ClearOmh);
    push_op(op, $urandom_range(0, 3), $urandom_range(0, 15), $urandom_range(0, pools - 1), what);
  endtask

  task automatic test_random_commands(input int rounds);
    // verilator no_inline_task
    for (int n = 0; n < rounds; n++) begin
      int len = $urandom_range(1, 8);
      for (int k = 0; k < len; k++) push_random(48, "random");
      commit($sformatf("random commands %0d", n));
      if (queue.size() != 0) discard();
      for (int k = 0; k < 4; k++) begin
        check_table(0, $urandom_range(0, 3), $urandom_range(0, 15));
        check_table(1, 0, $urandom_range(0, 47));
      end
    end
  endtask

  // a command during the background part of a commit is refused as busy
  task automatic test_commit_busy();
    // verilator no_inline_task
    int busy_hits = 0;
    for (int n = 0; n < 4; n++) begin
      bit err;
      bit busy;
      int code;
      int index;
      for (int k = 0; k < 8; k++) push_cmd(k % 4, 1000 + 8 * n + k, 1000 + 8 * n + k, "busy fill");
      model_commit_check(code, index);
      check(code == 0, "busy fill commit valid");
      wr(A_COMMIT, 32'h1, err);
      check(!err, "busy fill commit accepted");
      model_commit_apply();
      if ((exp_fm_enable >> 1) & 1) exp_fm_status |= 2;
      fork
        begin
          @(posedge clk iff csr_rc_req);
          busy = rcfg_commit_busy;
        end
        wr(A_MAP_CMD, cmd_word(1, 0, 2000, 2000), err);
      join
      check(err == busy, "command refused exactly while the commit applies");
      if (busy) begin
        busy_hits++;
        note_refusal(E_Commit, 0);
      end else begin
        queue.push_back('{Op_AddOwned, 0, 2000, 2000});
        discard();
      end
      repeat (12) @(posedge clk);
      check_rcfg_status("after busy command");
    end
    check(busy_hits > 0, "a command met a commit in progress");
  endtask

  // the sum on either channel of QoS register q over every requester, with value in place of
  // requester r's own, is over the limit
  function automatic bit qos_sum_over(int q, int r, logic [31:0] value, int field, int limit);
    for (int c = 0; c < 2; c++) begin
      int sum = int'((value >> (16 * c)) & field);
      for (int o = 0; o < 5; o++) if (o != r) sum += (qos[o][q] >> (16 * c)) & field;
      if (sum > limit) return 1;
    end
    return 0;
  endfunction

  task automatic test_qos();
    // verilator no_inline_task
    bit err;
    // the reset values fill both sums exactly, the background requester included
    expect_write(16'h109C, (49 << 16) | 48, E_Cap, 0, "cap 49 on channel 1");
    expect_write(16'h149C, (64 << 16) | 65, E_Cap, 4, "background cap 65");
    expect_write(16'h109C, (32 << 16) | 32, 0, 0, "host 0 cap 32");
    qos[0][7] = (32 << 16) | 32;
    expect_write(16'h119C, (64 << 16) | 64, 0, 0, "host 1 cap 64");
    qos[1][7] = (64 << 16) | 64;
    expect_write(16'h149C, (65 << 16) | 64, E_Cap, 4, "background cap after others");
    expect_write(16'h12A0, (14 << 16) | 15, E_Park, 2, "park 15");
    expect_write(16'h12A0, (14 << 16) | 8, 0, 0, "park 8");
    qos[2][8] = (14 << 16) | 8;
    expect_write(16'h14A0, (8 << 16) | 14, 0, 0, "background park 14");
    qos[4][8] = (8 << 16) | 14;
    expect_write(16'h14A0, (8 << 16) | 15, E_Park, 4, "background park 15");
    expect_write(16'h1380, 0, E_Weight, 3, "weight zero");
    expect_write(16'h1480, 0, E_Weight, 4, "background weight zero");

    // random writes with byte strobes against the model
    for (int n = 0; n < 300; n++) begin
      int r = $urandom_range(0, 4);
      int q = $urandom_range(0, (r == 4) ? 8 : 9);
      logic [31:0] v = $urandom();
      logic [3:0] s = 4'($urandom_range(0, 15));
      logic [31:0] m = {{8{s[3]}}, {8{s[2]}}, {8{s[1]}}, {8{s[0]}}};
      logic [31:0] fmask;
      logic [31:0] merged;
      int code = 0;
      logic [31:0] unused;
      case (q)
        0: fmask = 32'hff;
        1, 3, 5: fmask = 32'hffff;
        2, 4, 6: fmask = 32'hff_ffff;
        7: fmask = 32'h01ff_01ff;
        8: fmask = 32'h007f_007f;
        default: fmask = 32'h1ff7_fdff;
      endcase
      if (q == 7) v = (($urandom_range(0, 80)) << 16) | $urandom_range(0, 80);
      if (q == 8) v = (($urandom_range(0, 20)) << 16) | $urandom_range(0, 20);
      if (q == 0 && $urandom_range(0, 3) == 0) v = 0;
      merged = ((qos[r][q] & ~m) | (v & m)) & fmask;
      if (q == 0 && merged == 0) code = E_Weight;
      if (q == 7 && qos_sum_over(7, r, merged, 'h1ff, 256)) code = E_Cap;
      if (q == 8 && qos_sum_over(8, r, merged, 'h7f, 64)) code = E_Park;
      apb(1, 16'h1080 + 16'(r) * 16'h100 + 16'(q) * 4, v, s, unused, err);
      check(err == (code != 0), $sformatf("QoS r%0d reg %0d write, code %0d", r, q, code));
      if (code != 0) note_refusal(code, r);
      else qos[r][q] = int'(merged);
      expect_read(16'h1080 + 16'(r) * 16'h100 + 16'(q) * 4, qos[r][q], "QoS readback");
    end
    check_rcfg_status("after QoS");

    // back to back: the second cap write sees the first in its sum
    begin
      int others0 = 0;
      int others1 = 0;
      int c0;
      int c1;
      logic [31:0] unused;
      for (int o = 2; o < 5; o++) begin
        others0 += qos[o][7] & 'h1ff;
        others1 += (qos[o][7] >> 16) & 'h1ff;
      end
      c0 = 256 - others0 - (qos[1][7] & 'h1ff);
      c1 = 256 - others1 - ((qos[1][7] >> 16) & 'h1ff);
      apb(1, 16'h109C, (c1 << 16) | c0, 4'hf, unused, err);
      check(!err, "cap write that fills both channels");
      qos[0][7] = (c1 << 16) | c0;
      apb(1, 16'h119C, qos[1][7] + 1, 4'hf, unused, err);
      check(err, "next cap write one over the sum, back to back");
      note_refusal(E_Cap, 1);
      apb(1, 16'h10A4, 32'h0123_4567, 4'hf, unused, err);
      apb(0, 16'h10A4, 0, 4'h0, unused, err);
      check(unused == (32'h0123_4567 & 32'h1ff7_fdff), "load thresholds read back at once");
      qos[0][9] = int'(32'h0123_4567 & 32'h1ff7_fdff);
    end
    check_rcfg_status("after back-to-back QoS");
    check_qos_vectors();
  endtask

  task automatic check_qos_vectors();
    // verilator no_inline_task
    for (int r = 0; r < 5; r++) begin
      check(csr_qos_weight[r*8+:8] == 8'(qos[r][0]), "weight vector");
      check(csr_qos_peak_int[r*16+:16] == 16'(qos[r][1]), "peak interval vector");
      check(csr_qos_peak_tol[r*24+:24] == 24'(qos[r][2]), "peak tolerance vector");
      check(csr_qos_sust_int[r*16+:16] == 16'(qos[r][3]), "sustained interval vector");
      check(csr_qos_sust_tol[r*24+:24] == 24'(qos[r][4]), "sustained tolerance vector");
      check(csr_qos_guar_int[r*16+:16] == 16'(qos[r][5]), "guarantee interval vector");
      check(csr_qos_guar_lim[r*24+:24] == 24'(qos[r][6]), "guarantee limit vector");
      for (int c = 0; c < 2; c++) begin
        check(csr_qos_cap[(r*2+c)*9+:9] == 9'(qos[r][7] >> (16 * c)), "cap vector");
        check(csr_qos_park[(r*2+c)*7+:7] == 7'(qos[r][8] >> (16 * c)), "park vector");
      end
      if (r < 4)
        for (int k = 0; k < 3; k++)
        check(csr_qos_load_thr[(r*3+k)*9+:9] == 9'(qos[r][9] >> (10 * k)), "threshold vector");
    end
  endtask

  task automatic test_irq();
    int done_count;
    // commit done with the source disabled, then enabled and masked
    expect_write(A_FM_ENABLE, 32'hd, 0, 0, "disable COMMIT_DONE");
    exp_fm_enable = 13;
    exp_fm_status = 0;
    expect_write(A_FM_STATUS, 32'hf, 0, 0, "clear all");
    commit("commit with the source disabled");
    expect_read(A_FM_STATUS, 0, "no COMMIT_DONE while disabled");
    check(!irq_fm, "irq_fm low");
    expect_write(A_FM_ENABLE, 32'hf, 0, 0, "enable all");
    exp_fm_enable = 15;
    commit("commit with the source enabled");
    expect_read(A_FM_STATUS, 32'h2, "COMMIT_DONE");
    check(irq_fm, "irq_fm high");
    expect_write(A_FM_MASK, 32'h2, 0, 0, "mask COMMIT_DONE");
    check(!irq_fm, "irq_fm masked");
    expect_read(A_FM_STATUS, 32'h2, "status kept while masked");
    expect_write(A_FM_MASK, 32'h0, 0, 0, "unmask");
    check(irq_fm, "irq_fm unmasked");
    expect_write(A_FM_STATUS, 32'h1, 0, 0, "clear another bit");
    expect_read(A_FM_STATUS, 32'h2, "status kept");
    expect_write(A_FM_STATUS, 32'h2, 0, 0, "clear COMMIT_DONE");
    expect_read(A_FM_STATUS, 32'h0, "status cleared");
    check(!irq_fm, "irq_fm cleared");

    // port ready and port status
    @(negedge clk);
    host_ready   = 4'b0101;
    hin_port_rst = 4'b1010;
    expect_read(A_STATUS, 32'h0000_0a51, "STATUS ports");
    expect_read(A_FM_STATUS, 32'h8, "PORT_READY");
    expect_write(A_FM_STATUS, 32'h8, 0, 0, "clear PORT_READY");

    // protocol errors: four in one cycle, then an overflow
    @(negedge clk);
    hin_perr_vld  = 4'b1111;
    hin_perr_kind = {3'd4, 3'd3, 3'd2, 3'd1};
    hin_perr_tag  = {16'hd003, 16'hc002, 16'hb001, 16'ha000};
    @(negedge clk);
    hin_perr_vld  = 4'b0100;
    hin_perr_kind = {3'd0, 3'd5, 3'd0, 3'd0};
    hin_perr_tag  = {16'h0, 16'h1234, 16'h0, 16'h0};
    @(negedge clk);
    hin_perr_vld  = 4'b1011;
    hin_perr_kind = {3'd1, 3'd0, 3'd2, 3'd3};
    hin_perr_tag  = {16'h5555, 16'h0, 16'h4444, 16'h3333};
    @(negedge clk);
    hin_perr_vld = 4'b0000;
    expect_read(A_PORT_ERR, 32'hf, "PORT_ERR");
    expect_read(A_FM_STATUS, 32'h1, "PROTO_ERR");
    // eight fit: a000 b001 c002 d003 1234 3333 4444 5555; nothing lost yet
    begin
      logic [15:0] tags[8] = '{
          16'ha000,
          16'hb001,
          16'hc002,
          16'hd003,
          16'h1234,
          16'h3333,
          16'h4444,
          16'h5555
      };
      int hosts[8] = '{0, 1, 2, 3, 2, 0, 1, 3};
      int kinds[8] = '{1, 2, 3, 4, 5, 3, 2, 1};
      for (int n = 0; n < 8; n++)
      expect_read(A_PERR_LOG, {tags[n], 9'd0, 1'b0, 2'(hosts[n]), 3'(kinds[n]), 1'b1}, $sformatf(
                  "PERR_LOG entry %0d", n));
    end
    expect_read(A_PERR_LOG, 0, "PERR_LOG empty");
    @(negedge clk);
    hin_perr_vld  = 4'b1111;
    hin_perr_kind = {3'd4, 3'd3, 3'd2, 3'd1};
    hin_perr_tag  = {4{16'h7777}};
    repeat (2) @(negedge clk);
    hin_perr_vld = 4'b0001;
    @(negedge clk);
    hin_perr_vld = 4'b0000;
    for (int n = 0; n < 8; n++)
      expect_read(A_PERR_LOG, {16'h7777, 9'd0, (n == 0), 2'(n % 4), 3'(n % 4 + 1), 1'b1},
                  $sformatf("PERR_LOG after overflow %0d", n));
    expect_read(A_PERR_LOG, 0, "PERR_LOG empty after overflow");
    expect_write(A_PORT_ERR, 32'hf, 0, 0, "clear PORT_ERR");
    expect_write(A_FM_STATUS, 32'hf, 0, 0, "clear PROTO_ERR");

    // a pop frees the head for the events of its own cycle
    perr_pop_room(8, "full log");
    perr_pop_room(7, "log one short of full");
    expect_write(A_PORT_ERR, 32'hf, 0, 0, "clear PORT_ERR after pops");
    expect_write(A_FM_STATUS, 32'hf, 0, 0, "clear PROTO_ERR after pops");

    // an event lost inside a port still counts as a protocol error
    @(negedge clk);
    hin_perr_lost = 4'b0010;
    @(negedge clk);
    hin_perr_lost = 4'b0000;
    expect_read(A_PERR_LOG, 32'h40, "LOST from a port");
    expect_read(A_PERR_LOG, 32'h0, "LOST cleared by the read");
    expect_read(A_PORT_ERR, 32'h2, "PORT_ERR from a lost event");
    expect_read(A_FM_STATUS, 32'h1, "PROTO_ERR from a lost event");
    @(negedge clk);
    hin_perr_vld = 4'b1111;
    @(negedge clk);
    hin_perr_vld = 4'b0000;
    expect_write(A_PORT_ERR, 32'h5, 0, 0, "clear PORT_ERR 0 and 2");
    expect_read(A_PORT_ERR, 32'ha, "PORT_ERR W1C");
    for (int n = 0; n < 4; n++)
      expect_read(A_PERR_LOG, {16'h7777, 9'd0, 1'b0, 2'(n), 3'(n + 1), 1'b1}, "PERR_LOG refill");
    expect_write(A_FM_STATUS, 32'hf, 0, 0, "clear all");
    exp_fm_status = 0;

    // per-host interrupt from its error log event
    expect_write(16'h12C4, 32'h1, 0, 0, "HOST_IRQ_ENABLE 2");
    @(negedge clk);
    bg_err_event = 4'b0110;
    @(negedge clk);
    bg_err_event = 4'b0000;
    expect_read(16'h12C0, 32'h1, "HOST_IRQ_STATUS 2");
    expect_read(16'h11C0, 32'h0, "HOST_IRQ_STATUS 1 not enabled");
    check(irq_host == 4'b0100, "irq_host 2");
    expect_write(16'h12C8, 32'h1, 0, 0, "HOST_IRQ_MASK 2");
    check(irq_host == 4'b0000, "irq_host masked");
    expect_write(16'h12C0, 32'h1, 0, 0, "HOST_IRQ_STATUS clear");
    expect_write(16'h12C8, 32'h0, 0, 0, "HOST_IRQ_MASK 2 off");
    check(irq_host == 4'b0000, "irq_host cleared");
    expect_read(16'h12C4, 32'h1, "HOST_IRQ_ENABLE readback");
  endtask

  // requests flow while commits and table reads hold the hosts
  task automatic test_traffic(input int rounds);
    // verilator no_inline_task
    traffic_on = 1;
    launch_pct = 60;
    for (int n = 0; n < rounds; n++) begin
      repeat ($urandom_range(20, 80)) @(posedge clk);
      case ($urandom_range(
          0, 2
      ))
        0: begin
          for (int k = $urandom_range(1, 4); k > 0; k--) push_random(64, "traffic command");
          commit("commit under traffic");
          if (queue.size() != 0) discard();
        end
        1: check_table(0, $urandom_range(0, 3), $urandom_range(0, 15));
        default: check_table(1, 0, $urandom_range(0, 63));
      endcase
    end
    traffic_on = 0;
    repeat (40) @(posedge clk);
    for (int h = 0; h < 4; h++) check(inflight[h].size() == 0, "every request left the map");
    check(mapped_out == returned && req_seen == returned, "every mapped request returned");
    expect_read(A_EPOCH_CNT0, 0, "EPOCH_CNT0 settles");
    expect_read(A_EPOCH_CNT1, 0, "EPOCH_CNT1 settles");
    check(map_ok_seen > 50 && map_err_seen > 50, "traffic met mapped and unmapped blocks");
  endtask

  task automatic test_epoch_count();
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    // counts rise with mapped requests and fall with responses
    traffic_on = 1;
    launch_pct = 100;
    repeat (30) @(posedge clk);
    traffic_on = 0;
    repeat (12) @(posedge clk);
    rd(model_epoch != 0 ? A_EPOCH_CNT1 : A_EPOCH_CNT0, d, err);
    check(
        !err && d <= tb_epoch_cnt[model_epoch] + 4 && d + 4 >= tb_epoch_cnt[model_epoch],
        "EPOCH_CNT of the current epoch tracks requests in flight");
    repeat (200) @(posedge clk);
    expect_read(A_EPOCH_CNT0, 0, "EPOCH_CNT0 drains");
    expect_read(A_EPOCH_CNT1, 0, "EPOCH_CNT1 drains");
  endtask

  // sharing commands, their refusals and the entries they leave
  task automatic check_block(input int pool);
    // verilator no_inline_task
    check_table(1, 0, pool);
    for (int h = 0; h < 4; h++)
      if ((rev_hvalid[pool] >> h) & 1) check_table(0, h, rev_hblk[pool][h]);
  endtask

  task automatic test_sharing();
    // verilator no_inline_task
    // an owned block: the forward entry carries its owner
    push_cmd(2, 1500, 1500, "owned by host 2");
    commit("owned block");
    check_block(1500);
    check(fwd[2][1500] == (16'h8000 | 16'h2000 | 16'd1500), "forward entry with owner 2");
    push_cmd(1, 1503, 1503, "owned by host 1");
    push_cmd(3, 1505, 1505, "owned by host 3");
    commit("two more owned blocks");

    // add sharer refusals, one per commit
    push_op(Op_AddSharer, 1, 1501, 1501, "sharer of a dirty block");
    commit("refused: block not owned");
    discard();
    push_op(Op_AddSharer, 2, 1502, 1500, "sharer that owns the block");
    commit("refused: host is the owner");
    discard();
    push_op(Op_AddSharer, 1, 1503, 1500, "sharer at a mapped host block");
    commit("refused: host block mapped");
    discard();
    push_op(Op_AddSharer, 0, 1504, 1500, "first");
    push_op(Op_AddSharer, 0, 1504, 1505, "same host and host block");
    commit("refused: conflict on the host block");
    discard();
    push_op(Op_AddSharer, 0, 1504, 1500, "first");
    push_op(Op_AddSharer, 0, 1506, 1500, "same pool block and host");
    commit("refused: conflict on the pool block and host");
    discard();
    push_op(Op_AddSharer, 0, 1504, 1500, "first");
    push_op(Op_AddOwned, 3, 1507, 1500, "owned at a block named before");
    commit("refused: add owned after a sharer of the block");
    discard();
    push_op(Op_ClearOmh, 0, 0, 1503, "clear on an owned block");
    commit("refused: owner-may-hold of an owned block");
    discard();

    // two sharers in one commit
    push_op(Op_AddSharer, 0, 1504, 1500, "sharer 0");
    push_op(Op_AddSharer, 3, 1504, 1500, "sharer 3");
    commit("two sharers");
    check(rev_state[1500] == St_Shared && rev_hvalid[1500] == 4'b1101, "model: shared by 0, 2, 3");
    check(fwd[0][1504] == (16'h8000 | 16'h3800 | 16'd1500), "model: sharer entry");
    check_block(1500);
    check(model_epoch == 1, "model: epoch flipped");
    expect_read(A_STATUS, {20'd0, hin_port_rst, host_ready, 4'b1001},
                "STATUS after sharing: init done, epoch 1, not busy");

    // a host with its valid bit set, add owned of a shared block
    push_op(Op_AddSharer, 3, 1508, 1500, "host already maps the block");
    commit("refused: valid bit set");
    discard();
    push_op(Op_AddOwned, 1, 1509, 1500, "owned of a shared block");
    commit("refused: shared block not free");
    discard();

    // clear owner-may-hold in every forward entry, then again
    push_op(Op_ClearOmh, 1, 2, 1500, "clear");
    commit("clear owner-may-hold");
    check(!fwd[2][1500][F_Omh] && !fwd[0][1504][F_Omh] && !fwd[3][1504][F_Omh],
          "model: flag cleared in all three entries");
    check_block(1500);
    push_op(Op_ClearOmh, 0, 0, 1500, "clear again");
    commit("refused: owner-may-hold already clear");
    discard();

    // add owned, add sharer and clear in one commit, each against the tables as left
    push_op(Op_AddOwned, 2, 1510, 1510, "owned");
    push_op(Op_AddSharer, 3, 1510, 1510, "sharer of the block just added");
    push_op(Op_ClearOmh, 0, 0, 1510, "clear after the sharer");
    commit("owned, sharer and clear together");
    check(fwd[3][1510] == (16'h8000 | 16'h3000 | 16'd1510), "model: sharer without the flag");
    check_block(1510);

    // a second sharer of a shared block keeps the block's flag; a clear twice in one queue
    push_cmd(1, 1520, 1520, "owned by 1");
    commit("owned for the second round");
    push_op(Op_AddSharer, 0, 1520, 1520, "sharer 0");
    push_op(Op_ClearOmh, 0, 0, 1520, "clear");
    push_op(Op_ClearOmh, 0, 0, 1520, "clear twice");
    commit("refused: second clear in one queue");
    discard();
    push_op(Op_AddSharer, 0, 1520, 1520, "sharer 0");
    commit("one sharer, flag set");
    push_op(Op_AddSharer, 2, 1521, 1520, "sharer 2 of a shared block");
    commit("second sharer keeps the flag");
    check(fwd[2][1521][F_Omh] && fwd[1][1520][F_Omh], "model: flag kept");
    check_block(1520);
  endtask

  // the new sharer's entry waits for every request of the old epoch
  task automatic test_drain();
    // verilator no_inline_task
    int code;
    int index;
    int share_base;
    int writes_before;
    bit err;
    logic [31:0] d;
    expect_write(A_FM_ENABLE, 32'h3f, 0, 0, "enable every source");
    exp_fm_enable = 63;
    expect_write(A_FM_STATUS, 32'h3f, 0, 0, "clear every source");
    exp_fm_status = 0;
    push_cmd(0, 1530, 1530, "owned by 0");
    commit("owned for the drain");

    // traffic to the block while no response returns
    hot_hblk = '{1530, 1531, -1, -1};
    hold_returns = 1;
    traffic_on = 1;
    launch_pct = 50;
    repeat (150) @(posedge clk);
    check(tb_epoch_cnt[model_epoch] > 10, "requests of the old epoch in flight");

    push_op(Op_AddSharer, 1, 1531, 1530, "sharer 1");
    push_op(Op_AddSharer, 2, 1531, 1530, "sharer 2");
    model_commit_check(code, index);
    check(code == 0, "sharing commit valid");
    share_base   = share_done_seen;
    writes_before = sharer_writes;
    wr(A_COMMIT, 32'h1, err);
    check(!err, "sharing commit accepted");
    model_commit_apply();
    exp_fm_status |= 2;
    repeat (20) @(posedge clk);
    rd(A_STATUS, d, err);
    check(d[2] && (d[3] == 1'(model_epoch)), $sformatf("RCFG_BUSY and new epoch, STATUS 0x%08h", d
          ));

    // refused as busy while waiting, table reads still served
    expect_write(A_MAP_CMD, cmd_word(Op_AddOwned, 0, 1540, 1540), E_Commit, 0,
                 "command while busy");
    expect_write(A_COMMIT, 32'h1, E_Commit, 0, "commit while busy");
    expect_write(A_COMMIT, 32'h2, E_Commit, 0, "discard while busy");
    check_table(0, 1, 1531);
    check_table(0, 0, 1530);
    check_table(1, 0, 1530);
    repeat (300) @(posedge clk);
    rd(A_STATUS, d, err);
    check(d[2], "still busy while the old epoch is in flight");
    check(share_done_seen == share_base, "no SHARE_DONE yet");
    check(sharer_writes == writes_before, "no sharer entry written yet");
    rd(A_FM_STATUS, d, err);
    check(!d[5], "SHARE_DONE not raised yet");

    // responses return, the old epoch drains and both entries are written
    hold_returns = 0;
    wait_share_done("drain", share_base);
    check(sharer_writes == writes_before + 2, "both sharer entries written");
    traffic_on = 0;
    hot_hblk   = '{-1, -1, -1, -1};
    repeat (40) @(posedge clk);
    check_table(0, 1, 1531);
    check_table(0, 2, 1531);
    expect_read(A_FM_STATUS, exp_fm_status, "SHARE_DONE raised");
    check(irq_fm, "irq_fm on SHARE_DONE");
    expect_write(A_FM_STATUS, 32'h3f, 0, 0, "clear");
    exp_fm_status = 0;
    check(!irq_fm, "irq_fm cleared");
    expect_write(A_FM_ENABLE, 32'hf, 0, 0, "four sources again");
    exp_fm_enable = 15;
    push_cmd(0, 1541, 1541, "command after the drain");
    discard();
  endtask

  // reverse table port: pd_rcfg first, the snoop filter otherwise, data two cycles later
  bit sf_drive;
  int sf_granted;
  int sf_refused;
  int sf_checked;
  logic [10:0] sf_due_addr[$];
  int sf_due_age[$];

  always @(negedge clk) begin
    if (sf_drive && $urandom_range(0, 3) != 0) begin
      sf_rev_req <= 1'b1;
      sf_rev_addr <= (sf_rev_addr < 11'd1400) ? 11'($urandom_range(
          1500, 1531
      )) : 11'($urandom_range(
          0, 2047
      ));
    end else begin
      sf_rev_req <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (sf_due_age[i]) sf_due_age[i]++;
      if (sf_due_age.size() > 0 && sf_due_age[0] == 2) begin
        logic [52:0] exp;
        exp = model_rev(int'(sf_due_addr[0]));
        check(map_rev_rdata == exp, $sformatf(
              "snoop filter read of %0d: 0x%014h, expected 0x%014h",
              sf_due_addr[0],
              map_rev_rdata,
              exp
              ));
        sf_checked++;
        void'(sf_due_addr.pop_front());
        void'(sf_due_age.pop_front());
      end
      if (sf_rev_req) begin
        check(map_rev_gnt == !rcfg_rev_en, "snoop filter grant when pd_rcfg leaves the port free");
        if (rcfg_rev_en) sf_refused++;
        if (map_rev_gnt) begin
          sf_granted++;
          sf_due_addr.push_back(sf_rev_addr);
          sf_due_age.push_back(0);
        end
      end else begin
        check(!map_rev_gnt, "no grant without a request");
      end
    end
  end

  task automatic test_rev_port();
    // verilator no_inline_task
    sf_drive = 1;
    for (int n = 0; n < 12; n++) begin
      check_table(1, 0, $urandom_range(1500, 1531));
      check_table(0, $urandom_range(0, 3), $urandom_range(1500, 1531));
      // a refused commit reads the reverse table for its checks
      push_op(Op_AddSharer, 0, 1600 + n, 1500 + n, "sharer for the port test");
      push_op(Op_AddOwned, 1, 1600 + n, 1530, "owned of a shared block");
      commit("refused commit beside snoop filter reads");
      discard();
    end
    sf_drive = 0;
    repeat (4) @(posedge clk);
    check(sf_granted > 100 && sf_refused >= 5 && sf_checked == sf_granted, $sformatf(
          "snoop filter reads: %0d granted, %0d refused, %0d checked",
          sf_granted,
          sf_refused,
          sf_checked
          ));
  endtask

  // snoop filter registers and the time-out interrupt
  task automatic test_sf_regs();
    logic [31:0] d;
    bit err;
    expect_read(A_SF_CTRL, 32'h1000, "SF_CTRL reset");
    check(csr_sf_tick == 16'h1000, "tick output reset");
    for (int h = 0; h < 4; h++) expect_read(A_SF_TO_CNT + 16'(4 * h), 0, "SF_TO_CNT reset");
    expect_write(A_SF_CTRL, 32'hdead_beef, 0, 0, "SF_CTRL write");
    expect_read(A_SF_CTRL, 32'h0000_beef, "SF_CTRL field");
    apb(1, A_SF_CTRL, 32'h0000_1200, 4'b0010, d, err);
    check(!err, "SF_CTRL byte write");
    expect_read(A_SF_CTRL, 32'h0000_12ef, "SF_CTRL byte strobes");
    check(csr_sf_tick == 16'h12ef, "tick output follows");
    for (int n = 0; n < 4; n++) begin
      @(negedge clk);
      sf_trk_count = 7'($urandom_range(0, 64));
      expect_read(A_SF_STATUS, 32'(sf_trk_count), "SF_STATUS");
    end
    sf_trk_count = 0;

    // time-outs count per host and raise SNP_TIMEOUT
    expect_write(A_FM_ENABLE, 32'hfff, 0, 0, "enable all, upper bits dropped");
    expect_read(A_FM_ENABLE, 32'h3ff, "FM_IRQ_ENABLE ten bits");
    exp_fm_enable = 10'h3ff;
    expect_write(A_FM_MASK, 32'hfef, 0, 0, "mask all but SNP_TIMEOUT");
    expect_read(A_FM_MASK, 32'h3ef, "FM_IRQ_MASK ten bits");
    exp_fm_mask = 10'h3ef;
    expect_read(A_FM_STATUS, 0, "no source yet");
    @(negedge clk);
    sf_to_hosts = 4'b1111;
    repeat (3) @(negedge clk);
    check(!irq_fm, "hosts without the valid count nothing");
    for (int n = 0; n < 3; n++) begin
      sf_to_vld   = 1;
      sf_to_hosts = 4'b0101;
      @(negedge clk);
      sf_to_vld = 0;
      @(negedge clk);
    end
    sf_to_vld   = 1;
    sf_to_hosts = 4'b0010;
    @(negedge clk);
    sf_to_vld   = 0;
    sf_to_hosts = 0;
    @(negedge clk);
    check(irq_fm, "irq_fm on SNP_TIMEOUT");
    expect_read(A_FM_STATUS, Fm_SnpTimeout, "SNP_TIMEOUT");
    expect_read(A_SF_TO_CNT + 0, 3, "host 0 count");
    expect_read(A_SF_TO_CNT + 4, 1, "host 1 count");
    expect_read(A_SF_TO_CNT + 8, 3, "host 2 count");
    expect_read(A_SF_TO_CNT + 12, 0, "host 3 count");
    expect_write(A_SF_TO_CNT + 8, 32'h1234, 0, 0, "any write clears");
    expect_read(A_SF_TO_CNT + 8, 0, "host 2 cleared");
    expect_read(A_SF_TO_CNT + 0, 3, "host 0 kept");
    expect_write(A_FM_STATUS, Fm_SnpTimeout, 0, 0, "clear SNP_TIMEOUT");
    expect_read(A_FM_STATUS, 0, "SNP_TIMEOUT cleared");
    check(!irq_fm, "irq_fm cleared");

    // saturation
    @(negedge clk);
    sf_to_vld   = 1;
    sf_to_hosts = 4'b1000;
    repeat (65540) @(negedge clk);
    sf_to_vld   = 0;
    sf_to_hosts = 0;
    expect_read(A_SF_TO_CNT + 12, 32'hffff, "host 3 saturates");
    expect_write(A_SF_TO_CNT + 12, 32'h0, 0, 0, "clear host 3");
    expect_read(A_SF_TO_CNT + 12, 0, "host 3 cleared");
    expect_write(A_FM_STATUS, 32'h3f, 0, 0, "clear all");
    expect_write(A_FM_MASK, 32'h0, 0, 0, "unmask");
    expect_write(A_FM_ENABLE, 32'hf, 0, 0, "four sources again");
    exp_fm_mask   = 0;
    exp_fm_enable = 15;
    exp_fm_status = 0;
  endtask


  // forwarded regions: every access reaches its target once, with its fields, and the
  // target's data and error come back; LAST_ERR is left alone
  task automatic test_forward(input int rounds);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    for (int n = 0; n < rounds; n++) begin
      bit tel = ($urandom_range(0, 1) == 0);
      int off = tel ? 4 * $urandom_range(0, 255) : 4 * $urandom_range(0, 63);
      logic [15:0] a = (tel ? A_TEL : A_BG) + 16'(off);
      bit w = ($urandom_range(0, 1) == 0);
      logic [31:0] wd = $urandom();
      logic [3:0] st = w ? 4'($urandom()) : 4'h0;
      int nb = bg_reqs.size();
      int nt = tel_reqs.size();
      apb(w, a, wd, st, d, err);
      check(bg_reqs.size() == nb + int'(!tel) && tel_reqs.size() == nt + int'(tel), $sformatf(
            "access 0x%04h reaches exactly its target", a));
      if (tel && tel_reqs.size() == nt + 1) begin
        fwd_req_t r = tel_reqs.pop_back();
        check(r.we == w && r.addr == off && (!w || (r.wdata == wd && r.strb == st)), $sformatf(
              "telemetry request 0x%04h fields", a));
        check(err == tel_csr_err && (w || d == tel_csr_rdata), $sformatf(
              "telemetry answer 0x%04h", a));
      end else if (!tel && bg_reqs.size() == nb + 1) begin
        fwd_req_t r = bg_reqs.pop_back();
        check(r.we == w && r.addr == off && (!w || (r.wdata == wd && r.strb == st)), $sformatf(
              "background request 0x%04h fields", a));
        check(err == bg_csr_err && (w || d == bg_csr_rdata), $sformatf("background answer 0x%04h", a
              ));
      end
    end

    // unaligned addresses in the regions and the address above them stay local
    begin
      logic [15:0] local_only[] = '{16'h0301, 16'h03FE, 16'h0402, 16'h07FF, 16'h0800, 16'h08FC};
      int nb = bg_reqs.size();
      int nt = tel_reqs.size();
      foreach (local_only[i]) begin
        rd(local_only[i], d, err);
        check(err, $sformatf("read of 0x%04h refused", local_only[i]));
        wr(local_only[i], 32'h1, err);
        check(err, $sformatf("write of 0x%04h refused", local_only[i]));
      end
      check(bg_reqs.size() == nb && tel_reqs.size() == nt, "no request for a local refusal");
    end
    check_rcfg_status("forwarded accesses leave LAST_ERR");
  endtask

  task automatic expect_busy(input string what);
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    rd(A_STATUS, d, err);
    check(d[2], {what, ": RCFG_BUSY while the job runs"});
    expect_write(A_MAP_CMD, cmd_word(Op_AddOwned, 0, 2000, 2000), E_Commit, 0, {
                 what, ": command while busy"});
    expect_write(A_COMMIT, 32'h1, E_Commit, 0, {what, ": commit while busy"});
  endtask

  task automatic wait_for(ref logic sig, input int limit, input string what);
    int n = 0;
    while (!sig && n < limit) begin
      @(posedge clk);
      n++;
    end
    check(sig, what);
  endtask

  // release: entries invalid at once, then sweep, sanitize, free and RELEASE_DONE
  task automatic test_release();
    // verilator no_inline_task
    expect_write(A_FM_ENABLE, 32'h3ff, 0, 0, "enable every source");
    exp_fm_enable = 10'h3ff;
    expect_write(A_FM_STATUS, 32'h3ff, 0, 0, "clear every source");
    exp_fm_status = 0;

    // refusals
    push_op(Op_Release, 0, 0, 1650, "release of a free block");
    commit("refused: release of a free block");
    discard();
    push_op(Op_Release, 0, 0, 1950, "release of a dirty block");
    commit("refused: release of a dirty block");
    discard();

    // an owned block and a shared block
    push_cmd(0, 1600, 1600, "owned by 0");
    push_cmd(2, 1602, 1602, "owned by 2");
    push_op(Op_AddSharer, 1, 1603, 1602, "sharer 1");
    commit("blocks to release");
    push_op(Op_Release, 0, 0, 1600, "release");
    push_op(Op_Release, 0, 0, 1600, "release twice");
    commit("refused: second release of the block");
    discard();
    push_op(Op_Release, 3, 0, 1600, "release");
    push_op(Op_AddSharer, 1, 1604, 1600, "sharer of a released block");
    commit("refused: sharer after a release");
    discard();
    push_op(Op_AddSharer, 3, 1604, 1600, "sharer");
    push_op(Op_Release, 0, 0, 1600, "release after a sharer");
    commit("refused: release after a sharer of the block");
    discard();

    // release of the owned block while its writes are in flight, with the sanitize held
    hot_hblk = '{1600, 1603, 1602, -1};
    hold_returns = 1;
    traffic_on = 1;
    launch_pct = 50;
    repeat (100) @(posedge clk);
    check(tb_epoch_cnt[model_epoch] > 10, "requests of the block in flight");
    san_stall = 1;
    push_op(Op_Release, 0, 0, 1600, "release of the owned block");
    commit_start("release of the owned block");
    repeat (60) @(posedge clk);
    check(sweeps_started == 0 || ev_seen.size() == 0, "no sweep while the old epoch is in flight");
    expect_busy("release draining");
    check_table(0, 0, 1600);
    check_table(1, 0, 1600);
    hold_returns = 0;
    wait_for(bg_san_busy, 5000, "sanitize starts after the drain and sweep");
    check_table(1, 0, 1600);
    expect_busy("release sanitizing");
    san_stall = 0;
    commit_finish("release of the owned block");
    check_block(1600);
    expect_read(A_FM_STATUS, exp_fm_status, "RELEASE_DONE and COMMIT_DONE raised");

    // release of the shared block, and a new owner of the freed block
    push_op(Op_Release, 1, 0, 1602, "release of the shared block");
    commit("release of the shared block");
    check_block(1602);
    check_table(0, 2, 1602);
    check_table(0, 1, 1603);
    push_cmd(3, 1605, 1600, "new owner of the freed block");
    commit("new owner of the freed block");
    check_block(1600);
    traffic_on = 0;
    hot_hblk   = '{-1, -1, -1, -1};
    repeat (200) @(posedge clk);
    expect_write(A_FM_STATUS, 32'h3ff, 0, 0, "clear");
    exp_fm_status = 0;
  endtask

  // remove sharer: the host is blocked at once; the reverse entry changes after the sweep
  task automatic test_remove_sharer();
    // verilator no_inline_task
    push_cmd(2, 1610, 1610, "owned by 2");
    push_op(Op_AddSharer, 0, 1611, 1610, "sharer 0");
    push_op(Op_AddSharer, 3, 1612, 1610, "sharer 3");
    commit("shared block for removal");

    // refusals
    push_op(Op_RemoveSharer, 2, 0, 1610, "remove the owner");
    commit("refused: remove the owner");
    discard();
    push_op(Op_RemoveSharer, 1, 0, 1610, "remove a host that is no sharer");
    commit("refused: remove a host that is no sharer");
    discard();
    push_op(Op_RemoveSharer, 0, 0, 1602, "remove from a free block");
    commit("refused: remove from a free block");
    discard();
    push_op(Op_RemoveSharer, 0, 0, 1610, "remove");
    push_op(Op_RemoveSharer, 3, 0, 1610, "second remove on the block");
    commit("refused: two removes on one block");
    discard();
    push_op(Op_RemoveSharer, 0, 0, 1610, "remove");
    push_op(Op_ClearOmh, 0, 0, 1610, "clear after a remove");
    commit("refused: clear after a remove");
    discard();

    // one of two sharers leaves under traffic: host sweep of that host only
    hot_hblk = '{1611, -1, 1610, 1612};
    traffic_on = 1;
    launch_pct = 50;
    sw_delay_max = 300;
    repeat (50) @(posedge clk);
    push_op(Op_RemoveSharer, 0, 0, 1610, "remove sharer 0");
    commit_start("remove sharer 0");
    check_table(0, 0, 1611);
    check_table(1, 0, 1610);
    commit_finish("remove sharer 0");
    check_block(1610);
    check(rev_state[1610] == St_Shared && rev_hvalid[1610] == 4'b1100, "model: 2 and 3 left");

    // the last sharer leaves: block sweep, the owner's entry turns private
    push_op(Op_RemoveSharer, 3, 0, 1610, "remove the last sharer");
    commit("remove the last sharer");
    check_block(1610);
    check(rev_state[1610] == St_Owned && fwd[2][1610] == fwd_word(2, 0, 0, 1610),
          "model: owned again, private owner entry");
    sw_delay_max = 40;

    // shared again, then released
    push_op(Op_AddSharer, 1, 1613, 1610, "sharer 1 again");
    commit("shared again");
    check_block(1610);
    check(fwd[2][1610][F_Omh], "model: owner-may-hold set again");
    push_op(Op_Release, 0, 0, 1610, "release");
    push_op(Op_RemoveSharer, 0, 0, 1611, "remove from another block");
    commit("refused: remove from a block the host does not share");
    discard();
    traffic_on = 0;
    hot_hblk   = '{-1, -1, -1, -1};
    repeat (200) @(posedge clk);
  endtask

  // adding a dirty block sanitizes it before its forward entry turns valid
  task automatic test_dirty_add();
    // verilator no_inline_task
    logic [31:0] d;
    bit err;
    int epoch;
    epoch = model_epoch;
    push_cmd(1, 1900, 1900, "dirty block");
    push_op(Op_AddSharer, 2, 1900, 1900, "sharer of the dirty block");
    commit("refused: sharer of a block being sanitized");
    discard();

    expect_write(A_FM_ENABLE, 32'h3ff, 0, 0, "enable every source");
    exp_fm_enable = 10'h3ff;
    expect_write(A_FM_STATUS, 32'h3ff, 0, 0, "clear every source");
    exp_fm_status = 0;
    hot_hblk = '{-1, 1900, -1, -1};
    traffic_on = 1;
    launch_pct = 40;
    san_stall = 1;
    push_cmd(1, 1900, 1900, "dirty block");
    push_cmd(3, 1901, 1901, "second dirty block");
    push_cmd(0, 1620, 1620, "a free block in the same commit");
    commit_start("two dirty blocks");
    wait_for(bg_san_busy, 2000, "the first sanitize starts");
    check_table(1, 0, 1900);
    check_table(0, 1, 1900);
    check_table(0, 0, 1620);
    expect_busy("dirty add");
    rd(A_STATUS, d, err);
    check(d[3] == 1'(epoch), "a dirty add leaves the epoch");
    expect_read(A_FM_STATUS, exp_fm_status, "no DIRTY_ADD_DONE while sanitizing");
    repeat (300) @(posedge clk);
    san_stall = 0;
    commit_finish("two dirty blocks");
    check(model_epoch == epoch, "model: epoch kept");
    check_block(1900);
    check_block(1901);
    expect_read(A_FM_STATUS, exp_fm_status, "DIRTY_ADD_DONE after the dirty adds");
    check((exp_fm_status & Fm_DirtyAddDone) != 0, "model: DIRTY_ADD_DONE expected");
    check(irq_fm, "irq_fm from DIRTY_ADD_DONE");
    expect_write(A_FM_MASK, Fm_DirtyAddDone | 2, 0, 0, "mask DIRTY_ADD_DONE and COMMIT_DONE");
    check(!irq_fm, "irq_fm masked");
    expect_write(A_FM_MASK, 0, 0, 0, "unmask");
    expect_write(A_FM_STATUS, 32'h3ff, 0, 0, "clear every source");
    exp_fm_status = 0;
    check(!irq_fm, "irq_fm cleared");

    // with the source disabled the event sets nothing
    expect_write(A_FM_ENABLE, 32'h3ff & ~Fm_DirtyAddDone, 0, 0, "disable DIRTY_ADD_DONE");
    exp_fm_enable = 10'h3ff & ~Fm_DirtyAddDone;
    push_cmd(2, 1902, 1902, "third dirty block");
    commit("dirty add with the source disabled");
    check_block(1902);
    expect_read(A_FM_STATUS, exp_fm_status, "no DIRTY_ADD_DONE while disabled");
    expect_write(A_FM_STATUS, 32'h3ff, 0, 0, "clear every source");
    exp_fm_status = 0;
    traffic_on = 0;
    hot_hblk = '{-1, -1, -1, -1};
    repeat (200) @(posedge clk);
  endtask

  // a decoder whose active range holds a mapped block of its host is neither moved nor
  // disabled; new decoders and ranges without mapped blocks change freely
  task automatic test_dec_move();
    // verilator no_inline_task
    dec_t keep8;
    dec_t keep9;
    // host 2 decoder 0 at DPA units 700 to 703 (blocks 1400 to 1407), decoder 1 at 710
    shadow[8] = '{1, 0, 0, 0, 900, 4, 700};
    shadow[9] = '{1, 1, 2, 1, 920, 2, 710};
    write_shadow(8);
    write_shadow(9);
    commit("new decoders");
    push_cmd(2, 1407, 1630, "block at the top of decoder 8");
    push_cmd(3, 1402, 1631, "host 3 block in decoder 8's range");
    commit("blocks for the move test");
    keep8 = shadow[8];
    keep9 = shadow[9];
    shadow[8].size = 5;
    write_shadow(8);
    commit("refused: decoder 8 grows");
    shadow[8] = keep8;
    shadow[8].base = 901;
    write_shadow(8);
    commit("refused: decoder 8 moves in the host space");
    shadow[8] = keep8;
    shadow[8].en = 0;
    write_shadow(8);
    commit("refused: decoder 8 disabled");
    shadow[9].gran = 7;
    write_shadow(9);
    commit("a field error comes before the move");
    shadow[9] = keep9;
    shadow[9].dbase = 720;
    write_shadow(9);
    commit("refused: decoder 8 still disabled");
    shadow[8] = keep8;
    write_shadow(8);
    commit("decoder 9 moves, its range holds no block");
    shadow[12] = '{1, 0, 0, 0, 300, 4, 700};
    write_shadow(12);
    commit("host 3 decoder over its mapped block is new");
    shadow[12].base = 301;
    write_shadow(12);
    commit("refused: host 3 decoder moves");
    shadow[12].en = 0;
    write_shadow(12);
    commit("refused: host 3 decoder disabled");
    shadow[12].base = 300;
    shadow[12].en   = 1;
    write_shadow(12);
    push_op(Op_Release, 0, 0, 1630, "release the block");
    push_op(Op_Release, 0, 0, 1631, "release the block");
    shadow[8].size = 3;
    write_shadow(8);
    commit("refused: the release and the move in one commit");
    shadow[8] = keep8;
    write_shadow(8);
    commit("release first");
    shadow[8].size = 3;
    write_shadow(8);
    commit("then the move");
    shadow[12].en = 0;
    write_shadow(12);
    commit("and the host 3 decoder goes");
  endtask

  // random commands of every kind under traffic, with random sweep and sanitize times
  task automatic test_random_jobs(input int rounds);
    // verilator no_inline_task
    traffic_on = 1;
    launch_pct = 40;
    sw_foreign_on = 1;
    for (int h = 0; h < 4; h++) hot_hblk[h] = 1700 + $urandom_range(0, 7);
    for (int n = 0; n < rounds; n++) begin
      int len = $urandom_range(1, 4);
      sw_delay_max  = $urandom_range(1, 120);
      san_delay_max = $urandom_range(1, 300);
      for (int k = 0; k < len; k++) begin
        int pick = $urandom_range(0, 9);
        int op;
        case (pick)
          0, 1, 2: op = Op_AddOwned;
          3, 4: op = Op_AddSharer;
          5, 6: op = Op_RemoveSharer;
          7, 8: op = Op_Release;
          default: op = Op_ClearOmh;
        endcase
        push_op(op, $urandom_range(0, 3), 1700 + $urandom_range(0, 7), 1700 + $urandom_range(0, 11),
                "random job");
      end
      commit($sformatf("random jobs %0d", n));
      if (queue.size() != 0) discard();
      for (int k = 0; k < 3; k++) begin
        check_table(0, $urandom_range(0, 3), 1700 + $urandom_range(0, 7));
        check_table(1, 0, 1700 + $urandom_range(0, 11));
      end
    end
    traffic_on = 0;
    sw_foreign_on = 0;
    sw_delay_max = 40;
    san_delay_max = 200;
    hot_hblk = '{-1, -1, -1, -1};
    repeat (200) @(posedge clk);
    check(mapped_out == returned && req_seen == returned, "every mapped request returned");
  endtask

  // rst_n in the middle of a sanitize leaves the block dirty and unmapped
  task automatic test_rst_in_sanitize();
    // verilator no_inline_task
    san_stall = 1;
    push_cmd(2, 1960, 1960, "dirty block");
    commit_start("dirty block, reset before the sanitize ends");
    wait_for(bg_san_busy, 2000, "sanitize starts");
    repeat ($urandom_range(10, 200)) @(posedge clk);
    san_stall = 0;
    reset_block();
    check(!bg_san_busy, "the sanitize stand-in is reset");
    repeat (InitCycles + 8) @(posedge clk);
    check_table(1, 0, 1960);
    check_table(0, 2, 1960);
    check(rev_state[1960] == St_Dirty, "model: dirty after the reset");
    free_blocks(0, 1799);
    push_cmd(2, 1960, 1960, "dirty block again");
    commit("dirty block after the reset");
    check_block(1960);
  endtask

  initial begin
    automatic int seed = 1;
    void'($value$plusargs("seed=%d", seed));
    trace_tables = $test$plusargs("trace_tables");
    void'($urandom(seed));
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    instance_id = 2'd2;
    host_ready = 0;
    hin_port_rst = 0;
    hin_perr_vld = 0;
    hin_perr_kind = 0;
    hin_perr_tag = 0;
    hin_perr_lost = 0;
    bg_err_event = 0;
    bg_fm_event = 0;
    san_stall = 0;
    sw_foreign_on = 0;
    sweeps_started = 0;
    sanitizes_started = 0;
    job_writes = 0;
    release_done_seen = 0;
    unshare_done_seen = 0;
    share_done_seen = 0;
    sf_rev_req = 0;
    sf_rev_addr = 0;
    sf_to_vld = 0;
    sf_to_hosts = 0;
    sf_trk_count = 0;
    hold_returns = 0;
    traffic_on = 0;
    launch_pct = 0;
    mapped_out = 0;
    commit_done_seen = 0;
    reset_block();

    test_init_busy();
    free_blocks(0, 1799);
    test_reset_values();
    test_bad_access();
    test_commands();
    test_chan_gran();
    test_decoder_refusals();
    expect_write(A_CTRL, 32'h1, E_Gran, 0, "CHAN_GRAN locked after commit");
    test_random_decoders(25);
    test_map_commands();
    test_random_commands(25);
    test_commit_busy();
    test_qos();
    test_irq();
    test_sharing();
    test_drain();
    test_rev_port();
    test_sf_regs();
    test_traffic(40);
    test_epoch_count();
    test_forward(200);
    test_release();
    test_remove_sharer();
    test_dirty_add();
    test_dec_move();
    test_random_jobs(40);
    test_rst_in_sanitize();

    // table reads after a second reset see a fresh sweep
    reset_block();
    repeat (InitCycles + 8) @(posedge clk);
    for (int k = 0; k < 6; k++) begin
      check_table(0, $urandom_range(0, 3), $urandom_range(0, 2047));
      check_table(1, 0, $urandom_range(0, 2047));
    end

    for (int c = 1; c <= E_Share; c++)
      check(code_seen[c] > 0, $sformatf("refusal code %0d met", c));

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_csr unit test failed");
    $finish;
  end

endmodule
