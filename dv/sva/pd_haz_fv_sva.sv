module pd_haz_fv_sva (
    clk,
    rst_n,
    qos_gnt_vld,
    qos_gnt_desc,
    haz_iss_vld,
    haz_iss_desc,
    haz_iss_hidx,
    bg_wb_vld,
    bg_wb_desc,
    bg_wb_hidx,
    haz_wb_take,
    mem_r_vld,
    mem_r_hidx,
    mem_b_vld,
    mem_b_hidx
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam L = PD_LD_CLINE_LSB;

  input logic clk;
  input logic rst_n;
  input logic qos_gnt_vld;
  input logic [PD_LD_W-1:0] qos_gnt_desc;
  input logic haz_iss_vld;
  input logic [PD_LD_W-1:0] haz_iss_desc;
  input logic [PD_HAZ_W-1:0] haz_iss_hidx;
  input logic bg_wb_vld;
  input logic [PD_LD_W-1:0] bg_wb_desc;
  input logic [PD_HAZ_W-1:0] bg_wb_hidx;
  input logic haz_wb_take;
  input logic mem_r_vld;
  input logic [PD_HAZ_W-1:0] mem_r_hidx;
  input logic mem_b_vld;
  input logic [PD_HAZ_W-1:0] mem_b_hidx;

  // the lane holds at most PD_PARK_DEPTH requests, the arrival list has room to spare
  localparam int SLOTS = 2 * PD_PARK_DEPTH;

  logic wb_issue_q;
  logic [SLOTS-1:0] arr_vld_q;
  logic [PD_LD_W-1:0] arr_desc_q[SLOTS];
  int unsigned arr_seq_q[SLOTS];
  int unsigned arr_next_q;
  logic arr_full;
  int arr_free;
  logic order_found;
  int order_index;
  logic [PD_LD_W-1:0] order_expect;
  logic order_behind;
  logic wb_behind;
  logic [PD_HAZ_LINES-1:0] in_memory_q;
  logic [PD_HAZ_LINES-1:0] wb_taken_q;
  logic [PD_HAZ_LINES-1:0] wb_issued_q;
  logic [PD_CLINE_W-1:0] entry_line_q[PD_HAZ_LINES];
  logic line_held;
  logic wb_wait_q;
  logic [PD_LD_W-1:0] wb_wait_desc_q;
  logic [PD_HAZ_W-1:0] wb_wait_hidx_q;
  logic handover_q;
  logic [PD_CLINE_W-1:0] handover_line_q;

  wire req_issue = haz_iss_vld && !wb_issue_q;
  wire [PD_CLINE_W-1:0] iss_line = haz_iss_desc[L+:PD_CLINE_W];
  wire [PD_CLINE_W-1:0] wb_line = bg_wb_desc[L+:PD_CLINE_W];
  wire rd_retire_line = mem_r_vld && (entry_line_q[mem_r_hidx] == iss_line);
  wire wr_retire_line = mem_b_vld && (entry_line_q[mem_b_hidx] == iss_line);

  // requests granted and not yet issued, oldest first
  always_comb begin
    order_found  = 1'b0;
    order_index  = 0;
    order_expect = '0;
    order_behind = 1'b0;
    wb_behind    = 1'b0;
    arr_full     = 1'b1;
    arr_free     = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (arr_vld_q[i] && arr_desc_q[i][L+:PD_CLINE_W] == iss_line) begin
        if (order_found) order_behind = 1'b1;
        if (!order_found || arr_seq_q[i] < arr_seq_q[order_index]) begin
          order_found  = 1'b1;
          order_index  = i;
          order_expect = arr_desc_q[i];
        end
      end
      if (arr_vld_q[i] && arr_desc_q[i][L+:PD_CLINE_W] == haz_iss_desc[L+:PD_CLINE_W]) begin
        wb_behind = 1'b1;
      end
      if (!arr_vld_q[i] && arr_full) begin
        arr_full = 1'b0;
        arr_free = i;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_issue_q <= 1'b0;
      arr_vld_q  <= '0;
      arr_next_q <= 0;
    end else begin
      wb_issue_q <= haz_wb_take;
      if (req_issue && order_found) arr_vld_q[order_index] <= 1'b0;
      if (qos_gnt_vld && !arr_full) begin
        arr_vld_q[arr_free] <= 1'b1;
        arr_next_q <= arr_next_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (qos_gnt_vld && !arr_full) begin
      arr_desc_q[arr_free] <= qos_gnt_desc;
      arr_seq_q[arr_free]  <= arr_next_q;
    end
  end

  // lines in memory
  always_comb begin
    line_held = 1'b0;
    for (int e = 0; e < PD_HAZ_LINES; e++) begin
      if (in_memory_q[e] && entry_line_q[e] == iss_line) line_held = 1'b1;
    end
  end

  // entries in memory, the line each holds and its write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_memory_q <= '0;
      wb_taken_q  <= '0;
      wb_issued_q <= '0;
      handover_q  <= 1'b0;
    end else begin
      if (mem_r_vld) begin
        in_memory_q[mem_r_hidx] <= 1'b0;
      end
      if (mem_b_vld) begin
        in_memory_q[mem_b_hidx] <= 1'b0;
        wb_taken_q[mem_b_hidx]  <= 1'b0;
        wb_issued_q[mem_b_hidx] <= 1'b0;
      end
      if (req_issue) in_memory_q[haz_iss_hidx] <= 1'b1;
      if (haz_wb_take) wb_taken_q[bg_wb_hidx] <= 1'b1;
      if (wb_issue_q) wb_issued_q[haz_iss_hidx] <= 1'b1;
      handover_q <= mem_r_vld || mem_b_vld;
    end
  end

  always_ff @(posedge clk) begin
    if (req_issue) entry_line_q[haz_iss_hidx] <= iss_line;
    handover_line_q <= mem_b_vld ? entry_line_q[mem_b_hidx] : entry_line_q[mem_r_hidx];
    wb_wait_desc_q  <= bg_wb_desc;
    wb_wait_hidx_q  <= bg_wb_hidx;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) wb_wait_q <= 1'b0;
    else wb_wait_q <= bg_wb_vld && !haz_wb_take;
  end

  // same-line order: every request leaves as the oldest of its line
  a_fv_arrival_room :
  assert property (@(posedge clk) disable iff (!rst_n) qos_gnt_vld |-> !arr_full)
  else $error("pd_haz: more than %0d requests in the lane", SLOTS);

  a_fv_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_issue |-> order_found && haz_iss_desc == order_expect)
  else $error("pd_haz: line %0h issued out of arrival order", iss_line);

  // one request per line between issue and release
  a_fv_line_single :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_issue |-> !line_held || rd_retire_line || wr_retire_line)
  else $error("pd_haz: line %0h issued while a request to it is in memory", iss_line);

  a_fv_entry_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_issue |-> !in_memory_q[haz_iss_hidx] || (mem_r_vld && mem_r_hidx == haz_iss_hidx) ||
      (mem_b_vld && mem_b_hidx == haz_iss_hidx))
  else $error("pd_haz: entry %0d issued while in memory", haz_iss_hidx);

  // what the proof assumes of pd_bg and pd_mem
  a_fv_wb_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_wait_q |-> bg_wb_vld && bg_wb_desc == wb_wait_desc_q && bg_wb_hidx == wb_wait_hidx_q)
  else $error("pd_haz: write-back offer dropped or changed before it was taken");

  a_fv_wb_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      bg_wb_vld |-> in_memory_q[bg_wb_hidx] && !wb_taken_q[bg_wb_hidx] &&
      entry_line_q[bg_wb_hidx] == wb_line &&
      !(mem_r_vld && mem_r_hidx == bg_wb_hidx) && !(mem_b_vld && mem_b_hidx == bg_wb_hidx))
  else
    $error(
        "pd_haz: write-back offered for entry %0d, which its scrub read does not hold", bg_wb_hidx
    );

  a_fv_wb_retire :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!mem_r_vld || !wb_taken_q[mem_r_hidx]) && (!mem_b_vld || !wb_taken_q[mem_b_hidx] ||
      wb_issued_q[mem_b_hidx]))
  else $error("pd_haz: entry with a write-back retired before the write-back was issued");

  c_fv_order_behind :
  cover property (@(posedge clk) disable iff (!rst_n) req_issue && order_behind);

  c_fv_handover :
  cover property (@(posedge clk) disable iff (!rst_n)
      req_issue && ((line_held && (rd_retire_line || wr_retire_line)) ||
      (handover_q && handover_line_q == iss_line)));

  c_fv_wb_behind :
  cover property (@(posedge clk) disable iff (!rst_n) wb_issue_q && wb_behind);

endmodule

bind pd_haz pd_haz_fv_sva u_pd_haz_fv_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .qos_gnt_vld (qos_gnt_vld),
    .qos_gnt_desc(qos_gnt_desc),
    .haz_iss_vld (haz_iss_vld),
    .haz_iss_desc(haz_iss_desc),
    .haz_iss_hidx(haz_iss_hidx),
    .bg_wb_vld   (bg_wb_vld),
    .bg_wb_desc  (bg_wb_desc),
    .bg_wb_hidx  (bg_wb_hidx),
    .haz_wb_take (haz_wb_take),
    .mem_r_vld   (mem_r_vld),
    .mem_r_hidx  (mem_r_hidx),
    .mem_b_vld   (mem_b_vld),
    .mem_b_hidx  (mem_b_hidx)
);
