module pd_map_own_fv (
    clk,
    rst_n,
    launch,
    dec_idx,
    dec_op,
    dec_slot,
    dec_perr,
    dec_err,
    dec_dpa_line,
    csr_rc_req,
    csr_rc_kind,
    csr_rc_wdata,
    csr_tbl_index,
    csr_tbl_host,
    csr_tbl_sel,
    csr_chan_gran,
    sf_rev_req,
    sf_rev_addr,
    bg_rev_req,
    bg_rev_addr,
    sf_sw_busy,
    sf_sw_done,
    bg_san_busy,
    bg_san_done
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam H = PD_HOSTS;
  localparam P = PD_SF_XLT_PIPES;
  localparam NDEC = PD_HOSTS * PD_DECS;
  localparam DEC_STAGES = 5;
  localparam LOW_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W - 1;
  localparam DESC_BLK_LSB = PD_LD_CLINE_LSB + LOW_W;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] launch;
  input logic [H*PD_TRK_W-1:0] dec_idx;
  input logic [H*PD_OP_W-1:0] dec_op;
  input logic [H*PD_SLOT_W-1:0] dec_slot;
  input logic [H-1:0] dec_perr;
  input logic [H-1:0] dec_err;
  input logic [H*PD_PLINE_W-1:0] dec_dpa_line;
  input logic csr_rc_req;
  input logic [1:0] csr_rc_kind;
  input logic [31:0] csr_rc_wdata;
  input logic [PD_BLK_W-1:0] csr_tbl_index;
  input logic [PD_HOST_W-1:0] csr_tbl_host;
  input logic csr_tbl_sel;
  input logic [2:0] csr_chan_gran;
  input logic [P-1:0] sf_rev_req;
  input logic [P*PD_BLK_W-1:0] sf_rev_addr;
  input logic bg_rev_req;
  input logic [PD_BLK_W-1:0] bg_rev_addr;
  input logic sf_sw_busy;
  input logic sf_sw_done;
  input logic bg_san_busy;
  input logic bg_san_done;

  // decoders: a request launched while the host is not held leaves five cycles later
  logic [H-1:0] dec_stage_q[DEC_STAGES];
  logic [H-1:0] dec_vld;
  logic [H-1:0] dec_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < DEC_STAGES; s++) dec_stage_q[s] <= '0;
    end else begin
      dec_stage_q[0] <= launch;
      for (int s = 1; s < DEC_STAGES; s++) dec_stage_q[s] <= dec_stage_q[s-1];
    end
  end

  always @* begin
    dec_vld  = dec_stage_q[DEC_STAGES-1];
    dec_busy = '0;
    for (int s = 1; s < DEC_STAGES; s++) dec_busy = dec_busy | dec_stage_q[s];
    dec_busy = dec_busy | dec_vld;
  end

  logic [H-1:0] map_req_vld;
  logic [H-1:0] map_req_chan;
  logic [H*PD_LD_W-1:0] map_req_desc;
  logic [H-1:0] map_busy;
  logic [H-1:0] rcfg_fwd_en;
  logic rcfg_fwd_we;
  logic [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  logic [H*PD_FWD_W-1:0] rcfg_fwd_wdata;
  logic [H*PD_FWD_W-1:0] map_fwd_rdata;
  logic rcfg_rev_en;
  logic rcfg_rev_we;
  logic [PD_BLK_W-1:0] rcfg_rev_addr;
  logic [PD_REV_W-1:0] rcfg_rev_wdata;
  logic [PD_REV_W-1:0] map_rev_rdata;
  logic [2:0] rcfg_chan_gran;
  logic rcfg_epoch;
  logic [H-1:0] rcfg_hold;
  logic rcfg_init_done;
  logic rcfg_commit_busy;
  logic rcfg_rc_done;
  logic rcfg_release_done;

  pd_map u_map (
      .clk               (clk),
      .rst_n             (rst_n),
      .dec_vld           (dec_vld),
      .dec_idx           (dec_idx),
      .dec_op            (dec_op),
      .dec_slot          (dec_slot),
      .dec_perr          (dec_perr),
      .dec_err           (dec_err),
      .dec_dpa_line      (dec_dpa_line),
      .rcfg_chan_gran    (rcfg_chan_gran),
      .rcfg_epoch        (rcfg_epoch),
      .map_req_vld       (map_req_vld),
      .map_req_chan      (map_req_chan),
      .map_req_desc      (map_req_desc),
      .map_err_vld       (),
      .map_err_idx       (),
      .map_err_status    (),
      .map_slot_free_vld (),
      .map_slot_free     (),
      .map_busy          (map_busy),
      .rcfg_fwd_en       (rcfg_fwd_en),
      .rcfg_fwd_we       (rcfg_fwd_we),
      .rcfg_fwd_addr     (rcfg_fwd_addr),
      .rcfg_fwd_wdata    (rcfg_fwd_wdata),
      .map_fwd_rdata     (map_fwd_rdata),
      .rcfg_rev_en       (rcfg_rev_en),
      .rcfg_rev_we       (rcfg_rev_we),
      .rcfg_rev_addr     (rcfg_rev_addr),
      .rcfg_rev_wdata    (rcfg_rev_wdata),
      .map_rev_rdata     (map_rev_rdata),
      .map_rev_copy_rdata(),
      .sf_rev_req        (sf_rev_req),
      .sf_rev_addr       (sf_rev_addr),
      .map_rev_gnt       (),
      .bg_rev_req        (bg_rev_req),
      .bg_rev_addr       (bg_rev_addr),
      .map_rev_bg_gnt    ()
  );

  pd_rcfg u_rcfg (
      .clk              (clk),
      .rst_n            (rst_n),
      .csr_rc_req       (csr_rc_req),
      .csr_rc_kind      (csr_rc_kind),
      .csr_rc_wdata     (csr_rc_wdata),
      .csr_tbl_index    (csr_tbl_index),
      .csr_tbl_host     (csr_tbl_host),
      .csr_tbl_sel      (csr_tbl_sel),
      .rcfg_rc_done     (rcfg_rc_done),
      .rcfg_rc_err      (),
      .rcfg_rc_code     (),
      .rcfg_rc_index    (),
      .rcfg_rc_rdata    (),
      .rcfg_tbl_data1   (),
      .csr_dec_en       ('0),
      .csr_dec_ways     ('0),
      .csr_dec_gran     ('0),
      .csr_dec_pos      ('0),
      .csr_dec_base     ('0),
      .csr_dec_size     ('0),
      .csr_dec_dbase    ('0),
      .csr_chan_gran    (csr_chan_gran),
      .rcfg_init_done   (rcfg_init_done),
      .rcfg_commit_busy (rcfg_commit_busy),
      .rcfg_share_busy  (),
      .rcfg_share_done  (),
      .rcfg_release_done(rcfg_release_done),
      .rcfg_unshare_done(),
      .rcfg_queued      (),
      .rcfg_chan_lock   (),
      .rcfg_commit_done (),
      .rcfg_epoch_cnt0  (),
      .rcfg_epoch_cnt1  (),
      .rcfg_hold        (rcfg_hold),
      .rcfg_dcfg        (),
      .rcfg_chan_gran   (rcfg_chan_gran),
      .rcfg_epoch       (rcfg_epoch),
      .dec_busy         (dec_busy),
      .map_busy         (map_busy),
      .map_req_vld      (map_req_vld),
      .map_req_desc     (map_req_desc),
      .mem_r_vld        ('0),
      .mem_r_epoch      ('0),
      .mem_b_vld        ('0),
      .mem_b_epoch      ('0),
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
      .rcfg_sw_vld      (),
      .rcfg_sw_block    (),
      .rcfg_sw_host_only(),
      .rcfg_sw_host     (),
      .sf_sw_busy       (sf_sw_busy),
      .sf_sw_done       (sf_sw_done),
      .rcfg_san_vld     (),
      .rcfg_san_block   (),
      .bg_san_busy      (bg_san_busy),
      .bg_san_done      (bg_san_done)
  );

  // environment: reset first, one register request at a time, no launch into a held host
  logic first_q = 1'b1;
  logic rc_pend_q;

  always @(posedge clk) first_q <= 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rc_pend_q <= 1'b0;
    else if (csr_rc_req) rc_pend_q <= 1'b1;
    else if (rcfg_rc_done) rc_pend_q <= 1'b0;
  end

  always @* begin
    if (first_q) assume (!rst_n);
    if (csr_rc_req) assume (!rc_pend_q);
    for (int h = 0; h < H; h++) if (launch[h]) assume (!rcfg_hold[h]);
  end

  // tables as held in the RAM wrappers
  logic [PD_FWD_W-1:0] fwd_tbl[H][PD_BLOCKS];
  logic [PD_REV_W-1:0] rev_tbl[PD_BLOCKS];
  logic [PD_REV_W-1:0] rev_copy_tbl[PD_BLOCKS];

  for (genvar h = 0; h < H; h++) begin : g_fwd_view
    for (genvar b = 0; b < PD_BLOCKS; b++) begin : g_entry
      assign fwd_tbl[h][b] = u_map.g_host[h].u_host.u_fwd_ram.g_flop.mem_q[b];
    end
  end

  for (genvar b = 0; b < PD_BLOCKS; b++) begin : g_rev_view
    assign rev_tbl[b] = u_map.u_rev_ram.g_flop.mem_q[b];
    assign rev_copy_tbl[b] = u_map.u_rev_copy.g_flop.mem_q[b];
  end

  // the copy read by the second snoop pipe equals the first copy once both are initialized
  always @* begin
    if (rst_n && rcfg_init_done) begin
      for (int b = 0; b < PD_BLOCKS; b++) assert (rev_copy_tbl[b] == rev_tbl[b]);
    end
  end

  function automatic logic lists(input logic [PD_REV_W-1:0] rev, input int host);
    logic [2:0] state;
    state = rev[PD_REV_STATE_LSB+:3];
    return (state == PD_BLK_OWNED || state == PD_BLK_SHARED) && rev[PD_REV_HVALID_LSB+host];
  endfunction

  // a valid forward entry is listed in the reverse entry of its block, with its own index
  always @* begin
    if (rst_n && rcfg_init_done) begin
      for (int h = 0; h < H; h++) begin
        for (int b = 0; b < PD_BLOCKS; b++) begin
          logic [ PD_FWD_W-1:0] fwd;
          logic [ PD_REV_W-1:0] rev;
          logic [PD_HOST_W-1:0] owner;
          fwd   = fwd_tbl[h][b];
          rev   = rev_tbl[fwd[PD_FWD_BLK_LSB+:PD_BLK_W]];
          owner = rev[PD_REV_OWNER_LSB+:PD_HOST_W];
          if (fwd[PD_FWD_VALID]) begin
            assert (lists(rev, h));
            assert (rev[PD_REV_HBLK_LSB+h*PD_BLK_W+:PD_BLK_W] == b[PD_BLK_W-1:0]);
            assert (fwd[PD_FWD_OWNER_LSB+:PD_HOST_W] == owner);
            if (h[PD_HOST_W-1:0] != owner) begin
              assert (rev[PD_REV_STATE_LSB+:3] == PD_BLK_SHARED && fwd[PD_FWD_SHARED]);
            end
          end
        end
      end
    end
  end

  // one owner: two hosts map one block only as sharers of it
  always @* begin
    if (rst_n && rcfg_init_done) begin
      for (int h = 0; h < H; h++) begin
        for (int k = h + 1; k < H; k++) begin
          for (int i = 0; i < PD_BLOCKS; i++) begin
            for (int j = 0; j < PD_BLOCKS; j++) begin
              logic same;
              same = (fwd_tbl[h][i][PD_FWD_BLK_LSB+:PD_BLK_W] ==
                      fwd_tbl[k][j][PD_FWD_BLK_LSB+:PD_BLK_W]);
              if (fwd_tbl[h][i][PD_FWD_VALID] && fwd_tbl[k][j][PD_FWD_VALID] && same) begin
                assert (fwd_tbl[h][i][PD_FWD_SHARED] && fwd_tbl[k][j][PD_FWD_SHARED]);
                assert (fwd_tbl[h][i][PD_FWD_OWNER_LSB+:PD_HOST_W] ==
                        fwd_tbl[k][j][PD_FWD_OWNER_LSB+:PD_HOST_W]);
              end
            end
          end
        end
      end
    end
  end

  // a request passes the map check only to a block that lists its host
  always @* begin
    if (rst_n && rcfg_init_done) begin
      for (int h = 0; h < H; h++) begin
        if (map_req_vld[h]) begin
          assert (lists(rev_tbl[map_req_desc[h*PD_LD_W+DESC_BLK_LSB+:PD_BLK_W]], h));
        end
      end
    end
  end

  // from the commit of a release or remove sharer, the block has no forward entry of the
  // hosts it drops
  always @* begin
    if (rst_n && rcfg_init_done && !rcfg_commit_busy) begin
      for (int k = 0; k < PD_MAP_CMDS; k++) begin
        logic [2:0] op;
        logic [PD_BLK_W-1:0] pool;
        logic [PD_HOST_W-1:0] host;
        op   = u_rcfg.u_cmd.q_op[k];
        pool = u_rcfg.u_cmd.q_pool[k];
        host = u_rcfg.u_cmd.q_host[k];
        if (u_rcfg.job_pend_q[k] && (op == PD_CMD_RELEASE || op == PD_CMD_REMOVE_SHARER)) begin
          for (int h = 0; h < H; h++) begin
            for (int b = 0; b < PD_BLOCKS; b++) begin
              if (op == PD_CMD_RELEASE || host == h[PD_HOST_W-1:0]) begin
                assert (!(fwd_tbl[h][b][PD_FWD_VALID] &&
                          fwd_tbl[h][b][PD_FWD_BLK_LSB+:PD_BLK_W] == pool));
              end
            end
          end
        end
      end
    end
  end

  // requests that passed, per host block, and later refusals of those blocks
  localparam LAST_BLOCK = PD_BLOCKS - 1;

  logic [PD_BLOCKS-1:0] passed_q[H];
  logic released_q;
  logic [H-1:0] refused;

  for (genvar h = 0; h < H; h++) begin : g_refused
    wire [PD_BLK_W-1:0] hblk = u_map.g_host[h].u_host.hblk_s2;
    wire access_err = u_map.g_host[h].u_host.map_err_vld && !u_map.g_host[h].u_host.perr_s2 &&
        !u_map.g_host[h].u_host.err_s2;
    assign refused[h] = access_err && passed_q[h][hblk];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < H; h++) passed_q[h] <= '0;
      released_q <= 1'b0;
    end else begin
      for (int h = 0; h < H; h++) begin
        if (map_req_vld[h]) begin
          passed_q[h][map_req_desc[h*PD_LD_W+PD_LD_HBLK_LSB+:PD_BLK_W]] <= 1'b1;
        end
      end
      if (rcfg_release_done) released_q <= 1'b1;
    end
  end

  // reachability: the first forward entries and the first request through the check
  always @* begin
    if (rst_n && rcfg_init_done) begin
      cover (fwd_tbl[0][0][PD_FWD_VALID]);
      cover (fwd_tbl[1][LAST_BLOCK][PD_FWD_VALID]);
      cover (map_req_vld[0]);
    end
  end

`ifdef PD_FV_DEEP
  // reachability: the second host through the check, a release pending, a refusal after it
  logic release_pending;

  always @* begin
    release_pending = 1'b0;
    for (int k = 0; k < PD_MAP_CMDS; k++) begin
      if (u_rcfg.job_pend_q[k] && u_rcfg.u_cmd.q_op[k] == PD_CMD_RELEASE) release_pending = 1'b1;
    end
  end

  always @* begin
    if (rst_n && rcfg_init_done) begin
      cover (map_req_vld[1] && passed_q[0] != '0);
      cover (!rcfg_commit_busy && release_pending);
      cover (refused[0] && released_q);
    end
  end
`endif

endmodule
