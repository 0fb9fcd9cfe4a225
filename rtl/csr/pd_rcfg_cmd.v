module pd_rcfg_cmd (
    clk,
    push_vld,
    push_idx,
    push_op,
    push_pool,
    push_hblk,
    push_host,
    count,
    cmd,
    cmd_pool,
    cmd_hblk,
    cmd_host,
    prev_load,
    data_load,
    result_load,
    map_fwd_rdata,
    map_rev_rdata,
    own_host,
    own_hblk,
    chk_code,
    apply_fwd_en,
    apply_fwd_addr,
    apply_fwd_wdata,
    apply_rev_we,
    apply_rev_wdata,
    sharers,
    jobs,
    drain_need,
    job_idx,
    job_op,
    job_pool,
    job_host,
    job_steps,
    job_host_only,
    job_rev_mid,
    job_rev_end,
    job_fwd_host,
    job_fwd_addr,
    job_fwd_wdata
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam N = PD_MAP_CMDS;
  localparam IW = PD_CMD_IDX_W;
  localparam H = PD_HOSTS;

  localparam [3:0] ERR_NOT_FREE = 4'd5;
  localparam [3:0] ERR_MAPPED = 4'd6;
  localparam [3:0] ERR_CONFLICT = 4'd7;
  localparam [3:0] ERR_SHARE = 4'd15;

  // job steps, taken in this order and skipped where the command has none
  localparam JOB_STEPS = PD_JOB_STEPS;
  localparam STEP_SWEEP = 0;
  localparam STEP_REV_MID = 1;
  localparam STEP_SANITIZE = 2;
  localparam STEP_REV_END = 3;
  localparam STEP_FWD = 4;

  input wire clk;

  // queue write
  input wire push_vld;
  input wire [IW-1:0] push_idx;
  input wire [PD_CMD_W-1:0] push_op;
  input wire [PD_BLK_W-1:0] push_pool;
  input wire [PD_BLK_W-1:0] push_hblk;
  input wire [PD_HOST_W-1:0] push_host;
  input wire [IW:0] count;

  // command under check or apply
  input wire [IW-1:0] cmd;
  output wire [PD_BLK_W-1:0] cmd_pool;
  output wire [PD_BLK_W-1:0] cmd_hblk;
  output wire [PD_HOST_W-1:0] cmd_host;

  // check steps and table data
  input wire prev_load;
  input wire data_load;
  input wire result_load;
  input wire [H*PD_FWD_W-1:0] map_fwd_rdata;
  input wire [PD_REV_W-1:0] map_rev_rdata;
  output wire [PD_HOST_W-1:0] own_host;
  output wire [PD_BLK_W-1:0] own_hblk;
  output reg [PD_RC_CODE_W-1:0] chk_code;

  // table writes of the command at apply
  output reg [H-1:0] apply_fwd_en;
  output reg [H*PD_BLK_W-1:0] apply_fwd_addr;
  output reg [H*PD_FWD_W-1:0] apply_fwd_wdata;
  output wire apply_rev_we;
  output wire [PD_REV_W-1:0] apply_rev_wdata;

  // background work left by the commit, one command at a time in queue order
  output reg [N-1:0] sharers;
  output reg [N-1:0] jobs;
  output wire drain_need;
  input wire [IW-1:0] job_idx;
  output wire [PD_CMD_W-1:0] job_op;
  output wire [PD_BLK_W-1:0] job_pool;
  output wire [PD_HOST_W-1:0] job_host;
  output reg [JOB_STEPS-1:0] job_steps;
  output wire job_host_only;
  output reg [PD_REV_W-1:0] job_rev_mid;
  output reg [PD_REV_W-1:0] job_rev_end;
  output reg [PD_HOST_W-1:0] job_fwd_host;
  output reg [PD_BLK_W-1:0] job_fwd_addr;
  output reg [PD_FWD_W-1:0] job_fwd_wdata;

  reg [2:0] q_op[0:N-1];
  reg [PD_BLK_W-1:0] q_pool[0:N-1];
  reg [PD_BLK_W-1:0] q_hblk[0:N-1];
  reg [PD_HOST_W-1:0] q_host[0:N-1];

  always @(posedge clk) begin
    if (push_vld) begin
      q_op[push_idx]   <= push_op;
      q_pool[push_idx] <= push_pool;
      q_hblk[push_idx] <= push_hblk;
      q_host[push_idx] <= push_host;
    end
  end

  wire [2:0] cmd_op = q_op[cmd];

  assign cmd_pool = q_pool[cmd];
  assign cmd_hblk = q_hblk[cmd];
  assign cmd_host = q_host[cmd];

  // a dirty block added as owned is sanitized before its entry turns valid
  reg res_dirty[0:N-1];
  reg res_last[0:N-1];
  reg [N-1:0] drainers;

  always @(*) begin : job_list
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      sharers[k] = (q_op[k] == PD_CMD_ADD_SHARER);
      drainers[k] = (k < count) && (sharers[k] ||
          (q_op[k] == PD_CMD_REMOVE_SHARER) || (q_op[k] == PD_CMD_RELEASE));
      jobs[k] = drainers[k] || ((k < count) && (q_op[k] == PD_CMD_ADD_OWNED) && res_dirty[k]);
    end
  end

  assign drain_need = |drainers;

  // earlier commands on the same pool block, and conflicts (code 7); registered because the
  // queue is still for many cycles before a check reads them
  reg [N-1:0] pool_eq[0:N-1];
  reg [N-1:0] conflict;
  reg [N-1:0] pool_eq_q[0:N-1];
  reg [N-1:0] conflict_q;

  always @(*) begin : conflicts
    integer j;
    integer k;
    reg same_pool;
    reg same_host;
    reg same_hblk;
    reg maps;
    reg unmaps_j;
    reg unmaps_k;
    for (k = 0; k < N; k = k + 1) begin
      conflict[k] = 1'b0;
      for (j = 0; j < N; j = j + 1) begin
        same_pool = (q_pool[j] == q_pool[k]);
        same_host = (q_host[j] == q_host[k]);
        same_hblk = same_host && (q_hblk[j] == q_hblk[k]);
        maps = (q_op[j] == PD_CMD_ADD_OWNED) || (q_op[j] == PD_CMD_ADD_SHARER);
        unmaps_j = (q_op[j] == PD_CMD_REMOVE_SHARER) || (q_op[j] == PD_CMD_RELEASE);
        unmaps_k = (q_op[k] == PD_CMD_REMOVE_SHARER) || (q_op[k] == PD_CMD_RELEASE);
        pool_eq[k][j] = (j < k) && same_pool;
        if (j < k) begin
          // a remove sharer or release is the only command of the commit on its block
          conflict[k] = conflict[k] | (same_pool & (unmaps_j | unmaps_k));
          if (q_op[k] == PD_CMD_ADD_OWNED) begin
            conflict[k] = conflict[k] | same_pool | (maps & same_hblk);
          end else if (q_op[k] == PD_CMD_ADD_SHARER) begin
            conflict[k] = conflict[k] | (maps & (same_hblk | (same_pool & same_host)));
          end
        end
      end
    end
  end

  always @(posedge clk) begin : conflicts_reg
    integer k;
    for (k = 0; k < N; k = k + 1) begin
      pool_eq_q[k] <= pool_eq[k];
    end
    conflict_q <= conflict;
  end

  wire [N-1:0] earlier_same = pool_eq_q[cmd];

  // per-command results: the reverse entry, owner-may-hold and the sharers added in this
  // commit, each as left by the command
  reg [PD_REV_W-1:0] res_rev[0:N-1];
  reg res_omh[0:N-1];
  reg [H-1:0] res_new[0:N-1];
  reg drain_omh[0:N-1];

  // step 1: the latest earlier command on the same pool block
  reg [N-1:0] prev_sel;
  reg [N-1:0] prev_sel_q;

  always @(*) begin : latest_earlier
    integer j;
    prev_sel = {N{1'b0}};
    for (j = 0; j < N; j = j + 1) begin
      if (earlier_same[j]) begin
        prev_sel = {N{1'b0}};
        prev_sel[j] = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (prev_load) begin
      prev_sel_q <= prev_sel;
    end
  end

  // step 2: committed entries
  reg [PD_REV_W-1:0] rev_q;
  reg fwd_valid_q;
  reg [PD_HOST_W-1:0] own_q;

  assign own_host = map_rev_rdata[PD_REV_OWNER_LSB+:PD_HOST_W];
  assign own_hblk = map_rev_rdata[PD_REV_HBLK_LSB+own_host*PD_BLK_W+:PD_BLK_W];

  always @(posedge clk) begin
    if (data_load) begin
      rev_q       <= map_rev_rdata;
      fwd_valid_q <= map_fwd_rdata[cmd_host*PD_FWD_W+PD_FWD_VALID];
      own_q       <= own_host;
    end
  end

  // step 4: the block as left by earlier commands, checks and the new result
  wire omh_rd = map_fwd_rdata[own_q*PD_FWD_W+PD_FWD_OMH];
  reg [PD_REV_W-1:0] prev_rev;
  reg prev_omh;
  reg [H-1:0] prev_new;

  reg [PD_REV_W-1:0] left_rev;
  reg left_omh;
  reg [H-1:0] left_new;

  always @(*) begin : prev_mux
    integer j;
    left_rev = {PD_REV_W{1'b0}};
    left_omh = 1'b0;
    left_new = {H{1'b0}};
    for (j = 0; j < N; j = j + 1) begin
      left_rev = left_rev | ({PD_REV_W{prev_sel_q[j]}} & res_rev[j]);
      left_omh = left_omh | (prev_sel_q[j] & res_omh[j]);
      left_new = left_new | ({H{prev_sel_q[j]}} & res_new[j]);
    end
    if (prev_sel_q == {N{1'b0}}) begin
      prev_rev = rev_q;
      prev_omh = omh_rd;
      prev_new = {H{1'b0}};
    end else begin
      prev_rev = left_rev;
      prev_omh = left_omh;
      prev_new = left_new;
    end
  end

  wire [2:0] commit_state = rev_q[PD_REV_STATE_LSB+:3];
  wire [2:0] prev_state = prev_rev[PD_REV_STATE_LSB+:3];
  wire [PD_HOST_W-1:0] prev_owner = prev_rev[PD_REV_OWNER_LSB+:PD_HOST_W];
  wire [H-1:0] prev_hvalid = prev_rev[PD_REV_HVALID_LSB+:H];
  wire [H-1:0] host_bit = {{(H - 1) {1'b0}}, 1'b1} << cmd_host;

  // a sharer added earlier in this commit for the same host is a conflict, not code 15
  wire host_holds = (prev_owner == cmd_host) || |(prev_hvalid & ~prev_new & host_bit);
  wire prev_usable = (prev_state == PD_BLK_OWNED) || (prev_state == PD_BLK_SHARED);

  wire [H-1:0] owner_bit = {{(H - 1) {1'b0}}, 1'b1} << prev_owner;
  wire is_sharer = (prev_state == PD_BLK_SHARED) && (prev_owner != cmd_host) &&
      |(prev_hvalid & host_bit);

  reg [PD_REV_W-1:0] new_rev;
  reg new_omh;
  reg [H-1:0] new_new;
  reg new_dirty;
  reg new_last;

  always @(*) begin
    chk_code  = 4'd0;
    new_rev   = prev_rev;
    new_omh   = prev_omh;
    new_new   = prev_new;
    new_dirty = 1'b0;
    new_last  = 1'b0;
    case (cmd_op)
      PD_CMD_ADD_OWNED: begin
        if ((commit_state != PD_BLK_FREE) && (commit_state != PD_BLK_DIRTY)) begin
          chk_code = ERR_NOT_FREE;
        end else if (fwd_valid_q) begin
          chk_code = ERR_MAPPED;
        end else if (conflict_q[cmd]) begin
          chk_code = ERR_CONFLICT;
        end
        new_dirty = (commit_state == PD_BLK_DIRTY);
        new_rev = {PD_REV_W{1'b0}};
        new_rev[PD_REV_STATE_LSB+:3] = new_dirty ? PD_BLK_SANITIZING : PD_BLK_OWNED;
        new_rev[PD_REV_OWNER_LSB+:PD_HOST_W] = cmd_host;
        new_rev[PD_REV_HVALID_LSB+:H] = host_bit;
        new_rev[PD_REV_HBLK_LSB+cmd_host*PD_BLK_W+:PD_BLK_W] = cmd_hblk;
        new_omh = 1'b0;
        new_new = {H{1'b0}};
      end
      PD_CMD_ADD_SHARER: begin
        if (!prev_usable || host_holds) begin
          chk_code = ERR_SHARE;
        end else if (fwd_valid_q) begin
          chk_code = ERR_MAPPED;
        end else if (conflict_q[cmd]) begin
          chk_code = ERR_CONFLICT;
        end
        new_rev[PD_REV_STATE_LSB+:3] = PD_BLK_SHARED;
        new_rev[PD_REV_HVALID_LSB+:H] = prev_hvalid | host_bit;
        new_rev[PD_REV_HBLK_LSB+cmd_host*PD_BLK_W+:PD_BLK_W] = cmd_hblk;
        new_omh = prev_omh | (prev_state == PD_BLK_OWNED);
        new_new = prev_new | host_bit;
      end
      PD_CMD_REMOVE_SHARER: begin
        if (!is_sharer) begin
          chk_code = ERR_SHARE;
        end else if (conflict_q[cmd]) begin
          chk_code = ERR_CONFLICT;
        end
        new_last = ((prev_hvalid & ~host_bit & ~owner_bit) == {H{1'b0}});
      end
      PD_CMD_RELEASE: begin
        if (!prev_usable) begin
          chk_code = ERR_SHARE;
        end else if (conflict_q[cmd]) begin
          chk_code = ERR_CONFLICT;
        end
        new_rev[PD_REV_STATE_LSB+:3] = PD_BLK_RELEASING;
        new_omh = 1'b0;
        new_new = {H{1'b0}};
      end
      default: begin
        if ((prev_state != PD_BLK_SHARED) || !prev_omh) begin
          chk_code = ERR_SHARE;
        end else if (conflict_q[cmd]) begin
          chk_code = ERR_CONFLICT;
        end
        new_omh = 1'b0;
      end
    endcase
  end

  always @(posedge clk) begin : results
    integer j;
    if (result_load) begin
      res_rev[cmd]   <= new_rev;
      res_omh[cmd]   <= new_omh;
      res_new[cmd]   <= new_new;
      res_dirty[cmd] <= new_dirty;
      res_last[cmd]  <= new_last;
      for (j = 0; j < N; j = j + 1) begin
        if ((cmd == j[IW-1:0]) || earlier_same[j]) begin
          drain_omh[j] <= new_omh;
        end
      end
    end
  end

  // apply: every forward entry written carries the block's owner
  wire [PD_REV_W-1:0] cur_rev = res_rev[cmd];
  wire [PD_HOST_W-1:0] cur_owner = cur_rev[PD_REV_OWNER_LSB+:PD_HOST_W];
  wire [H-1:0] cur_hvalid = cur_rev[PD_REV_HVALID_LSB+:H];

  function automatic [PD_FWD_W-1:0] fwd_entry;
    input [PD_HOST_W-1:0] owner;
    input shared;
    input omh;
    input [PD_BLK_W-1:0] pool;
    begin
      fwd_entry = {PD_FWD_W{1'b0}};
      fwd_entry[PD_FWD_OWNER_LSB+:PD_HOST_W] = owner;
      fwd_entry[PD_FWD_VALID] = 1'b1;
      fwd_entry[PD_FWD_SHARED] = shared;
      fwd_entry[PD_FWD_OMH] = omh;
      fwd_entry[PD_FWD_BLK_LSB+:PD_BLK_W] = pool;
    end
  endfunction

  // a remove sharer changes the reverse entry only after its sweep
  assign apply_rev_we = (cmd_op != PD_CMD_CLEAR_OMH) && (cmd_op != PD_CMD_REMOVE_SHARER);
  assign apply_rev_wdata = cur_rev;

  always @(*) begin : apply_writes
    integer h;
    for (h = 0; h < H; h = h + 1) begin
      apply_fwd_addr[h*PD_BLK_W+:PD_BLK_W]  = cur_rev[PD_REV_HBLK_LSB+h*PD_BLK_W+:PD_BLK_W];
      apply_fwd_wdata[h*PD_FWD_W+:PD_FWD_W] = fwd_entry(cur_owner, 1'b1, 1'b0, cmd_pool);
      case (cmd_op)
        PD_CMD_ADD_OWNED: begin
          apply_fwd_en[h] = (cmd_host == h[PD_HOST_W-1:0]) && !res_dirty[cmd];
          apply_fwd_wdata[h*PD_FWD_W+:PD_FWD_W] = fwd_entry(cur_owner, 1'b0, 1'b0, cmd_pool);
        end
        PD_CMD_REMOVE_SHARER: begin
          apply_fwd_en[h] = (cmd_host == h[PD_HOST_W-1:0]);
          apply_fwd_wdata[h*PD_FWD_W+:PD_FWD_W] = {PD_FWD_W{1'b0}};
        end
        PD_CMD_RELEASE: begin
          apply_fwd_en[h] = cur_hvalid[h];
          apply_fwd_wdata[h*PD_FWD_W+:PD_FWD_W] = {PD_FWD_W{1'b0}};
        end
        PD_CMD_ADD_SHARER: begin
          apply_fwd_en[h] = (cur_owner == h[PD_HOST_W-1:0]);
          apply_fwd_wdata[h*PD_FWD_W+:PD_FWD_W] =
              fwd_entry(cur_owner, 1'b1, res_omh[cmd], cmd_pool);
        end
        default: begin
          // sharers added in this commit get their entry after the drain
          apply_fwd_en[h] = cur_hvalid[h] & ~res_new[cmd][h];
        end
      endcase
    end
  end

  // background job of the oldest command still pending
  wire [PD_REV_W-1:0] job_rev = res_rev[job_idx];
  wire [PD_HOST_W-1:0] job_owner = job_rev[PD_REV_OWNER_LSB+:PD_HOST_W];
  wire job_last = res_last[job_idx];
  wire [H-1:0] job_host_bit = {{(H - 1) {1'b0}}, 1'b1} << job_host;

  assign job_op = q_op[job_idx];
  assign job_pool = q_pool[job_idx];
  assign job_host = q_host[job_idx];

  // the last sharer to leave takes the whole block out of the filter, because a line
  // recorded only for that sharer would otherwise stay with no holder
  assign job_host_only = (job_op == PD_CMD_REMOVE_SHARER) && !job_last;

  always @(*) begin : job_values
    job_steps = {JOB_STEPS{1'b0}};
    job_rev_mid = job_rev;
    job_rev_mid[PD_REV_STATE_LSB+:3] = PD_BLK_SANITIZING;
    job_rev_end = job_rev;
    job_fwd_host = job_host;
    job_fwd_addr = q_hblk[job_idx];
    job_fwd_wdata = fwd_entry(job_host, 1'b0, 1'b0, job_pool);
    case (job_op)
      PD_CMD_ADD_OWNED: begin
        job_steps[STEP_SANITIZE] = 1'b1;
        job_steps[STEP_REV_END] = 1'b1;
        job_steps[STEP_FWD] = 1'b1;
        job_rev_end[PD_REV_STATE_LSB+:3] = PD_BLK_OWNED;
      end
      PD_CMD_ADD_SHARER: begin
        job_steps[STEP_FWD] = 1'b1;
        job_fwd_wdata = fwd_entry(job_owner, 1'b1, drain_omh[job_idx], job_pool);
      end
      PD_CMD_REMOVE_SHARER: begin
        job_steps[STEP_SWEEP] = 1'b1;
        job_steps[STEP_REV_END] = 1'b1;
        job_steps[STEP_FWD] = job_last;
        job_rev_end[PD_REV_STATE_LSB+:3] = job_last ? PD_BLK_OWNED : PD_BLK_SHARED;
        job_rev_end[PD_REV_HVALID_LSB+:H] = job_rev[PD_REV_HVALID_LSB+:H] & ~job_host_bit;
        job_rev_end[PD_REV_HBLK_LSB+job_host*PD_BLK_W+:PD_BLK_W] = {PD_BLK_W{1'b0}};
        // the owner's entry turns private once no sharer is left
        job_fwd_host = job_owner;
        job_fwd_addr = job_rev[PD_REV_HBLK_LSB+job_owner*PD_BLK_W+:PD_BLK_W];
        job_fwd_wdata = fwd_entry(job_owner, 1'b0, 1'b0, job_pool);
      end
      PD_CMD_RELEASE: begin
        job_steps[STEP_SWEEP] = 1'b1;
        job_steps[STEP_REV_MID] = 1'b1;
        job_steps[STEP_SANITIZE] = 1'b1;
        job_steps[STEP_REV_END] = 1'b1;
        job_rev_end = {PD_REV_W{1'b0}};
        job_rev_end[PD_REV_STATE_LSB+:3] = PD_BLK_FREE;
      end
      default: begin
      end
    endcase
  end

endmodule
