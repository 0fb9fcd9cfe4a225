module pd_map_own_fv_sva (
    clk,
    rst_n,
    rcfg_init_done,
    rcfg_commit_busy,
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_fwd_addr,
    rcfg_fwd_wdata,
    rcfg_rev_en,
    rcfg_rev_we,
    rcfg_rev_addr,
    rcfg_rev_wdata,
    map_req_vld,
    map_req_desc,
    job_pend,
    cmd_op,
    cmd_pool,
    cmd_host
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int N = PD_MAP_CMDS;
  localparam int LOW_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W - 1;
  localparam int DESC_BLK_LSB = PD_LD_CLINE_LSB + LOW_W;
  localparam int TOUCH = H + 1;

  input logic clk;
  input logic rst_n;
  input logic rcfg_init_done;
  input logic rcfg_commit_busy;
  input logic [H-1:0] rcfg_fwd_en;
  input logic rcfg_fwd_we;
  input logic [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  input logic [H*PD_FWD_W-1:0] rcfg_fwd_wdata;
  input logic rcfg_rev_en;
  input logic rcfg_rev_we;
  input logic [PD_BLK_W-1:0] rcfg_rev_addr;
  input logic [PD_REV_W-1:0] rcfg_rev_wdata;
  input logic [H-1:0] map_req_vld;
  input logic [H*PD_LD_W-1:0] map_req_desc;
  input logic [N-1:0] job_pend;
  input logic [2:0] cmd_op[N];
  input logic [PD_BLK_W-1:0] cmd_pool[N];
  input logic [PD_HOST_W-1:0] cmd_host[N];

  // copies of the tables, kept from their writes, and per host the number of valid forward
  // entries that name each pool block
  logic [PD_FWD_W-1:0] fwd_q[H][PD_BLOCKS];
  logic [PD_REV_W-1:0] rev_q[PD_BLOCKS];
  logic [PD_BLK_W:0] refs_q[H][PD_BLOCKS];

  // blocks whose entries changed in the last cycle
  logic [TOUCH-1:0] touch_vld_q;
  logic [PD_BLK_W-1:0] touch_blk_q[TOUCH];

  function automatic logic lists(input logic [PD_REV_W-1:0] rev, input int host);
    logic [2:0] state;
    state = rev[PD_REV_STATE_LSB+:3];
    return ((state == PD_BLK_OWNED) || (state == PD_BLK_SHARED)) && rev[PD_REV_HVALID_LSB+host];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touch_vld_q <= '0;
      for (int b = 0; b < PD_BLOCKS; b++) begin
        rev_q[b] <= '0;
        for (int h = 0; h < H; h++) begin
          fwd_q[h][b]  <= '0;
          refs_q[h][b] <= '0;
        end
      end
    end else begin
      touch_vld_q <= '0;
      for (int h = 0; h < H; h++) begin
        logic [PD_BLK_W-1:0] addr;
        logic [PD_FWD_W-1:0] old_entry;
        logic [PD_FWD_W-1:0] new_entry;
        addr = rcfg_fwd_addr[h*PD_BLK_W+:PD_BLK_W];
        old_entry = fwd_q[h][addr];
        new_entry = rcfg_fwd_wdata[h*PD_FWD_W+:PD_FWD_W];
        if (rcfg_fwd_en[h] && rcfg_fwd_we) begin
          fwd_q[h][addr] <= new_entry;
          if (!(old_entry[PD_FWD_VALID] && new_entry[PD_FWD_VALID] &&
                old_entry[PD_FWD_BLK_LSB+:PD_BLK_W] == new_entry[PD_FWD_BLK_LSB+:PD_BLK_W])) begin
            if (old_entry[PD_FWD_VALID]) begin
              refs_q[h][old_entry[PD_FWD_BLK_LSB+:PD_BLK_W]] <=
                  refs_q[h][old_entry[PD_FWD_BLK_LSB+:PD_BLK_W]] - 1'b1;
            end
            if (new_entry[PD_FWD_VALID]) begin
              refs_q[h][new_entry[PD_FWD_BLK_LSB+:PD_BLK_W]] <=
                  refs_q[h][new_entry[PD_FWD_BLK_LSB+:PD_BLK_W]] + 1'b1;
            end
          end
          touch_vld_q[h] <= new_entry[PD_FWD_VALID];
          touch_blk_q[h] <= new_entry[PD_FWD_BLK_LSB+:PD_BLK_W];
        end
      end
      if (rcfg_rev_en && rcfg_rev_we) begin
        rev_q[rcfg_rev_addr] <= rcfg_rev_wdata;
        touch_vld_q[H]       <= 1'b1;
        touch_blk_q[H]       <= rcfg_rev_addr;
      end
    end
  end

  // every valid entry naming a changed block is listed in its reverse entry at its own index,
  // and two hosts name one block only as sharers of it
  logic listed_ok;
  logic one_owner_ok;
  logic shared_block;

  always_comb begin
    listed_ok    = 1'b1;
    one_owner_ok = 1'b1;
    shared_block = 1'b0;
    for (int t = 0; t < TOUCH; t++) begin
      logic [PD_REV_W-1:0] rev;
      logic [PD_HOST_W-1:0] owner;
      int mappers;
      logic all_shared;
      rev = rev_q[touch_blk_q[t]];
      owner = rev[PD_REV_OWNER_LSB+:PD_HOST_W];
      mappers = 0;
      all_shared = 1'b1;
      for (int h = 0; h < H; h++) begin
        logic [PD_BLK_W-1:0] index;
        logic [PD_FWD_W-1:0] fwd;
        logic mapped;
        index = rev[PD_REV_HBLK_LSB+h*PD_BLK_W+:PD_BLK_W];
        fwd = fwd_q[h][index];
        mapped = touch_vld_q[t] && (refs_q[h][touch_blk_q[t]] != '0);
        if (mapped) begin
          mappers++;
          all_shared = all_shared && fwd[PD_FWD_SHARED];
          if (refs_q[h][touch_blk_q[t]] != 1 || !lists(
                  rev, h
              ) || !fwd[PD_FWD_VALID] || fwd[PD_FWD_BLK_LSB+:PD_BLK_W] != touch_blk_q[t] ||
                  fwd[PD_FWD_OWNER_LSB+:PD_HOST_W] != owner) begin
            listed_ok = 1'b0;
          end
          if (h != int'(owner) && (rev[PD_REV_STATE_LSB+:3] != PD_BLK_SHARED ||
                                   !fwd[PD_FWD_SHARED])) begin
            listed_ok = 1'b0;
          end
        end
      end
      if (mappers > 1 && !all_shared) one_owner_ok = 1'b0;
      if (mappers > 1) shared_block = 1'b1;
    end
  end

  // from the commit of a release or remove sharer, no entry of a dropped host names the block
  logic dropped_ok;
  logic [N-1:0] release_pend;
  logic [N-1:0] remove_pend;

  always_comb begin
    dropped_ok = 1'b1;
    for (int k = 0; k < N; k++) begin
      release_pend[k] = job_pend[k] && (cmd_op[k] == PD_CMD_RELEASE);
      remove_pend[k]  = job_pend[k] && (cmd_op[k] == PD_CMD_REMOVE_SHARER);
      if (job_pend[k] && (cmd_op[k] == PD_CMD_RELEASE || cmd_op[k] == PD_CMD_REMOVE_SHARER)) begin
        for (int h = 0; h < H; h++) begin
          if ((cmd_op[k] == PD_CMD_RELEASE || int'(cmd_host[k]) == h) &&
              refs_q[h][cmd_pool[k]] != '0) begin
            dropped_ok = 1'b0;
          end
        end
      end
    end
  end

  a_fv_fwd_listed :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_init_done |-> listed_ok)
  else $error("pd_rcfg: a forward entry names a block whose reverse entry does not list it");

  a_fv_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_init_done |-> one_owner_ok)
  else $error("pd_rcfg: two hosts map one block and one of them not as a sharer");

  a_fv_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcfg_init_done && !rcfg_commit_busy |-> dropped_ok)
  else $error("pd_rcfg: a released or removed host still maps its block");

  for (genvar h = 0; h < H; h++) begin : g_host
    wire [PD_BLK_W-1:0] req_blk = map_req_desc[h*PD_LD_W+DESC_BLK_LSB+:PD_BLK_W];

    a_fv_req_listed :
    assert property (@(posedge clk) disable iff (!rst_n) rcfg_init_done && map_req_vld[h] |-> lists(
        rev_q[req_blk], h
    ))
    else $error("pd_map: host %0d passed to block %0d, which does not list it", h, req_blk);

    c_fv_req_shared :
    cover property (@(posedge clk) disable iff (!rst_n)
        rcfg_init_done && map_req_vld[h] && map_req_desc[h*PD_LD_W+PD_LD_SHARED] &&
        rev_q[req_blk][PD_REV_OWNER_LSB+:PD_HOST_W] != PD_HOST_W'(h));
  end

  // the antecedents are reached, and +fv_counts prints how often
  int hits[4] = '{default: 0};

  wire [3:0] seen = {
    rcfg_init_done && !rcfg_commit_busy && (remove_pend != '0),
    rcfg_init_done && !rcfg_commit_busy && (release_pend != '0),
    rcfg_init_done && shared_block,
    rcfg_init_done && touch_vld_q[H] && rev_q[touch_blk_q[H]][PD_REV_STATE_LSB+:3] == PD_BLK_SHARED
  };

  c_fv_shared_write :
  cover property (@(posedge clk) disable iff (!rst_n) seen[0]);

  c_fv_two_mappers :
  cover property (@(posedge clk) disable iff (!rst_n) seen[1]);

  c_fv_release_pending :
  cover property (@(posedge clk) disable iff (!rst_n) seen[2]);

  c_fv_remove_pending :
  cover property (@(posedge clk) disable iff (!rst_n) seen[3]);

  // counts over the whole run, resets included
  always_ff @(posedge clk) begin
    for (int i = 0; i < 4; i++) if (rst_n) hits[i] <= hits[i] + int'(seen[i]);
  end

  final begin
    if ($test$plusargs("fv_counts")) begin
      $display("pd_map_own_fv_sva: shared entry written %0d, two hosts on a block %0d, ", hits[0],
               hits[1], "release pending %0d, remove sharer pending %0d", hits[2], hits[3]);
    end
  end

endmodule

// entries that snoop pipe 1 reads from the reverse table copy equal those of the first copy
module pd_map_rev_copy_fv_sva (
    clk,
    rst_n,
    rcfg_rev_en,
    rcfg_rev_we,
    rcfg_rev_addr,
    sf_rev_addr,
    map_rev_gnt,
    rev_entry,
    copy_entry
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int P = PD_SF_XLT_PIPES;

  input logic clk;
  input logic rst_n;
  input logic rcfg_rev_en;
  input logic rcfg_rev_we;
  input logic [PD_BLK_W-1:0] rcfg_rev_addr;
  input logic [P*PD_BLK_W-1:0] sf_rev_addr;
  input logic [P-1:0] map_rev_gnt;
  input logic [PD_REV_W-1:0] rev_entry;
  input logic [PD_REV_W-1:0] copy_entry;

  // entries written since reset; the initialization after reset writes every entry
  logic [PD_BLOCKS-1:0] written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written_q <= '0;
    else if (rcfg_rev_en && rcfg_rev_we) written_q[rcfg_rev_addr] <= 1'b1;
  end

  wire [PD_BLK_W-1:0] copy_addr = sf_rev_addr[PD_BLK_W+:PD_BLK_W];

  a_fv_rev_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      map_rev_gnt[1] && written_q[copy_addr] |-> copy_entry == rev_entry)
  else $error("pd_map: copy entry %0d is %h, first copy %h", copy_addr, copy_entry, rev_entry);

endmodule

// The entries come from the RAM wrappers by the address of the pipe 1 read, because a test
// backdoor may change the tables without a write through the ports.
bind pd_map pd_map_rev_copy_fv_sva u_pd_map_rev_copy_fv_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rcfg_rev_en  (rcfg_rev_en),
    .rcfg_rev_we  (rcfg_rev_we),
    .rcfg_rev_addr(rcfg_rev_addr),
    .sf_rev_addr  (sf_rev_addr),
    .map_rev_gnt  (map_rev_gnt),
    .rev_entry    (u_rev_ram.g_flop.mem_q[sf_rev_addr[PD_BLK_W+:PD_BLK_W]]),
    .copy_entry   (u_rev_copy.g_flop.mem_q[sf_rev_addr[PD_BLK_W+:PD_BLK_W]])
);

bind pd_rcfg pd_map_own_fv_sva u_pd_map_own_fv_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .rcfg_init_done  (rcfg_init_done),
    .rcfg_commit_busy(rcfg_commit_busy),
    .rcfg_fwd_en     (rcfg_fwd_en),
    .rcfg_fwd_we     (rcfg_fwd_we),
    .rcfg_fwd_addr   (rcfg_fwd_addr),
    .rcfg_fwd_wdata  (rcfg_fwd_wdata),
    .rcfg_rev_en     (rcfg_rev_en),
    .rcfg_rev_we     (rcfg_rev_we),
    .rcfg_rev_addr   (rcfg_rev_addr),
    .rcfg_rev_wdata  (rcfg_rev_wdata),
    .map_req_vld     (map_req_vld),
    .map_req_desc    (map_req_desc),
    .job_pend        (job_pend_q),
    .cmd_op          (u_cmd.q_op),
    .cmd_pool        (u_cmd.q_pool),
    .cmd_host        (u_cmd.q_host)
);
