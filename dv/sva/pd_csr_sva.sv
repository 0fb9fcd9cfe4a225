module pd_csr_sva (
    input logic       clk,
    input logic       rst_n,
    input logic       apb_psel,
    input logic       apb_penable,
    input logic       apb_pready,
    input logic       apb_pslverr,
    input logic       csr_rc_req,
    input logic       rcfg_rc_done,
    input logic       pend_q,
    input logic [9:0] fm_status_q,
    input logic [9:0] fm_mask_q,
    input logic       irq_fm,
    input logic       wr_q,
    input logic [3:0] perr_count,
    input logic [3:0] perr_room,
    input logic [3:0] perr_taken,
    input logic       perr_pop,
    input logic       csr_bg_req,
    input logic       bg_csr_done,
    input logic       csr_tel_req,
    input logic       tel_csr_done
);

  localparam int MaxWait = 512;

  // apb: an access phase follows a setup phase
  a_setup_first :
  assert property (@(posedge clk) disable iff (!rst_n) apb_psel && apb_penable && !$past(
      apb_psel && apb_penable
  ) |-> $past(
      apb_psel && !apb_penable
  ));

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) apb_pslverr |-> apb_pready);

  // wait states end
  int wait_cnt;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wait_cnt <= 0;
    else if (apb_psel && apb_penable && !apb_pready) wait_cnt <= wait_cnt + 1;
    else wait_cnt <= 0;
  end

  a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) wait_cnt < MaxWait);

  // one request to pd_rcfg at a time, each answered once
  a_req_single :
  assert property (@(posedge clk) disable iff (!rst_n) csr_rc_req |-> !$past(csr_rc_req));

  a_done_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_rc_done |-> pend_q);

  a_done_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_rc_done |-> apb_psel && apb_penable && apb_pready);

  // a write is applied exactly in the cycle after its access phase
  a_write_next :
  assert property (@(posedge clk) disable iff (!rst_n) wr_q |-> $past(
      apb_psel && apb_penable && apb_pready && !apb_pslverr
  ));

  // forwarded accesses: one request in the first access cycle, answered within the access
  a_bg_req_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_bg_req |-> apb_psel && apb_penable && $past(
      apb_psel && !apb_penable
  ));

  a_tel_req_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_tel_req |-> apb_psel && apb_penable && $past(
      apb_psel && !apb_penable
  ));

  a_one_target :
  assert property (@(posedge clk) disable iff (!rst_n) !(csr_bg_req && csr_tel_req));

  a_bg_done_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) bg_csr_done |-> apb_psel && apb_penable);

  a_tel_done_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) tel_csr_done |-> apb_psel && apb_penable);

  // interrupt output
  a_irq_fm :
  assert property (@(posedge clk) disable iff (!rst_n) irq_fm == |(fm_status_q & ~fm_mask_q));

  // protocol error log never overfills
  a_log_count :
  assert property (@(posedge clk) disable iff (!rst_n) perr_count <= 4'd8);

  a_log_room :
  assert property (@(posedge clk) disable iff (!rst_n) perr_taken <= perr_room);

  // a pop frees the head for the events of its own cycle
  a_log_pop_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      perr_room == 4'd8 - perr_count + {3'd0, perr_pop});
  a_log_count_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 perr_count == $past(perr_count) + $past(perr_taken) - {3'd0, $past(perr_pop)});

endmodule

module pd_rcfg_sva (
    clk,
    rst_n,
    rcfg_hold,
    dec_busy,
    map_busy,
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_rev_en,
    rcfg_rev_we,
    rcfg_init_done,
    rcfg_commit_busy,
    rcfg_commit_done,
    rcfg_share_busy,
    rcfg_share_done,
    rcfg_epoch,
    share_step,
    job_rev,
    job_end,
    drain_q,
    rcfg_sw_vld,
    sf_sw_busy,
    rcfg_san_vld,
    bg_san_busy,
    rcfg_release_done,
    rcfg_unshare_done,
    rcfg_dirty_add_done,
    rcfg_rc_done,
    rcfg_rc_err,
    rcfg_rc_code,
    req_kind_q,
    req_pend_q,
    q_count,
    rcfg_dcfg,
    rcfg_epoch_cnt0,
    rcfg_epoch_cnt1
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int Q_COUNT_W = $clog2(PD_MAP_CMDS) + 1;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] rcfg_hold;
  input logic [H-1:0] dec_busy;
  input logic [H-1:0] map_busy;
  input logic [H-1:0] rcfg_fwd_en;
  input logic rcfg_fwd_we;
  input logic rcfg_rev_en;
  input logic rcfg_rev_we;
  input logic rcfg_init_done;
  input logic rcfg_commit_busy;
  input logic rcfg_commit_done;
  input logic rcfg_share_busy;
  input logic rcfg_share_done;
  input logic rcfg_epoch;
  input logic share_step;
  input logic job_rev;
  input logic job_end;
  input logic drain_q;
  input logic rcfg_sw_vld;
  input logic sf_sw_busy;
  input logic rcfg_san_vld;
  input logic bg_san_busy;
  input logic rcfg_release_done;
  input logic rcfg_unshare_done;
  input logic rcfg_dirty_add_done;
  input logic rcfg_rc_done;
  input logic rcfg_rc_err;
  input logic [3:0] rcfg_rc_code;
  input logic [1:0] req_kind_q;
  input logic req_pend_q;
  input logic [Q_COUNT_W-1:0] q_count;
  input logic [PD_HOSTS*PD_DECS*PD_DCFG_W-1:0] rcfg_dcfg;
  input logic [15:0] rcfg_epoch_cnt0;
  input logic [15:0] rcfg_epoch_cnt1;

  // table ports only on held, empty hosts
  for (genvar h = 0; h < H; h++) begin : g_host
    a_fwd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      rcfg_fwd_en[h] |-> rcfg_hold[h] && !dec_busy[h] && !map_busy[h]);
  end

  // one host alone is written only for a new sharer after the drain
  a_fwd_write_all_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|rcfg_fwd_en) && rcfg_fwd_we && !share_step |-> rcfg_hold == '1);

  a_fwd_write_sharer :
  assert property (@(posedge clk) disable iff (!rst_n)
    (|rcfg_fwd_en) && rcfg_fwd_we && share_step |-> $onehot(
      rcfg_fwd_en
  ) && rcfg_share_busy);

  // a job writes the reverse entry with no hold, because the map path reads only the
  // forward maps
  a_rev_write_all_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_rev_en && rcfg_rev_we && !job_rev |-> rcfg_hold == '1);

  a_rev_write_job :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_rev_en && rcfg_rev_we && job_rev |-> rcfg_share_busy && !rcfg_commit_busy);

  // active decoders change only under a full hold
  a_dcfg_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      rcfg_dcfg
  ) |-> $past(
      rcfg_hold
  ) == {H{1'b1}});

  // queue and status
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) q_count <= Q_COUNT_W'(PD_MAP_CMDS));

  a_init_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_init_done |=> rcfg_init_done);

  a_no_commit_in_init :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_init_done |-> !rcfg_commit_busy);

  a_commit_done :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_commit_done |-> $past(
      rcfg_commit_busy
  ) && !rcfg_commit_busy);

  a_answer_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_rc_done |-> req_pend_q);

  a_hold_free_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    rcfg_init_done && !rcfg_commit_busy && !req_pend_q && !share_step |-> rcfg_hold == '0);

  a_share_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n) share_step |-> $onehot(rcfg_hold));

  // sharing: the epoch flips only at a commit, done ends the busy period, commands refused
  a_epoch_at_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(rcfg_epoch) |-> rcfg_commit_done);

  a_share_done :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_share_done |-> $past(
      rcfg_share_busy
  ) && $past(
      job_end
  ));

  a_release_done :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_release_done |-> $past(job_end));

  a_unshare_done :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_unshare_done |-> $past(job_end));

  a_dirty_add_done :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_dirty_add_done |-> $past(job_end));

  a_done_one_kind :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rcfg_release_done, rcfg_unshare_done, rcfg_dirty_add_done}
  ));

  a_share_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rcfg_share_busy
  ) && !rcfg_share_busy |-> $past(
      job_end
  ));

  // sweeps and sanitizes start one at a time, and only after the drain
  a_sweep_single :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_sw_vld |-> !sf_sw_busy && !drain_q);

  a_sanitize_single :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_san_vld |-> !bg_san_busy && !drain_q);

  a_sweep_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_sw_vld |=> !rcfg_sw_vld);

  a_sanitize_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_san_vld |=> !rcfg_san_vld);

  a_busy_refusal :
  assert property (@(posedge clk) disable iff (!rst_n) rcfg_rc_done && $past(
      rcfg_share_busy, 2
  ) && rcfg_share_busy && (req_kind_q != 2'd2) |-> rcfg_rc_err && (rcfg_rc_code == 4'd2));

  // epoch counters never wrap
  a_epoch0_range :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_epoch_cnt0[15]);

  a_epoch1_range :
  assert property (@(posedge clk) disable iff (!rst_n) !rcfg_epoch_cnt1[15]);

endmodule

bind pd_csr pd_csr_sva u_pd_csr_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .apb_psel    (apb_psel),
    .apb_penable (apb_penable),
    .apb_pready  (apb_pready),
    .apb_pslverr (apb_pslverr),
    .csr_rc_req  (csr_rc_req),
    .rcfg_rc_done(rcfg_rc_done),
    .pend_q      (pend_q),
    .fm_status_q (fm_status_q),
    .fm_mask_q   (fm_mask_q),
    .irq_fm      (irq_fm),
    .wr_q        (wr_q),
    .perr_count  (u_perr.count_q),
    .perr_room   (u_perr.room),
    .perr_taken  (u_perr.taken),
    .perr_pop    (u_perr.pop),
    .csr_bg_req  (csr_bg_req),
    .bg_csr_done (bg_csr_done),
    .csr_tel_req (csr_tel_req),
    .tel_csr_done(tel_csr_done)
);

bind pd_rcfg pd_rcfg_sva u_pd_rcfg_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .rcfg_hold          (rcfg_hold),
    .dec_busy           (dec_busy),
    .map_busy           (map_busy),
    .rcfg_fwd_en        (rcfg_fwd_en),
    .rcfg_fwd_we        (rcfg_fwd_we),
    .rcfg_rev_en        (rcfg_rev_en),
    .rcfg_rev_we        (rcfg_rev_we),
    .rcfg_init_done     (rcfg_init_done),
    .rcfg_commit_busy   (rcfg_commit_busy),
    .rcfg_commit_done   (rcfg_commit_done),
    .rcfg_share_busy    (rcfg_share_busy),
    .rcfg_share_done    (rcfg_share_done),
    .rcfg_epoch         (rcfg_epoch),
    .share_step         ((state_q == 4'd8) || (state_q == 4'd9)),
    .job_rev            (state_q == 4'd11),
    .job_end            (job_end),
    .drain_q            (drain_q),
    .rcfg_sw_vld        (rcfg_sw_vld),
    .sf_sw_busy         (sf_sw_busy),
    .rcfg_san_vld       (rcfg_san_vld),
    .bg_san_busy        (bg_san_busy),
    .rcfg_release_done  (rcfg_release_done),
    .rcfg_unshare_done  (rcfg_unshare_done),
    .rcfg_dirty_add_done(rcfg_dirty_add_done),
    .rcfg_rc_done       (rcfg_rc_done),
    .rcfg_rc_err        (rcfg_rc_err),
    .rcfg_rc_code       (rcfg_rc_code),
    .req_kind_q         (req_kind_q),
    .req_pend_q         (req_pend_q),
    .q_count            (q_count),
    .rcfg_dcfg          (rcfg_dcfg),
    .rcfg_epoch_cnt0    (rcfg_epoch_cnt0),
    .rcfg_epoch_cnt1    (rcfg_epoch_cnt1)
);
