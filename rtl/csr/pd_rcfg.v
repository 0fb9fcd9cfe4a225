module pd_rcfg (
    input wire clk,
    input wire rst_n,

    // requests from pd_csr
    input  wire        csr_rc_req,
    input  wire [ 1:0] csr_rc_kind,
    input  wire [31:0] csr_rc_wdata,
    input  wire [10:0] csr_tbl_index,
    input  wire [ 1:0] csr_tbl_host,
    input  wire        csr_tbl_sel,
    output reg         rcfg_rc_done,
    output reg         rcfg_rc_err,
    output reg  [ 3:0] rcfg_rc_code,
    output reg  [ 3:0] rcfg_rc_index,
    output reg  [31:0] rcfg_rc_rdata,
    output reg  [20:0] rcfg_tbl_data1,

    // shadow decoders and channel granularity
    input wire [   16-1:0] csr_dec_en,
    input wire [ 16*3-1:0] csr_dec_ways,
    input wire [ 16*3-1:0] csr_dec_gran,
    input wire [ 16*4-1:0] csr_dec_pos,
    input wire [16*24-1:0] csr_dec_base,
    input wire [16*11-1:0] csr_dec_size,
    input wire [16*10-1:0] csr_dec_dbase,
    input wire [      2:0] csr_chan_gran,

    // status to pd_csr
    output reg         rcfg_init_done,
    output wire        rcfg_commit_busy,
    output wire [ 3:0] rcfg_queued,
    output reg         rcfg_chan_lock,
    output reg         rcfg_commit_done,
    output wire [15:0] rcfg_epoch_cnt0,
    output wire [15:0] rcfg_epoch_cnt1,

    // to the request path
    output reg  [    4-1:0] rcfg_hold,
    output wire [16*80-1:0] rcfg_dcfg,
    output reg  [      2:0] rcfg_chan_gran,
    output wire             rcfg_epoch,
    input  wire [    4-1:0] dec_busy,
    input  wire [    4-1:0] map_busy,
    input  wire [    4-1:0] map_req_vld,
    input  wire [ 4*68-1:0] map_req_desc,
    input  wire [      1:0] mem_r_vld,
    input  wire [      1:0] mem_r_epoch,
    input  wire [      1:0] mem_b_vld,
    input  wire [      1:0] mem_b_epoch,

    // table ports
    output reg  [   4-1:0] rcfg_fwd_en,
    output reg             rcfg_fwd_we,
    output reg  [    10:0] rcfg_fwd_addr,
    output reg  [    13:0] rcfg_fwd_wdata,
    input  wire [4*14-1:0] map_fwd_rdata,
    output reg             rcfg_rev_en,
    output reg             rcfg_rev_we,
    output reg  [    10:0] rcfg_rev_addr,
    output reg  [    52:0] rcfg_rev_wdata,
    input  wire [    52:0] map_rev_rdata
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  // request kinds
  localparam [1:0] KIND_MAP_CMD = 2'd0;
  localparam [1:0] KIND_COMMIT = 2'd1;
  localparam [1:0] KIND_TBL_READ = 2'd2;

  // refusal codes
  localparam [3:0] ERR_INIT = 4'd1;
  localparam [3:0] ERR_COMMIT = 4'd2;
  localparam [3:0] ERR_FULL = 4'd3;
  localparam [3:0] ERR_UNSUPPORTED = 4'd4;
  localparam [3:0] ERR_NOT_FREE = 4'd5;
  localparam [3:0] ERR_MAPPED = 4'd6;
  localparam [3:0] ERR_CONFLICT = 4'd7;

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

  localparam [3:0] ST_INIT = 4'd0;
  localparam [3:0] ST_IDLE = 4'd1;
  localparam [3:0] ST_CHK_DEC = 4'd2;
  localparam [3:0] ST_CHK_CMD = 4'd3;
  localparam [3:0] ST_CHK_END = 4'd4;
  localparam [3:0] ST_APPLY = 4'd5;
  localparam [3:0] ST_TBL_DRAIN = 4'd6;
  localparam [3:0] ST_TBL_ISSUE = 4'd7;
  localparam [3:0] ST_TBL_WAIT = 4'd8;

  localparam QW = 4;
  localparam [PD_BLK_W-1:0] SWEEP_LAST = {PD_BLK_W{1'b1}};

  reg [         3:0] state_q;
  reg [PD_BLK_W-1:0] sweep_q;

  // pending request
  reg                req_pend_q;
  reg [         1:0] req_kind_q;
  reg [        31:0] req_wdata_q;
  reg [PD_BLK_W-1:0] tbl_index_q;
  reg [         1:0] tbl_host_q;
  reg                tbl_sel_q;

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

  // map command queue
  reg [PD_BLK_W-1:0] q_pool[0:PD_MAP_CMDS-1];
  reg [PD_BLK_W-1:0] q_hblk[0:PD_MAP_CMDS-1];
  reg [PD_HOST_W-1:0] q_host[0:PD_MAP_CMDS-1];
  reg [QW-1:0] q_count;

  assign rcfg_queued = q_count;

  // earlier queued command naming the same pool block or host block
  reg [PD_MAP_CMDS-1:0] conflict;
  integer j;
  integer k;

  always @(*) begin
    for (k = 0; k < PD_MAP_CMDS; k = k + 1) begin
      conflict[k] = 1'b0;
      for (j = 0; j < k; j = j + 1) begin
        if ((q_pool[j] == q_pool[k]) || ((q_host[j] == q_host[k]) && (q_hblk[j] == q_hblk[k]))) begin
          conflict[k] = 1'b1;
        end
      end
    end
  end

  // command pointer and its read pipeline
  reg  [       QW-2:0] cmd_q;
  reg                  rd_vld_s1;
  reg  [       QW-2:0] rd_cmd_s1;
  reg                  rd_vld_s2;
  reg  [       QW-2:0] rd_cmd_s2;

  wire [ PD_BLK_W-1:0] cmd_pool = q_pool[cmd_q];
  wire [ PD_BLK_W-1:0] cmd_hblk = q_hblk[cmd_q];
  wire [PD_HOST_W-1:0] cmd_host = q_host[cmd_q];
  wire                 last_cmd = ({1'b0, cmd_q} == q_count - 1'b1);

  // decoder checks and active settings
  wire                 dchk_start;
  wire                 dchk_done;
  wire                 dchk_fail;
  wire [          3:0] dchk_code;
  wire [          3:0] dchk_index;
  wire                 dcfg_load;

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
      .rcfg_dcfg    (rcfg_dcfg)
  );

  // hold settle and drain
  reg  [1:0] settle_q;
  wire       all_idle = ~|(dec_busy | map_busy);
  wire       host_idle = ~dec_busy[tbl_host_q] & ~map_busy[tbl_host_q];
  wire       settled = (settle_q == SETTLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= 2'd0;
    end else if (rcfg_hold == 4'd0) begin
      settle_q <= 2'd0;
    end else if (!settled) begin
      settle_q <= settle_q + 2'd1;
    end
  end

  // command checks against the tables
  wire [PD_FWD_W-1:0] chk_fwd = map_fwd_rdata[q_host[rd_cmd_s2]*PD_FWD_W+:PD_FWD_W];
  wire [2:0] chk_state = map_rev_rdata[PD_REV_STATE_LSB+:3];
  reg [3:0] cmd_code;

  always @(*) begin
    if ((chk_state != PD_BLK_FREE) && (chk_state != PD_BLK_DIRTY)) begin
      cmd_code = ERR_NOT_FREE;
    end else if (chk_fwd[PD_FWD_VALID]) begin
      cmd_code = ERR_MAPPED;
    end else if (conflict[rd_cmd_s2]) begin
      cmd_code = ERR_CONFLICT;
    end else begin
      cmd_code = 4'd0;
    end
  end

  reg cmd_fail_q;
  reg [3:0] cmd_fail_code_q;
  reg [QW-2:0] cmd_fail_index_q;

  // table read wait
  reg wait_q;

  // sequencing
  wire start_commit = (state_q == ST_IDLE) && req_pend_q && !rcfg_rc_done &&
      (req_kind_q == KIND_COMMIT) && req_wdata_q[COMMIT_GO] && !req_wdata_q[COMMIT_DISCARD];
  wire dec_phase_end = (state_q == ST_CHK_DEC) && dchk_done && settled && all_idle;
  wire cmd_phase_end = (state_q == ST_CHK_END) && !rd_vld_s1 && !rd_vld_s2;
  wire commit_pass = (dec_phase_end && !dchk_fail && (q_count == 0)) ||
      (cmd_phase_end && !cmd_fail_q);

  assign dchk_start = start_commit;
  assign dcfg_load = commit_pass;
  assign rcfg_commit_busy = (state_q == ST_CHK_DEC) || (state_q == ST_CHK_CMD) ||
      (state_q == ST_CHK_END) || (state_q == ST_APPLY);

  // the epoch flips only on release, which this release does not build
  assign rcfg_epoch = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q          <= ST_INIT;
      sweep_q          <= {PD_BLK_W{1'b0}};
      rcfg_init_done   <= 1'b0;
      rcfg_hold        <= 4'hf;
      rcfg_chan_lock   <= 1'b0;
      rcfg_chan_gran   <= 3'd0;
      rcfg_commit_done <= 1'b0;
      rcfg_rc_done     <= 1'b0;
      rcfg_rc_err      <= 1'b0;
      rcfg_rc_code     <= 4'd0;
      rcfg_rc_index    <= 4'd0;
      q_count          <= {QW{1'b0}};
      cmd_q            <= {(QW - 1) {1'b0}};
      rd_vld_s1        <= 1'b0;
      rd_vld_s2        <= 1'b0;
      cmd_fail_q       <= 1'b0;
      cmd_fail_code_q  <= 4'd0;
      cmd_fail_index_q <= {(QW - 1) {1'b0}};
      wait_q           <= 1'b0;
    end else begin
      rcfg_rc_done     <= 1'b0;
      rcfg_commit_done <= 1'b0;
      rd_vld_s1        <= (state_q == ST_CHK_CMD);
      rd_vld_s2        <= rd_vld_s1;

      // refusals that need no table access
      if (req_pend_q && !rcfg_rc_done) begin
        if (state_q == ST_INIT) begin
          rcfg_rc_done  <= 1'b1;
          rcfg_rc_err   <= 1'b1;
          rcfg_rc_code  <= ERR_INIT;
          rcfg_rc_index <= 4'd0;
        end else if ((state_q == ST_APPLY) && (req_kind_q != KIND_TBL_READ)) begin
          rcfg_rc_done  <= 1'b1;
          rcfg_rc_err   <= 1'b1;
          rcfg_rc_code  <= ERR_COMMIT;
          rcfg_rc_index <= 4'd0;
        end
      end

      case (state_q)
        ST_INIT: begin
          sweep_q <= sweep_q + 1'b1;
          if (sweep_q == SWEEP_LAST) begin
            state_q        <= ST_IDLE;
            rcfg_init_done <= 1'b1;
            rcfg_hold      <= 4'h0;
          end
        end

        ST_IDLE: begin
          if (req_pend_q && !rcfg_rc_done) begin
            case (req_kind_q)
              KIND_MAP_CMD: begin
                rcfg_rc_done  <= 1'b1;
                rcfg_rc_index <= 4'd0;
                if (q_count == PD_MAP_CMDS) begin
                  rcfg_rc_err  <= 1'b1;
                  rcfg_rc_code <= ERR_FULL;
                end else if (req_op != PD_CMD_ADD_OWNED) begin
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
                  rcfg_hold <= 4'hf;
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
          end
        end

        ST_CHK_DEC: begin
          cmd_q      <= {(QW - 1) {1'b0}};
          cmd_fail_q <= 1'b0;
          if (dec_phase_end) begin
            if (dchk_fail) begin
              state_q       <= ST_IDLE;
              rcfg_hold     <= 4'h0;
              rcfg_rc_done  <= 1'b1;
              rcfg_rc_err   <= 1'b1;
              rcfg_rc_code  <= dchk_code;
              rcfg_rc_index <= dchk_index;
            end else if (q_count == 0) begin
              state_q <= ST_APPLY;
            end else begin
              state_q <= ST_CHK_CMD;
            end
          end
        end

        ST_CHK_CMD: begin
          cmd_q <= cmd_q + 1'b1;
          if (last_cmd) begin
            state_q <= ST_CHK_END;
          end
        end

        ST_CHK_END: begin
          cmd_q <= {(QW - 1) {1'b0}};
          if (cmd_phase_end) begin
            if (cmd_fail_q) begin
              state_q       <= ST_IDLE;
              rcfg_hold     <= 4'h0;
              rcfg_rc_done  <= 1'b1;
              rcfg_rc_err   <= 1'b1;
              rcfg_rc_code  <= cmd_fail_code_q;
              rcfg_rc_index <= {1'b0, cmd_fail_index_q};
            end else begin
              state_q <= ST_APPLY;
            end
          end
        end

        ST_APPLY: begin
          if ((q_count == 0) || last_cmd) begin
            state_q          <= ST_IDLE;
            q_count          <= {QW{1'b0}};
            rcfg_hold        <= 4'h0;
            rcfg_commit_done <= 1'b1;
          end
          cmd_q <= cmd_q + 1'b1;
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
            rcfg_hold     <= 4'h0;
            rcfg_rc_done  <= 1'b1;
            rcfg_rc_err   <= 1'b0;
            rcfg_rc_code  <= 4'd0;
            rcfg_rc_index <= 4'd0;
          end
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase

      // command check results, first failure in queue order
      if (rd_vld_s2 && !cmd_fail_q && (cmd_code != 4'd0)) begin
        cmd_fail_q       <= 1'b1;
        cmd_fail_code_q  <= cmd_code;
        cmd_fail_index_q <= rd_cmd_s2;
      end

      // a passing commit is answered while the tables are written
      if (commit_pass) begin
        rcfg_rc_done   <= 1'b1;
        rcfg_rc_err    <= 1'b0;
        rcfg_rc_code   <= 4'd0;
        rcfg_rc_index  <= 4'd0;
        rcfg_chan_lock <= 1'b1;
        rcfg_chan_gran <= csr_chan_gran;
      end
    end
  end

  always @(posedge clk) begin
    rd_cmd_s1 <= cmd_q;
    rd_cmd_s2 <= rd_cmd_s1;
  end

  // queue storage
  always @(posedge clk) begin
    if ((state_q == ST_IDLE) && req_pend_q && !rcfg_rc_done && (req_kind_q == KIND_MAP_CMD) &&
        (q_count != PD_MAP_CMDS) && (req_op == PD_CMD_ADD_OWNED)) begin
      q_pool[q_count[QW-2:0]] <= req_wdata_q[CMD_POOL_LSB+:PD_BLK_W];
      q_hblk[q_count[QW-2:0]] <= req_wdata_q[CMD_HBLK_LSB+:PD_BLK_W];
      q_host[q_count[QW-2:0]] <= req_wdata_q[CMD_HOST_LSB+:PD_HOST_W];
    end
  end

  // table read result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcfg_rc_rdata  <= 32'd0;
      rcfg_tbl_data1 <= {(PD_REV_W - 32) {1'b0}};
    end else if ((state_q == ST_TBL_WAIT) && wait_q) begin
      if (tbl_sel_q) begin
        rcfg_rc_rdata  <= map_rev_rdata[31:0];
        rcfg_tbl_data1 <= map_rev_rdata[PD_REV_W-1:32];
      end else begin
        rcfg_rc_rdata  <= {{(32 - PD_FWD_W) {1'b0}}, map_fwd_rdata[tbl_host_q*PD_FWD_W+:PD_FWD_W]};
        rcfg_tbl_data1 <= {(PD_REV_W - 32) {1'b0}};
      end
    end else if (rcfg_rc_done && (req_kind_q != KIND_TBL_READ)) begin
      rcfg_rc_rdata <= 32'd0;
    end
  end

  // table ports
  reg [PD_REV_W-1:0] owned_entry;

  always @(*) begin : owned_entry_form
    integer h;
    owned_entry = {PD_REV_W{1'b0}};
    owned_entry[PD_REV_STATE_LSB+:3] = PD_BLK_OWNED;
    owned_entry[PD_REV_OWNER_LSB+:PD_HOST_W] = cmd_host;
    for (h = 0; h < PD_HOSTS; h = h + 1) begin
      if (cmd_host == h[PD_HOST_W-1:0]) begin
        owned_entry[PD_REV_HVALID_LSB+h] = 1'b1;
        owned_entry[PD_REV_HBLK_LSB+h*PD_BLK_W+:PD_BLK_W] = cmd_hblk;
      end
    end
  end

  always @(*) begin
    rcfg_fwd_en    = 4'h0;
    rcfg_fwd_we    = 1'b0;
    rcfg_fwd_addr  = cmd_hblk;
    rcfg_fwd_wdata = {PD_FWD_W{1'b0}};
    rcfg_rev_en    = 1'b0;
    rcfg_rev_we    = 1'b0;
    rcfg_rev_addr  = cmd_pool;
    rcfg_rev_wdata = owned_entry;
    case (state_q)
      ST_INIT: begin
        rcfg_fwd_en    = 4'hf;
        rcfg_fwd_we    = 1'b1;
        rcfg_fwd_addr  = sweep_q;
        rcfg_rev_en    = 1'b1;
        rcfg_rev_we    = 1'b1;
        rcfg_rev_addr  = sweep_q;
        rcfg_rev_wdata = {{(PD_REV_W - 3) {1'b0}}, PD_BLK_DIRTY};
      end
      ST_CHK_CMD: begin
        rcfg_fwd_en[cmd_host] = 1'b1;
        rcfg_rev_en = 1'b1;
      end
      ST_APPLY: begin
        if (q_count != 0) begin
          rcfg_fwd_en[cmd_host] = 1'b1;
          rcfg_fwd_we = 1'b1;
          rcfg_fwd_wdata[PD_FWD_VALID] = 1'b1;
          rcfg_fwd_wdata[PD_FWD_BLK_LSB+:PD_BLK_W] = cmd_pool;
          rcfg_rev_en = 1'b1;
          rcfg_rev_we = 1'b1;
        end
      end
      ST_TBL_ISSUE: begin
        rcfg_fwd_addr = tbl_index_q;
        rcfg_rev_addr = tbl_index_q;
        if (tbl_sel_q) begin
          rcfg_rev_en = 1'b1;
        end else begin
          rcfg_fwd_en[tbl_host_q] = 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // epoch counters
  reg [3:0] map_req_epoch;

  always @(*) begin : epoch_bits
    integer h;
    for (h = 0; h < PD_HOSTS; h = h + 1) begin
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
