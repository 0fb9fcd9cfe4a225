module pd_haz_fv (
    clk,
    rst_n,
    qos_gnt_vld,
    qos_gnt_desc,
    sf_stop,
    bg_wb_vld,
    bg_wb_desc,
    bg_wb_hidx,
    mem_r_vld,
    mem_r_hidx,
    mem_b_vld,
    mem_b_hidx
);

  `include "pd_params.vh"
  `include "pd_defs.vh"
  `include "pd_haz.vh"

  localparam SEQ_W = PD_LD_SEQ_W;
  localparam CNT_W = 4;
  localparam [CNT_W-1:0] LANE_MAX = PD_PARK_DEPTH;

  input logic clk;
  input logic rst_n;
  input logic qos_gnt_vld;
  input logic [PD_LD_W-1:0] qos_gnt_desc;
  input logic sf_stop;
  input logic bg_wb_vld;
  input logic [PD_LD_W-1:0] bg_wb_desc;
  input logic [PD_HAZ_W-1:0] bg_wb_hidx;
  input logic mem_r_vld;
  input logic [PD_HAZ_W-1:0] mem_r_hidx;
  input logic mem_b_vld;
  input logic [PD_HAZ_W-1:0] mem_b_hidx;

  logic                  haz_stop;
  logic                  haz_nxt_vld;
  logic                  haz_nxt_shared;
  logic [PD_CLINE_W-1:0] haz_nxt_line;
  logic                  haz_iss_vld;
  logic [   PD_LD_W-1:0] haz_iss_desc;
  logic [  PD_HAZ_W-1:0] haz_iss_hidx;
  logic                  haz_wb_take;

  pd_haz dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .qos_gnt_vld   (qos_gnt_vld),
      .qos_gnt_desc  (qos_gnt_desc),
      .haz_stop      (haz_stop),
      .haz_nxt_vld   (haz_nxt_vld),
      .haz_nxt_shared(haz_nxt_shared),
      .haz_nxt_line  (haz_nxt_line),
      .haz_iss_vld   (haz_iss_vld),
      .haz_iss_desc  (haz_iss_desc),
      .haz_iss_hidx  (haz_iss_hidx),
      .sf_stop       (sf_stop),
      .bg_wb_vld     (bg_wb_vld),
      .bg_wb_desc    (bg_wb_desc),
      .bg_wb_hidx    (bg_wb_hidx),
      .haz_wb_take   (haz_wb_take),
      .mem_r_vld     (mem_r_vld),
      .mem_r_hidx    (mem_r_hidx),
      .mem_b_vld     (mem_b_vld),
      .mem_b_hidx    (mem_b_hidx)
  );

  // watched line, any value, fixed for the run
  logic [PD_CLINE_W-1:0] watch_line;
  always @(posedge clk) watch_line <= watch_line;

  wire  [PD_CLINE_W-1:0] gnt_line = qos_gnt_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire  [PD_CLINE_W-1:0] iss_line = haz_iss_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire  [PD_CLINE_W-1:0] wb_line = bg_wb_desc[PD_LD_CLINE_LSB+:PD_CLINE_W];
  wire  [     SEQ_W-1:0] gnt_seq = qos_gnt_desc[PD_LD_SEQ_LSB+:SEQ_W];
  wire  [     SEQ_W-1:0] iss_seq = haz_iss_desc[PD_LD_SEQ_LSB+:SEQ_W];

  // issue kinds
  // a write-back issues in the cycle after it is taken, every other issue is
  // a granted request
  logic                  wb_issue_q;
  logic [   PD_LD_W-1:0] wb_issue_desc_q;
  logic [  PD_HAZ_W-1:0] wb_issue_hidx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_issue_q <= 1'b0;
    else wb_issue_q <= haz_wb_take;
  end

  always @(posedge clk) begin
    wb_issue_desc_q <= bg_wb_desc;
    wb_issue_hidx_q <= bg_wb_hidx;
  end

  wire req_issue = haz_iss_vld && !wb_issue_q;
  wire watch_grant = qos_gnt_vld && (gnt_line == watch_line);
  wire watch_issue = req_issue && (iss_line == watch_line);

  // entries in memory and their write-backs
  logic [PD_HAZ_LINES-1:0] in_memory_q;
  logic [PD_HAZ_LINES-1:0] wb_taken_q;
  logic [PD_HAZ_LINES-1:0] wb_issued_q;
  logic watch_held_q;
  logic [PD_HAZ_W-1:0] watch_hidx_q;

  wire rd_retire_watch = mem_r_vld && watch_held_q && (mem_r_hidx == watch_hidx_q);
  wire wr_retire_watch = mem_b_vld && watch_held_q && (mem_b_hidx == watch_hidx_q);
  wire watch_retire = rd_retire_watch || wr_retire_watch;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_memory_q  <= '0;
      wb_taken_q   <= '0;
      wb_issued_q  <= '0;
      watch_held_q <= 1'b0;
    end else begin
      if (mem_r_vld) in_memory_q[mem_r_hidx] <= 1'b0;
      if (mem_b_vld) begin
        in_memory_q[mem_b_hidx] <= 1'b0;
        wb_taken_q[mem_b_hidx]  <= 1'b0;
        wb_issued_q[mem_b_hidx] <= 1'b0;
      end
      if (req_issue) in_memory_q[haz_iss_hidx] <= 1'b1;
      if (haz_wb_take) wb_taken_q[bg_wb_hidx] <= 1'b1;
      if (wb_issue_q) wb_issued_q[wb_issue_hidx_q] <= 1'b1;
      if (watch_issue) watch_held_q <= 1'b1;
      else if (watch_retire) watch_held_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (watch_issue) watch_hidx_q <= haz_iss_hidx;
  end

  // lane occupancy and the watched line's arrivals
  logic [CNT_W-1:0] lane_count_q;
  logic [CNT_W-1:0] watch_count_q;
  logic [SEQ_W-1:0] arrived_q;
  logic [SEQ_W-1:0] issued_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_count_q  <= '0;
      watch_count_q <= '0;
      arrived_q     <= '0;
      issued_q      <= '0;
    end else begin
      lane_count_q  <= lane_count_q + CNT_W'(qos_gnt_vld) - CNT_W'(req_issue);
      watch_count_q <= watch_count_q + CNT_W'(watch_grant) - CNT_W'(watch_issue);
      arrived_q     <= arrived_q + SEQ_W'(watch_grant);
      issued_q      <= issued_q + SEQ_W'(watch_issue);
    end
  end

  // write-back offer, held until taken
  logic                wb_wait_q;
  logic [ PD_LD_W-1:0] wb_wait_desc_q;
  logic [PD_HAZ_W-1:0] wb_wait_hidx_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_wait_q <= 1'b0;
    else wb_wait_q <= bg_wb_vld && !haz_wb_take;
  end

  always @(posedge clk) begin
    wb_wait_desc_q <= bg_wb_desc;
    wb_wait_hidx_q <= bg_wb_hidx;
  end

  // environment
  // Grants stay within the park quota of the lane. A write-back is offered
  // for an entry in memory, once, with the line of the request holding it,
  // and that entry then retires only by the write-back's B. Retires name
  // entries in memory.
  logic first_q = 1'b1;
  always @(posedge clk) first_q <= 1'b0;

  always @* begin
    if (first_q) assume (!rst_n);
    if (rst_n) begin
      if (qos_gnt_vld) assume (lane_count_q - CNT_W'(req_issue) < LANE_MAX);
      if (watch_grant) assume (gnt_seq == arrived_q);
      if (wb_wait_q) begin
        assume (bg_wb_vld);
        assume (bg_wb_desc == wb_wait_desc_q);
        assume (bg_wb_hidx == wb_wait_hidx_q);
      end
      if (bg_wb_vld) begin
        assume (in_memory_q[bg_wb_hidx] && !wb_taken_q[bg_wb_hidx]);
        assume ((wb_line == watch_line) == (watch_held_q && (bg_wb_hidx == watch_hidx_q)));
        assume (!(mem_r_vld && (mem_r_hidx == bg_wb_hidx)));
        assume (!(mem_b_vld && (mem_b_hidx == bg_wb_hidx)));
      end
      if (mem_r_vld) assume (in_memory_q[mem_r_hidx] && !wb_taken_q[mem_r_hidx]);
      if (mem_b_vld)
        assume (in_memory_q[mem_b_hidx] && (!wb_taken_q[mem_b_hidx] || wb_issued_q[mem_b_hidx]));
      if (mem_r_vld && mem_b_vld) assume (mem_r_hidx != mem_b_hidx);
    end
  end

  // same-line order
  always @* begin
    if (rst_n) begin
      if (req_issue) assert (lane_count_q != 0);
      if (watch_issue) begin
        assert (watch_count_q != 0);
        assert (iss_seq == issued_q);
        assert (!watch_held_q || watch_retire);
      end
      if (req_issue) begin
        assert (!in_memory_q[haz_iss_hidx] || (mem_r_vld && (mem_r_hidx == haz_iss_hidx)) ||
                (mem_b_vld && (mem_b_hidx == haz_iss_hidx)));
      end
      if (wb_issue_q) begin
        assert (haz_iss_vld);
        assert (haz_iss_hidx == wb_issue_hidx_q);
        assert (haz_iss_desc == wb_issue_desc_q);
      end
    end
  end

  // reachability: two requests to the line in the lane, a re-injection, a request queued
  // on its set, a write-back ahead of a waiting request to its line
  wire [PD_CLINE_W-1:0] wb_issue_line = wb_issue_desc_q[PD_LD_CLINE_LSB+:PD_CLINE_W];

  always @* begin
    if (rst_n) begin
      cover (watch_count_q == 2);
      cover (dut.reinj_vld);
      cover (dut.enqueue_s2);
      cover (wb_issue_q && wb_issue_line == watch_line && watch_count_q != 0);
    end
  end

`ifdef PD_FV_DEEP
  // reachability: a queued request checked again after a way frees, and taking that way
  always @* begin
    if (rst_n) begin
      cover (dut.req_vld_s2 && dut.recheck_s2);
      cover (dut.unlink_s2 && !dut.hit_s2);
    end
  end
`endif

endmodule
