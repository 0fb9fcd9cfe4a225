module pd_rcfg (
    clk,
    rst_n,
    csr_rc_req,
    csr_rc_kind,
    csr_rc_wdata,
    csr_tbl_index,
    csr_tbl_host,
    csr_tbl_sel,
    rcfg_rc_done,
    rcfg_rc_err,
    rcfg_rc_code,
    rcfg_rc_index,
    rcfg_rc_rdata,
    rcfg_tbl_data1,
    csr_dec_en,
    csr_dec_ways,
    csr_dec_gran,
    csr_dec_pos,
    csr_dec_base,
    csr_dec_size,
    csr_dec_dbase,
    csr_chan_gran,
    rcfg_init_done,
    rcfg_commit_busy,
    rcfg_share_busy,
    rcfg_share_done,
    rcfg_release_done,
    rcfg_unshare_done,
    rcfg_dirty_add_done,
    rcfg_queued,
    rcfg_chan_lock,
    rcfg_commit_done,
    rcfg_epoch_cnt0,
    rcfg_epoch_cnt1,
    rcfg_hold,
    rcfg_dcfg,
    rcfg_chan_gran,
    rcfg_epoch,
    dec_busy,
    map_busy,
    map_req_vld,
    map_req_desc,
    mem_r_vld,
    mem_r_epoch,
    mem_b_vld,
    mem_b_epoch,
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_fwd_addr,
    rcfg_fwd_wdata,
    map_fwd_rdata,
    rcfg_rev_en,
    rcfg_rev_we,
    rcfg_rev_addr,
    rcfg_rev_wdata,
    map_rev_rdata,
    rcfg_sw_vld,
    rcfg_sw_block,
    rcfg_sw_host_only,
    rcfg_sw_host,
    sf_sw_busy,
    sf_sw_done,
    rcfg_san_vld,
    rcfg_san_block,
    bg_san_busy,
    bg_san_done
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam H = PD_HOSTS;
  localparam NDEC = PD_HOSTS * PD_DECS;
  localparam QW = PD_CMD_CNT_W;
  localparam IW = QW - 1;
  localparam DATA1_W = PD_REV_W - 32;

  // request kinds
  localparam [1:0] KIND_MAP_CMD = 2'd0;
  localparam [1:0] KIND_COMMIT = 2'd1;
  localparam [1:0] KIND_TBL_READ = 2'd2;

  // refusal codes
  localparam [3:0] ERR_INIT = 4'd1;
  localparam [3:0] ERR_BUSY = 4'd2;
  localparam [3:0] ERR_FULL = 4'd3;
  localparam [3:0] ERR_UNSUPPORTED = 4'd4;

  // MAP_CMD and COMMIT fields
  localparam CMD_POOL_LSB = 0;
  localparam CMD_HBLK_LSB = 12;
  localparam CMD_HOST_LSB = 24;
  localparam CMD_OP_LSB = 28;
  localparam COMMIT_GO = 0;
  localparam COMMIT_DISCARD = 1;

  // an ingress unit may still launch in the cycle the hold rises, so the busy flags are
  // trusted only after three held cycles
  localparam [1:0] SETTLE = 2'd3;

  // command check steps: reads, latest earlier command, entries, owner entry, code
  localparam [2:0] STEP_READ = 3'd0;
  localparam [2:0] STEP_PREV = 3'd1;
  localparam [2:0] STEP_ENTRY = 3'd2;
  localparam [2:0] STEP_RESULT = 3'd4;
  localparam [2:0] STEP_DECIDE = 3'd5;

  localparam [3:0] ST_INIT = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_CHK_DEC = 4'd2;
  localparam [3:0] ST_CHK_CMD = 4'd3;
  localparam [3:0] ST_APPLY = 4'd4;
  localparam [3:0] ST_TBL_DRAIN = 4'd5;
  localparam [3:0] ST_TBL_ISSUE = 4'd6;
  localparam [3:0] ST_TBL_WAIT = 4'd7;
  localparam [3:0] ST_SHR_DRAIN = 4'd8;
  localparam [3:0] ST_SHR_WRITE = 4'd9;
  localparam [3:0] ST_CHK_MOV = 4'd10;
  localparam [3:0] ST_JOB_REV = 4'd11;

  // job steps, in the order taken
  localparam JOB_STEPS = PD_JOB_STEPS;
  localparam [2:0] STEP_SWEEP = 3'd0;
  localparam [2:0] STEP_REV_MID = 3'd1;
  localparam [2:0] STEP_SANITIZE = 3'd2;
  localparam [2:0] STEP_REV_END = 3'd3;
  localparam [2:0] STEP_FWD = 3'd4;

  localparam [31:0] LAST_BLOCK = PD_BLOCKS - 1;
  localparam [PD_BLK_W-1:0] SWEEP_LAST = LAST_BLOCK[PD_BLK_W-1:0];
  localparam [PD_MAP_CMDS-1:0] BIT_ONE = {{(PD_MAP_CMDS - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;

  // requests from pd_csr
  input wire csr_rc_req;
  input wire [PD_RC_KIND_W-1:0] csr_rc_kind;
  input wire [PD_APB_DATA_W-1:0] csr_rc_wdata;
  input wire [PD_BLK_W-1:0] csr_tbl_index;
  input wire [PD_HOST_W-1:0] csr_tbl_host;
  input wire csr_tbl_sel;
  output reg rcfg_rc_done;
  output reg rcfg_rc_err;
  output reg [PD_RC_CODE_W-1:0] rcfg_rc_code;
  output reg [PD_RC_INDEX_W-1:0] rcfg_rc_index;
  output reg [PD_APB_DATA_W-1:0] rcfg_rc_rdata;
  output reg [DATA1_W-1:0] rcfg_tbl_data1;

  // shadow decoders and channel granularity
  input wire [NDEC-1:0] csr_dec_en;
  input wire [NDEC*PD_WAYS_CODE_W-1:0] csr_dec_ways;
  input wire [NDEC*PD_GRAN_W-1:0] csr_dec_gran;
  input wire [NDEC*PD_POS_W-1:0] csr_dec_pos;
  input wire [NDEC*PD_HPA_UNIT_W-1:0] csr_dec_base;
  input wire [NDEC*PD_BLK_W-1:0] csr_dec_size;
  input wire [NDEC*PD_DPA_UNIT_W-1:0] csr_dec_dbase;
  input wire [PD_CHAN_GRAN_W-1:0] csr_chan_gran;

  // status to pd_csr
  output reg rcfg_init_done;
  output wire rcfg_commit_busy;
  output wire rcfg_share_busy;
  output reg rcfg_share_done;
  output reg rcfg_release_done;
  output reg rcfg_unshare_done;
  output reg rcfg_dirty_add_done;
  output wire [QW-1:0] rcfg_queued;
  output reg rcfg_chan_lock;
  output reg rcfg_commit_done;
  output wire [PD_EPOCH_CNT_W-1:0] rcfg_epoch_cnt0;
  output wire [PD_EPOCH_CNT_W-1:0] rcfg_epoch_cnt1;

  // to the request path
  output reg [H-1:0] rcfg_hold;
  output wire [NDEC*PD_DCFG_W-1:0] rcfg_dcfg;
  output reg [PD_CHAN_GRAN_W-1:0] rcfg_chan_gran;
  output reg rcfg_epoch;
  input wire [H-1:0] dec_busy;
  input wire [H-1:0] map_busy;
  input wire [H-1:0] map_req_vld;
  /* verilator lint_off UNUSEDSIGNAL */
  // only the epoch bit of each descriptor is counted here
  input wire [H*PD_LD_W-1:0] map_req_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [PD_CHANS-1:0] mem_r_vld;
  input wire [PD_CHANS-1:0] mem_r_epoch;
  input wire [PD_CHANS-1:0] mem_b_vld;
  input wire [PD_CHANS-1:0] mem_b_epoch;

  // table ports
  output reg [H-1:0] rcfg_fwd_en;
  output reg rcfg_fwd_we;
  output reg [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  output reg [H*PD_FWD_W-1:0] rcfg_fwd_wdata;
  input wire [H*PD_FWD_W-1:0] map_fwd_rdata;
  output reg rcfg_rev_en;
  output reg rcfg_rev_we;
  output reg [PD_BLK_W-1:0] rcfg_rev_addr;
  output reg [PD_REV_W-1:0] rcfg_rev_wdata;
  input wire [PD_REV_W-1:0] map_rev_rdata;

  // snoop filter sweeps
  output wire rcfg_sw_vld;
  output wire [PD_BLK_W-1:0] rcfg_sw_block;
  output wire rcfg_sw_host_only;
  output wire [PD_HOST_W-1:0] rcfg_sw_host;
  input wire sf_sw_busy;
  input wire sf_sw_done;

  // block sanitize
  output wire rcfg_san_vld;
  output wire [PD_BLK_W-1:0] rcfg_san_block;
  input wire bg_san_busy;
  input wire bg_san_done;

  reg [3:0] state_q;
  reg [PD_BLK_W-1:0] sweep_q;

  // pending request
  reg req_pend_q;
  reg [PD_RC_KIND_W-1:0] req_kind_q;
  reg [PD_APB_DATA_W-1:0] req_wdata_q;
  reg [PD_BLK_W-1:0] tbl_index_q;
  reg [PD_HOST_W-1:0] tbl_host_q;
  reg tbl_sel_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_pend_q <= 1'b0;
    end else if (csr_rc_req) begin
      req_pend_q <= 1'b1;
    end else if (rcfg_rc_done) begin
      req_pend_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (csr_rc_req) begin
      req_kind_q  <= csr_rc_kind;
      req_wdata_q <= csr_rc_wdata;
      tbl_index_q <= csr_tbl_index;
      tbl_host_q  <= csr_tbl_host;
      tbl_sel_q   <= csr_tbl_sel;
    end
  end

  wire [2:0] req_op = req_wdata_q[CMD_OP_LSB+:3];
  wire req_supported = (req_op == PD_CMD_ADD_OWNED) || (req_op == PD_CMD_ADD_SHARER) ||
      (req_op == PD_CMD_REMOVE_SHARER) || (req_op == PD_CMD_CLEAR_OMH) ||
      (req_op == PD_CMD_RELEASE);

  // commands of the last commit with work left after it, done one at a time in queue order
  reg [PD_MAP_CMDS-1:0] job_pend_q;
  assign rcfg_share_busy = |job_pend_q;

  // a request not yet answered, and one refused at once because a change is in progress
  wire req_new = req_pend_q && !rcfg_rc_done;
  wire refuse_busy = req_new && (req_kind_q != KIND_TBL_READ) &&
      ((state_q == ST_APPLY) || rcfg_share_busy);
  wire serve = (state_q == ST_IDLE) && req_new && !refuse_busy;

  // map command queue
  reg [QW-1:0] q_count;
  reg [IW-1:0] cmd_q;
  reg [2:0] step_q;
  reg [PD_RC_CODE_W-1:0] code_q;
  reg wait_q;

  assign rcfg_queued = q_count;

  wire queue_full = (q_count == PD_MAP_CMDS);
  wire push = serve && (req_kind_q == KIND_MAP_CMD) && !queue_full && req_supported;
  wire last_cmd = ({1'b0, cmd_q} == q_count - 1'b1);

  wire [PD_BLK_W-1:0] cmd_pool;
  wire [PD_BLK_W-1:0] cmd_hblk;
  wire [PD_HOST_W-1:0] cmd_host;
  wire [PD_HOST_W-1:0] own_host;
  wire [PD_BLK_W-1:0] own_hblk;
  wire [PD_RC_CODE_W-1:0] chk_code;
  wire [H-1:0] apply_fwd_en;
  wire [H*PD_BLK_W-1:0] apply_fwd_addr;
  wire [H*PD_FWD_W-1:0] apply_fwd_wdata;
  wire apply_rev_we;
  wire [PD_REV_W-1:0] apply_rev_wdata;
  wire [PD_MAP_CMDS-1:0] sharers;
  wire [PD_MAP_CMDS-1:0] jobs;
  wire drain_need;
  reg [IW-1:0] job_idx;
  wire [PD_CMD_W-1:0] job_op;
  wire [PD_BLK_W-1:0] job_pool;
  wire [PD_HOST_W-1:0] job_host;
  wire [JOB_STEPS-1:0] job_steps;
  wire job_host_only;
  wire [PD_REV_W-1:0] job_rev_mid;
  wire [PD_REV_W-1:0] job_rev_end;
  wire [PD_HOST_W-1:0] job_fwd_host;
  wire [PD_BLK_W-1:0] job_fwd_addr;
  wire [PD_FWD_W-1:0] job_fwd_wdata;

  wire checking = (state_q == ST_CHK_CMD);

  pd_rcfg_cmd u_cmd (
      .clk            (clk),
      .push_vld       (push),
      .push_idx       (q_count[IW-1:0]),
      .push_op        (req_op),
      .push_pool      (req_wdata_q[CMD_POOL_LSB+:PD_BLK_W]),
      .push_hblk      (req_wdata_q[CMD_HBLK_LSB+:PD_BLK_W]),
      .push_host      (req_wdata_q[CMD_HOST_LSB+:PD_HOST_W]),
      .count          (q_count),
      .cmd            (cmd_q),
      .cmd_pool       (cmd_pool),
      .cmd_hblk       (cmd_hblk),
      .cmd_host       (cmd_host),
      .prev_load      (checking && (step_q == STEP_PREV)),
      .data_load      (checking && (step_q == STEP_ENTRY)),
      .result_load    (checking && (step_q == STEP_RESULT)),
      .map_fwd_rdata  (map_fwd_rdata),
      .map_rev_rdata  (map_rev_rdata),
      .own_host       (own_host),
      .own_hblk       (own_hblk),
      .chk_code       (chk_code),
      .apply_fwd_en   (apply_fwd_en),
      .apply_fwd_addr (apply_fwd_addr),
      .apply_fwd_wdata(apply_fwd_wdata),
      .apply_rev_we   (apply_rev_we),
      .apply_rev_wdata(apply_rev_wdata),
      .sharers        (sharers),
      .jobs           (jobs),
      .drain_need     (drain_need),
      .job_idx        (job_idx),
      .job_op         (job_op),
      .job_pool       (job_pool),
      .job_host       (job_host),
      .job_steps      (job_steps),
      .job_host_only  (job_host_only),
      .job_rev_mid    (job_rev_mid),
      .job_rev_end    (job_rev_end),
      .job_fwd_host   (job_fwd_host),
      .job_fwd_addr   (job_fwd_addr),
      .job_fwd_wdata  (job_fwd_wdata)
  );

  // oldest command with work left
  always @(*) begin : first_job
    integer k;
    job_idx = {IW{1'b0}};
    for (k = PD_MAP_CMDS - 1; k >= 0; k = k - 1) begin
      if (job_pend_q[k]) begin
        job_idx = k[IW-1:0];
      end
    end
  end

  // decoder checks and active settings
  wire dchk_start;
  wire dchk_done;
  wire dchk_fail;
  wire [PD_RC_CODE_W-1:0] dchk_code;
  wire [PD_RC_INDEX_W-1:0] dchk_index;
  wire dcfg_load;
  wire [NDEC*PD_DCFG_W-1:0] dcfg_next;

  pd_rcfg_dchk u_dchk (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_dec_en   (csr_dec_en),
      .csr_dec_ways (csr_dec_ways),
      .csr_dec_gran (csr_dec_gran),
      .csr_dec_pos  (csr_dec_pos),
      .csr_dec_base (csr_dec_base),
      .csr_dec_size (csr_dec_size),
      .csr_dec_dbase(csr_dec_dbase),
      .chk_start    (dchk_start),
      .chk_done     (dchk_done),
      .chk_fail     (dchk_fail),
      .chk_code     (dchk_code),
      .chk_index    (dchk_index),
      .dcfg_load    (dcfg_load),
      .dcfg_next    (dcfg_next),
      .rcfg_dcfg    (rcfg_dcfg)
  );

  // moves of decoders whose range holds mapped blocks
  wire mov_start;
  wire mov_done;
  wire mov_fail;
  wire [PD_RC_INDEX_W-1:0] mov_index;

  pd_rcfg_dmov u_dmov (
      .clk           (clk),
      .rst_n         (rst_n),
      .rcfg_fwd_en   (rcfg_fwd_en),
      .rcfg_fwd_we   (rcfg_fwd_we),
      .rcfg_fwd_addr (rcfg_fwd_addr),
      .rcfg_fwd_wdata(rcfg_fwd_wdata),
      .rcfg_dcfg     (rcfg_dcfg),
      .dcfg_next     (dcfg_next),
      .chk_start     (mov_start),
      .chk_done      (mov_done),
      .chk_fail      (mov_fail),
      .chk_index     (mov_index)
  );

  // hold settle and drain
  reg [1:0] settle_q;
  wire settled = (settle_q == SETTLE);
  wire all_idle = ~|(dec_busy | map_busy);
  wire [PD_HOST_W-1:0] held_host = (state_q == ST_TBL_DRAIN) ? tbl_host_q : job_fwd_host;
  wire host_idle = ~dec_busy[held_host] & ~map_busy[held_host];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'd0;
    end else if (rcfg_hold == {H{1'b0}}) begin
      settle_q <= 2'd0;
    end else if (!settled) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  // requests mapped before the last commit that flipped the epoch are all answered
  wire old_drained = rcfg_epoch ? (rcfg_epoch_cnt0 == 16'd0) : (rcfg_epoch_cnt1 == 16'd0);
  reg drain_q;

  // job sequencing: the steps of the oldest pending command, skipping those it has none of
  reg job_run_q;
  reg job_wait_q;
  reg [2:0] job_step_q;
  reg [2:0] step_next;
  reg step_more;

  always @(*) begin : next_step
    integer k;
    step_next = job_step_q;
    step_more = 1'b0;
    for (k = JOB_STEPS - 1; k >= 0; k = k - 1) begin
      if (job_steps[k] && ((k > job_step_q) || !job_run_q)) begin
        step_next = k[2:0];
        step_more = 1'b1;
      end
    end
  end

  wire job_start = !job_run_q && rcfg_share_busy && !drain_q && (state_q == ST_IDLE);
  wire at_sweep = job_run_q && (job_step_q == STEP_SWEEP);
  wire at_sanitize = job_run_q && (job_step_q == STEP_SANITIZE);
  wire at_rev = job_run_q && ((job_step_q == STEP_REV_MID) || (job_step_q == STEP_REV_END));
  wire at_fwd = job_run_q && (job_step_q == STEP_FWD);
  wire step_end = (at_sweep && job_wait_q && sf_sw_done) ||
      (at_sanitize && job_wait_q && bg_san_done) || (state_q == ST_JOB_REV) ||
      (state_q == ST_SHR_WRITE);
  wire job_end = step_end && !step_more;

  // sequencing
  wire start_commit = serve && (req_kind_q == KIND_COMMIT) && req_wdata_q[COMMIT_GO] &&
      !req_wdata_q[COMMIT_DISCARD];
  wire dec_phase_end = (state_q == ST_CHK_DEC) && dchk_done && settled && all_idle;
  wire mov_phase_end = (state_q == ST_CHK_MOV) && mov_done && !mov_start;
  wire cmd_decide = checking && (step_q == STEP_DECIDE);
  wire commit_pass = (mov_phase_end && !mov_fail && (q_count == 0)) ||
      (cmd_decide && (code_q == 4'd0) && last_cmd);

  assign dchk_start = start_commit;
  assign mov_start = dec_phase_end && !dchk_fail;
  assign dcfg_load = commit_pass;
  assign rcfg_commit_busy = (state_q == ST_CHK_DEC) || (state_q == ST_CHK_MOV) || checking ||
      (state_q == ST_APPLY);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= ST_INIT;
      sweep_q             <= {PD_BLK_W{1'b0}};
      rcfg_init_done      <= 1'b0;
      rcfg_hold           <= {H{1'b1}};
      rcfg_chan_lock      <= 1'b0;
      rcfg_chan_gran      <= 3'd0;
      rcfg_epoch          <= 1'b0;
      rcfg_commit_done    <= 1'b0;
      rcfg_share_done     <= 1'b0;
      rcfg_rc_done        <= 1'b0;
      rcfg_rc_err         <= 1'b0;
      rcfg_rc_code        <= 4'd0;
      rcfg_rc_index       <= 4'd0;
      q_count             <= {QW{1'b0}};
      cmd_q               <= {IW{1'b0}};
      step_q              <= STEP_READ;
      code_q              <= 4'd0;
      wait_q              <= 1'b0;
      job_pend_q          <= {PD_MAP_CMDS{1'b0}};
      drain_q             <= 1'b0;
      job_run_q           <= 1'b0;
      job_wait_q          <= 1'b0;
      job_step_q          <= STEP_SWEEP;
      rcfg_release_done   <= 1'b0;
      rcfg_unshare_done   <= 1'b0;
      rcfg_dirty_add_done <= 1'b0;
    end else begin
      rcfg_rc_done        <= 1'b0;
      rcfg_commit_done    <= 1'b0;
      rcfg_share_done     <= 1'b0;
      rcfg_release_done   <= 1'b0;
      rcfg_unshare_done   <= 1'b0;
      rcfg_dirty_add_done <= 1'b0;

      // refusals that need no table access
      if (req_new && (state_q == ST_INIT)) begin
        rcfg_rc_done  <= 1'b1;
        rcfg_rc_err   <= 1'b1;
        rcfg_rc_code  <= ERR_INIT;
        rcfg_rc_index <= 4'd0;
      end else if (refuse_busy) begin
        rcfg_rc_done  <= 1'b1;
        rcfg_rc_err   <= 1'b1;
        rcfg_rc_code  <= ERR_BUSY;
        rcfg_rc_index <= 4'd0;
      end

      case (state_q)
        ST_INIT: begin
          sweep_q <= sweep_q + 1'b1;
          if (sweep_q == SWEEP_LAST) begin
            state_q        <= ST_IDLE;
            rcfg_init_done <= 1'b1;
            rcfg_hold      <= {H{1'b0}};
          end
        end

        ST_IDLE: begin
          if (serve) begin
            case (req_kind_q)
              KIND_MAP_CMD: begin
                rcfg_rc_done  <= 1'b1;
                rcfg_rc_index <= 4'd0;
                if (queue_full) begin
                  rcfg_rc_err  <= 1'b1;
                  rcfg_rc_code <= ERR_FULL;
                end else if (!req_supported) begin
                  rcfg_rc_err  <= 1'b1;
                  rcfg_rc_code <= ERR_UNSUPPORTED;
                end else begin
                  rcfg_rc_err  <= 1'b0;
                  rcfg_rc_code <= 4'd0;
                  q_count      <= q_count + 1'b1;
                end
              end
              KIND_COMMIT: begin
                if (req_wdata_q[COMMIT_DISCARD]) begin
                  rcfg_rc_done <= 1'b1;
                  rcfg_rc_err  <= 1'b0;
                  q_count      <= {QW{1'b0}};
                end else if (req_wdata_q[COMMIT_GO]) begin
                  // the command checks read the forward maps, so every host is held from the
                  // start and a refused commit only delays requests
                  state_q   <= ST_CHK_DEC;
                  rcfg_hold <= {H{1'b1}};
                end else begin
                  rcfg_rc_done <= 1'b1;
                  rcfg_rc_err  <= 1'b0;
                end
              end
              default: begin
                if (tbl_sel_q) begin
                  state_q <= ST_TBL_ISSUE;
                end else begin
                  state_q               <= ST_TBL_DRAIN;
                  rcfg_hold[tbl_host_q] <= 1'b1;
                end
              end
            endcase
          end else if (at_rev) begin
            state_q <= ST_JOB_REV;
          end else if (at_fwd) begin
            state_q                 <= ST_SHR_DRAIN;
            rcfg_hold[job_fwd_host] <= 1'b1;
          end
        end

        ST_CHK_DEC: begin
          cmd_q  <= {IW{1'b0}};
          step_q <= STEP_READ;
          if (dec_phase_end) begin
            if (dchk_fail) begin
              state_q       <= ST_IDLE;
              rcfg_hold     <= {H{1'b0}};
              rcfg_rc_done  <= 1'b1;
              rcfg_rc_err   <= 1'b1;
              rcfg_rc_code  <= dchk_code;
              rcfg_rc_index <= dchk_index;
            end else begin
              state_q <= ST_CHK_MOV;
            end
          end
        end

        ST_CHK_MOV: begin
          if (mov_phase_end) begin
            if (mov_fail) begin
              state_q       <= ST_IDLE;
              rcfg_hold     <= {H{1'b0}};
              rcfg_rc_done  <= 1'b1;
              rcfg_rc_err   <= 1'b1;
              rcfg_rc_code  <= ERR_UNSUPPORTED;
              rcfg_rc_index <= mov_index;
            end else if (q_count == 0) begin
              state_q <= ST_APPLY;
            end else begin
              state_q <= ST_CHK_CMD;
            end
          end
        end

        // one command at a time, because each is checked against the tables as left by the
        // commands before it
        ST_CHK_CMD: begin
          step_q <= step_q + 3'd1;
          if (step_q == STEP_RESULT) begin
            code_q <= chk_code;
          end
          if (cmd_decide) begin
            step_q <= STEP_READ;
            if (code_q != 4'd0) begin
              state_q       <= ST_IDLE;
              rcfg_hold     <= {H{1'b0}};
              rcfg_rc_done  <= 1'b1;
              rcfg_rc_err   <= 1'b1;
              rcfg_rc_code  <= code_q;
              rcfg_rc_index <= {1'b0, cmd_q};
            end else if (last_cmd) begin
              state_q <= ST_APPLY;
              cmd_q   <= {IW{1'b0}};
            end else begin
              cmd_q <= cmd_q + 1'b1;
            end
          end
        end

        ST_APPLY: begin
          cmd_q <= cmd_q + 1'b1;
          if ((q_count == 0) || last_cmd) begin
            state_q          <= ST_IDLE;
            q_count          <= {QW{1'b0}};
            rcfg_hold        <= {H{1'b0}};
            rcfg_commit_done <= 1'b1;
            // a commit that adds or removes a sharer or releases a block starts a new epoch
            // while every host is held
            if (drain_need) begin
              rcfg_epoch <= ~rcfg_epoch;
              drain_q    <= 1'b1;
            end
          end
        end

        ST_TBL_DRAIN: begin
          if (settled && host_idle) begin
            state_q <= ST_TBL_ISSUE;
          end
        end

        ST_TBL_ISSUE: begin
          state_q <= ST_TBL_WAIT;
          wait_q  <= 1'b0;
        end

        ST_TBL_WAIT: begin
          wait_q <= 1'b1;
          if (wait_q) begin
            state_q       <= ST_IDLE;
            rcfg_hold     <= {H{1'b0}};
            rcfg_rc_done  <= 1'b1;
            rcfg_rc_err   <= 1'b0;
            rcfg_rc_code  <= 4'd0;
            rcfg_rc_index <= 4'd0;
          end
        end

        ST_SHR_DRAIN: begin
          if (settled && host_idle) begin
            state_q <= ST_SHR_WRITE;
          end
        end

        ST_SHR_WRITE: begin
          state_q   <= ST_IDLE;
          rcfg_hold <= {H{1'b0}};
        end

        ST_JOB_REV: begin
          state_q <= ST_IDLE;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // a passing commit is answered while the tables are written
      if (commit_pass) begin
        rcfg_rc_done   <= 1'b1;
        rcfg_rc_err    <= 1'b0;
        rcfg_rc_code   <= 4'd0;
        rcfg_rc_index  <= 4'd0;
        rcfg_chan_lock <= 1'b1;
        rcfg_chan_gran <= csr_chan_gran;
        job_pend_q     <= jobs;
      end

      if (drain_q && old_drained && (state_q != ST_APPLY)) begin
        drain_q <= 1'b0;
      end

      // job steps
      if (job_start) begin
        job_run_q  <= 1'b1;
        job_wait_q <= 1'b0;
        job_step_q <= step_next;
      end else if (step_end) begin
        job_wait_q <= 1'b0;
        job_step_q <= step_next;
        if (job_end) begin
          job_run_q <= 1'b0;
          job_pend_q[job_idx] <= 1'b0;
          rcfg_share_done     <= (job_op == PD_CMD_ADD_SHARER) &&
              ((job_pend_q & ~(BIT_ONE << job_idx) & sharers) == {PD_MAP_CMDS{1'b0}});
          rcfg_release_done <= (job_op == PD_CMD_RELEASE);
          rcfg_unshare_done <= (job_op == PD_CMD_REMOVE_SHARER);
          rcfg_dirty_add_done <= (job_op == PD_CMD_ADD_OWNED);
        end
      end else if (rcfg_sw_vld || rcfg_san_vld) begin
        job_wait_q <= 1'b1;
      end
    end
  end

  // sweep and sanitize starts, one at a time; the start waits in the same cycle for the
  // target's busy flag, so a walk the target begins on its own is never overlapped
  assign rcfg_sw_vld = at_sweep && !job_wait_q && !sf_sw_busy;
  assign rcfg_sw_block = job_pool;
  assign rcfg_sw_host_only = job_host_only;
  assign rcfg_sw_host = job_host;
  assign rcfg_san_vld = at_sanitize && !job_wait_q && !bg_san_busy;
  assign rcfg_san_block = job_pool;

  // table read result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcfg_rc_rdata  <= 32'd0;
      rcfg_tbl_data1 <= {DATA1_W{1'b0}};
    end else if ((state_q == ST_TBL_WAIT) && wait_q) begin
      if (tbl_sel_q) begin
        rcfg_rc_rdata  <= map_rev_rdata[31:0];
        rcfg_tbl_data1 <= map_rev_rdata[PD_REV_W-1:32];
      end else begin
        rcfg_rc_rdata  <= {{(32 - PD_FWD_W) {1'b0}}, map_fwd_rdata[tbl_host_q*PD_FWD_W+:PD_FWD_W]};
        rcfg_tbl_data1 <= {DATA1_W{1'b0}};
      end
    end
  end

  // table ports
  always @(*) begin : table_ports
    integer h;
    rcfg_fwd_en    = {H{1'b0}};
    rcfg_fwd_we    = 1'b0;
    rcfg_fwd_wdata = {(H * PD_FWD_W) {1'b0}};
    rcfg_rev_en    = 1'b0;
    rcfg_rev_we    = 1'b0;
    rcfg_rev_addr  = cmd_pool;
    rcfg_rev_wdata = apply_rev_wdata;
    for (h = 0; h < H; h = h + 1) begin
      rcfg_fwd_addr[h*PD_BLK_W+:PD_BLK_W] = cmd_hblk;
    end
    case (state_q)
      ST_INIT: begin
        rcfg_fwd_en    = {H{1'b1}};
        rcfg_fwd_we    = 1'b1;
        rcfg_rev_en    = 1'b1;
        rcfg_rev_we    = 1'b1;
        rcfg_rev_addr  = sweep_q;
        rcfg_rev_wdata = {PD_REV_W{1'b0}};
        rcfg_rev_wdata[PD_REV_STATE_LSB+:3] = PD_BLK_DIRTY;
        for (h = 0; h < H; h = h + 1) begin
          rcfg_fwd_addr[h*PD_BLK_W+:PD_BLK_W] = sweep_q;
        end
      end
      ST_CHK_CMD: begin
        if (step_q == STEP_READ) begin
          rcfg_fwd_en[cmd_host] = 1'b1;
          rcfg_rev_en = 1'b1;
        end else if (step_q == STEP_ENTRY) begin
          rcfg_fwd_en[own_host] = 1'b1;
          rcfg_fwd_addr[own_host*PD_BLK_W+:PD_BLK_W] = own_hblk;
        end
      end
      ST_APPLY: begin
        if (q_count != 0) begin
          rcfg_fwd_en    = apply_fwd_en;
          rcfg_fwd_we    = 1'b1;
          rcfg_fwd_addr  = apply_fwd_addr;
          rcfg_fwd_wdata = apply_fwd_wdata;
          rcfg_rev_en    = apply_rev_we;
          rcfg_rev_we    = 1'b1;
        end
      end
      ST_TBL_ISSUE: begin
        rcfg_rev_addr = tbl_index_q;
        for (h = 0; h < H; h = h + 1) begin
          rcfg_fwd_addr[h*PD_BLK_W+:PD_BLK_W] = tbl_index_q;
        end
        if (tbl_sel_q) begin
          rcfg_rev_en = 1'b1;
        end else begin
          rcfg_fwd_en[tbl_host_q] = 1'b1;
        end
      end
      ST_SHR_WRITE: begin
        rcfg_fwd_en[job_fwd_host] = 1'b1;
        rcfg_fwd_we = 1'b1;
        rcfg_fwd_addr[job_fwd_host*PD_BLK_W+:PD_BLK_W] = job_fwd_addr;
        rcfg_fwd_wdata[job_fwd_host*PD_FWD_W+:PD_FWD_W] = job_fwd_wdata;
      end
      ST_JOB_REV: begin
        rcfg_rev_en    = 1'b1;
        rcfg_rev_we    = 1'b1;
        rcfg_rev_addr  = job_pool;
        rcfg_rev_wdata = (job_step_q == STEP_REV_MID) ? job_rev_mid : job_rev_end;
      end
      default: begin
      end
    endcase
  end

  // epoch counters
  reg [H-1:0] map_req_epoch;

  always @(*) begin : epoch_bits
    integer h;
    for (h = 0; h < H; h = h + 1) begin
      map_req_epoch[h] = map_req_desc[h*PD_LD_W+PD_LD_EPOCH];
    end
  end

  pd_rcfg_epoch u_epoch (
      .clk            (clk),
      .rst_n          (rst_n),
      .map_req_vld    (map_req_vld),
      .map_req_epoch  (map_req_epoch),
      .mem_r_vld      (mem_r_vld),
      .mem_r_epoch    (mem_r_epoch),
      .mem_b_vld      (mem_b_vld),
      .mem_b_epoch    (mem_b_epoch),
      .rcfg_epoch_cnt0(rcfg_epoch_cnt0),
      .rcfg_epoch_cnt1(rcfg_epoch_cnt1)
  );

endmodule
