module tb_pd_mem;

  `include "pd_params.vh"

  localparam int WATCHDOG = 200000;
  localparam int STOP_SLACK = 4;
  localparam logic [2:0] LOP_RD = 3'd0;
  localparam logic [2:0] LOP_WR = 3'd1;
  localparam logic [2:0] LOP_PWR = 3'd2;
  localparam logic [2:0] LOP_SCRUB_RD = 3'd4;
  localparam logic [2:0] LOP_SAN_WR = 3'd5;
  localparam logic [2:0] LOP_SCRUB_WB = 3'd6;
  localparam logic [2:0] SRC_BG = 3'd4;
  localparam int WB_SLOTS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic         lane_vld;
  logic         sf_iss_vld;
  logic [ 69:0] sf_iss_desc;
  logic [  9:0] sf_iss_hidx;
  logic         mem_stop;
  logic         axi_awvalid;
  logic         axi_awready;
  logic [  7:0] axi_awid;
  logic [ 39:0] axi_awaddr;
  logic [  7:0] axi_awlen;
  logic [  2:0] axi_awsize;
  logic [  1:0] axi_awburst;
  logic [  3:0] axi_awcache;
  logic [  2:0] axi_awprot;
  logic         axi_wvalid;
  logic         axi_wready;
  logic [511:0] axi_wdata;
  logic [ 63:0] axi_wstrb;
  logic         axi_wlast;
  logic         axi_bvalid;
  logic         axi_bready;
  logic [  7:0] axi_bid;
  logic [  1:0] axi_bresp;
  logic         axi_arvalid;
  logic         axi_arready;
  logic [  7:0] axi_arid;
  logic [ 39:0] axi_araddr;
  logic [  7:0] axi_arlen;
  logic [  2:0] axi_arsize;
  logic [  1:0] axi_arburst;
  logic [  3:0] axi_arcache;
  logic [  2:0] axi_arprot;
  logic         axi_rvalid;
  logic         axi_rready;
  logic [  7:0] axi_rid;
  logic [511:0] axi_rdata;
  logic [  1:0] axi_rresp;
  logic         axi_rlast;
  logic [  0:0] axi_ruser;
  logic         mem_wd_rd_vld;
  logic [  8:0] mem_wd_rd_slot;
  logic         wds_wd_rd_gnt;
  logic         wds_wd_rd_dvld;
  logic [511:0] wds_wd_rd_data;
  logic [ 63:0] wds_wd_rd_mask;
  logic         mem_wb_rd_vld;
  logic [  2:0] mem_wb_rd_slot;
  logic [511:0] bg_wb_rd_data;
  logic         mem_r_vld;
  logic [  7:0] mem_r_rdid;
  logic [ 10:0] mem_r_rid;
  logic [  9:0] mem_r_hidx;
  logic         mem_r_epoch;
  logic [ 30:0] mem_r_line;
  logic [511:0] mem_r_data;
  logic         mem_r_poison;
  logic         mem_r_corr;
  logic         mem_r_drop;
  logic         mem_r_drop_id;
  logic         mem_r_drop_last;
  logic         mem_b_vld;
  logic [ 10:0] mem_b_rid;
  logic [  9:0] mem_b_hidx;
  logic         mem_b_epoch;
  logic [ 30:0] mem_b_line;
  logic         mem_b_err;
  logic         mem_b_drop;
  logic         mem_slot_free_vld;
  logic [  8:0] mem_slot_free;
  logic         rsp_rdid_free_vld;
  logic [  7:0] rsp_rdid_free;

  pd_mem #(.CHAN(0)) dut (.*);

  // a lane that stops at once keeps its request off the port while mem_stop is high
  bit stop_at_once;
  assign sf_iss_vld = lane_vld && !(stop_at_once && mem_stop);

  // the store grants a read when the bank is free this cycle
  logic bank_free;
  assign wds_wd_rd_gnt = mem_wd_rd_vld && bank_free;

  // requests as issued by the lane
  typedef struct {
    logic [2:0]  op;
    logic [10:0] rid;
    logic [30:0] cline;
    logic [8:0]  slot;
    logic [9:0]  hidx;
    logic        epoch;
    int          issued;
    int          seq;
    int          awid;
    bit          early;
    bit          b_seen;
    logic [511:0] wb_data;
  } req_t;

  typedef struct {
    int           id;
    int           due;
    logic [511:0] data;
    logic [1:0]   resp;
    logic         user;
  } rsp_t;

  typedef struct {
    bit           vld;
    logic [7:0]   id;
    logic [511:0] data;
    logic         poison;
    logic         corr;
    logic [1:0]   bresp;
    bit           drop;
    bit           unknown;
    bit           partial;
  } pend_t;

  req_t          rd_wait           [       $];
  req_t          wr_wait           [       $];
  req_t          rd_by_id          [     256];
  req_t          wr_by_id          [     256];
  bit            rd_id_busy        [     256];
  bit            wr_id_busy        [     256];
  bit            line_busy         [logic      [30:0]];
  bit            slot_busy         [     512];
  logic  [511:0] store_data        [     512];
  logic  [ 63:0] store_mask        [     512];
  req_t          aw_order          [       $];
  logic  [511:0] w_data_q          [       $];
  logic  [ 63:0] w_strb_q          [       $];
  int            w_at_q            [       $];
  logic  [  8:0] slot_seen         [       $];
  int            slot_seen_at      [       $];
  rsp_t          r_pend            [       $];
  rsp_t          b_pend            [       $];
  int            rdid_rel          [       $];
  int            slot_due          [       $];
  int            slot_exp          [       $];
  logic  [  8:0] gnt_slot          [       3];
  bit            gnt_vld           [       3];
  pend_t         r_exp;
  pend_t         b_exp;
  pend_t         r_exp_s1;
  pend_t         r_exp_s2;
  pend_t         b_exp_s1;

  // ids outstanding at the port as the specification defines them: from the
  // cycle after the address handshake until the response that ends them
  bit            rd_port_out       [     256];
  bit            wr_port_out       [     256];

  // beats the block did not ask for
  int            inj_rate;
  int            inj_r_unknown;
  int            inj_r_partial;
  int            inj_r_both;
  int            inj_r_dup;
  int            inj_r_same_ar;
  int            inj_b_unknown;
  int            inj_b_same_aw;
  int            r_drops;
  int            b_drops;

  // b beats sent before the w handshake of their writes
  int            early_b_rate;
  bit            w_after_b;
  int            b_before_w;
  bit            next_arready;
  bit            next_awready;

  // pd_bg stand-in: write-back lines by scrub slot, read port with two cycles of latency
  logic  [511:0] wb_line           [WB_SLOTS];
  bit            wb_busy           [WB_SLOTS];
  bit            wb_rd_vld         [       2];
  logic  [  2:0] wb_rd_slot        [       2];
  int            wb_issued;
  int            wb_done;
  int            wb_reads;
  int            scrub_rd_issued;
  int            ar_seq;
  int            r_seq_max;
  int            r_out_of_order;
  int            b_seq_max;
  int            b_out_of_order;
  int            aw_seq;

  int            cycle;
  int            passed;
  int            failed;
  int            rd_out;
  int            wr_out;
  int            rd_done;
  int            wr_done;
  int            issued_after_stop;
  int            first_ar;
  int            ar_count;
  int            w_beats;

  // knobs
  int            iss_rate;
  int            rd_share;
  int            wb_share;
  int            out_limit;
  int            ar_ready_rate;
  int            aw_ready_rate;
  int            w_ready_rate;
  int            gnt_rate;
  int            lat_min;
  int            lat_max;
  int            rel_rate;
  int            slack_use;
  int            line_span;
  int            rd_peak;
  int            wr_peak;
  bit            rd_rel_late;
  int            rd_issued;
  int            wr_issued;

  task automatic fail(string msg);
    failed++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic check(bit ok, string msg);
    if (ok) passed++;
    else fail(msg);
  endtask

  function automatic logic [511:0] rand_line();
    logic [511:0] v;
    for (int i = 0; i < 16; i++) v[i*32+:32] = $urandom;
    return v;
  endfunction

  function automatic logic [39:0] line_addr(logic [30:0] cline);
    return {3'b000, cline, 6'b000000};
  endfunction

  // An r beat the block must drop: an id that is not outstanding (a free id,
  // one already answered or the id of an ar taken in the beat's own cycle),
  // or rlast low on any id. The id state seen here is that of the beat's cycle.
  task automatic inject_r();
    int pick;
    int rid;
    bit last;
    pick = $urandom_range(4);
    last = 1'b1;
    rid  = $urandom_range(255);
    if (pick == 0 && axi_arvalid && !axi_arready && next_arready) begin
      rid = axi_arid;
    end else if (pick == 1 && rdid_rel.size() != 0) begin
      rid = rdid_rel[$urandom_range(rdid_rel.size() - 1)];
    end else if (pick == 2 && r_pend.size() != 0) begin
      rid  = r_pend[$urandom_range(r_pend.size() - 1)].id;
      last = 1'b0;
    end else if (pick == 3) begin
      last = 1'b0;
    end else begin
      for (int i = 0; i < 8 && rd_port_out[rid]; i++) rid = $urandom_range(255);
    end
    if (rd_port_out[rid] && last) return;
    axi_rvalid <= 1'b1;
    axi_rid    <= 8'(rid);
    axi_rdata  <= rand_line();
    axi_rresp  <= 2'($urandom);
    axi_rlast  <= last;
    axi_ruser  <= 1'($urandom);
  endtask

  // a b beat with an id that is not outstanding, among them the id of an aw
  // taken in the beat's own cycle
  task automatic inject_b();
    int bid;
    bid = $urandom_range(255);
    if ($urandom_range(2) == 0 && axi_awvalid && !axi_awready && next_awready) begin
      bid = axi_awid;
    end else begin
      for (int i = 0; i < 8 && wr_port_out[bid]; i++) bid = $urandom_range(255);
    end
    if (wr_port_out[bid]) return;
    axi_bvalid <= 1'b1;
    axi_bid    <= 8'(bid);
    axi_bresp  <= 2'($urandom);
  endtask

  // variables of the clocked block are static, so none is declared with an initializer
  int           k;
  int           found;
  bit           stop_seen;
  bit           can_issue;
  bit           held;
  bit           port_rd;
  req_t         q;
  rsp_t         m;
  logic [511:0] exp_data;
  logic [ 63:0] exp_mask;

  // responses refused in reset, from the second edge, after the reset has reached the flops
  int reset_edges = 0;
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_edges > 0) check(!axi_rready && !axi_bready, "rready or bready high in reset");
      reset_edges++;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // read returns three cycles after r, write returns two after b, and a
      // dropped beat shows only on the drop outputs, at the same distance
      if (r_exp.vld && r_exp.drop) begin
        check(!mem_r_vld, $sformatf("dropped r with id %0d forwarded", r_exp.id));
        check(mem_r_drop, $sformatf("r with id %0d not dropped", r_exp.id));
        check(mem_r_drop_id == r_exp.unknown && mem_r_drop_last == r_exp.partial,
              $sformatf("drop of r id %0d: unknown %0d partial %0d, expected %0d %0d", r_exp.id,
                        mem_r_drop_id, mem_r_drop_last, r_exp.unknown, r_exp.partial));
        r_drops++;
      end else begin
        check(!mem_r_drop, "r dropped with no beat to drop");
      end
      if (b_exp.vld && b_exp.drop) begin
        check(!mem_b_vld, $sformatf("dropped b with id %0d forwarded", b_exp.id));
        check(mem_b_drop, $sformatf("b with id %0d not dropped", b_exp.id));
        b_drops++;
      end else begin
        check(!mem_b_drop, "b dropped with no beat to drop");
      end
      if (r_exp.vld && r_exp.drop) begin
      end else if (r_exp.vld) begin
        check(mem_r_vld, "r not forwarded");
        check(mem_r_rdid == r_exp.id, "mem_r_rdid mismatch");
        check(mem_r_rid == rd_by_id[r_exp.id].rid, "mem_r_rid mismatch");
        check(mem_r_hidx == rd_by_id[r_exp.id].hidx, "mem_r_hidx mismatch");
        check(mem_r_epoch == rd_by_id[r_exp.id].epoch, "mem_r_epoch mismatch");
        check(mem_r_line == rd_by_id[r_exp.id].cline, $sformatf(
              "mem_r_line %h, expected %h", mem_r_line, rd_by_id[r_exp.id].cline));
        if (rd_by_id[r_exp.id].seq < r_seq_max) r_out_of_order++;
        else r_seq_max = rd_by_id[r_exp.id].seq;
        check(mem_r_data == r_exp.data, "mem_r_data mismatch");
        check(mem_r_poison == r_exp.poison, "mem_r_poison mismatch");
        check(mem_r_corr == r_exp.corr, "mem_r_corr mismatch");
        line_busy.delete(rd_by_id[r_exp.id].cline);
        rdid_rel.push_back(r_exp.id);
        rd_done++;
      end else begin
        check(!mem_r_vld, "mem_r_vld with no r");
      end
      if (b_exp.vld && b_exp.drop) begin
      end else if (b_exp.vld) begin
        check(mem_b_vld, "b not forwarded");
        check(mem_b_rid == wr_by_id[b_exp.id].rid, "mem_b_rid mismatch");
        check(mem_b_hidx == wr_by_id[b_exp.id].hidx, "mem_b_hidx mismatch");
        check(mem_b_epoch == wr_by_id[b_exp.id].epoch, "mem_b_epoch mismatch");
        check(mem_b_err == (b_exp.bresp != 2'b00), "mem_b_err mismatch");
        check(mem_b_line == wr_by_id[b_exp.id].cline, $sformatf(
              "mem_b_line %h, expected %h", mem_b_line, wr_by_id[b_exp.id].cline));
        if (wr_by_id[b_exp.id].seq < b_seq_max) b_out_of_order++;
        else b_seq_max = wr_by_id[b_exp.id].seq;
        if (wr_by_id[b_exp.id].op == LOP_SCRUB_WB) begin
          wb_busy[wr_by_id[b_exp.id].rid[2:0]] = 0;
          wb_done++;
        end
        line_busy.delete(wr_by_id[b_exp.id].cline);
        wr_id_busy[b_exp.id] = 0;
        wr_out--;
        wr_done++;
      end else begin
        check(!mem_b_vld, "mem_b_vld with no b");
      end
      r_exp = r_exp_s2;
      r_exp_s2 = r_exp_s1;
      b_exp = b_exp_s1;
      r_exp_s1 = '{
          axi_rvalid,
          axi_rid,
          axi_rdata,
          axi_rresp != 2'b00,
          axi_ruser[0],
          2'b00,
          !(rd_port_out[axi_rid] && axi_rlast),
          !rd_port_out[axi_rid],
          !axi_rlast
      };
      b_exp_s1 = '{axi_bvalid, axi_bid, '0, 0, 0, axi_bresp, !wr_port_out[axi_bid], 1, 0};
      if (axi_rvalid && r_exp_s1.drop) begin
        if (r_exp_s1.unknown && r_exp_s1.partial) inj_r_both++;
        else if (r_exp_s1.unknown) inj_r_unknown++;
        else inj_r_partial++;
        if (rd_id_busy[axi_rid] && !rd_port_out[axi_rid]) inj_r_dup++;
        if (axi_arvalid && axi_arready && axi_arid == axi_rid) inj_r_same_ar++;
      end
      if (axi_rvalid && !r_exp_s1.drop) rd_port_out[axi_rid] = 0;
      if (axi_bvalid && b_exp_s1.drop) begin
        inj_b_unknown++;
        if (axi_awvalid && axi_awready && axi_awid == axi_bid) inj_b_same_aw++;
      end
      if (axi_bvalid && !b_exp_s1.drop) begin
        wr_port_out[axi_bid] = 0;
        foreach (aw_order[i]) begin
          if (aw_order[i].awid == int'(axi_bid) && !aw_order[i].b_seen) begin
            aw_order[i].b_seen = 1;
            if (!(i == 0 && w_data_q.size() == 0 && axi_wvalid && axi_wready)) b_before_w++;
          end
        end
      end
      if (axi_arvalid && axi_arready) rd_port_out[axi_arid] = 1;
      if (axi_awvalid && axi_awready) wr_port_out[axi_awid] = 1;

      // slot releases, in w beat order
      if (mem_slot_free_vld) begin
        slot_seen.push_back(mem_slot_free);
        slot_seen_at.push_back(cycle);
      end
      while (slot_seen.size() != 0 && slot_exp.size() != 0) begin
        k = slot_exp.pop_front();
        found = slot_due.pop_front();
        check(slot_seen[0] == 9'(k), $sformatf("slot %0d released, expected %0d", slot_seen[0], k));
        check(slot_seen_at[0] == found, $sformatf(
              "slot %0d released at %0d, expected %0d", k, slot_seen_at[0], found));
        slot_busy[slot_seen[0]] = 0;
        void'(slot_seen.pop_front());
        void'(slot_seen_at.pop_front());
      end

      // constant fields
      if (axi_arvalid)
        check(
            axi_arlen == 0 && axi_arsize == 6 && axi_arburst == 1 && axi_arcache == 4'b0011 &&
              axi_arprot == 0,
            "ar fields");
      if (axi_awvalid)
        check(
            axi_awlen == 0 && axi_awsize == 6 && axi_awburst == 1 && axi_awcache == 4'b0011 &&
              axi_awprot == 0,
            "aw fields");
      if (axi_wvalid) check(axi_wlast, "wlast");
      if (cycle > 1) check(axi_rready && axi_bready, "rready and bready held high after reset");
      else check(!axi_rready && !axi_bready, "rready or bready high before the first edge after reset");

      // ar handshake: the line names the request
      if (axi_arvalid && axi_arready) begin
        found = -1;
        foreach (rd_wait[i]) if (found < 0 && line_addr(rd_wait[i].cline) == axi_araddr) found = i;
        check(found >= 0, $sformatf("ar to %h matches no issued read", axi_araddr));
        if (found >= 0) begin
          check(!rd_id_busy[axi_arid], $sformatf("read id %0d reused while busy", axi_arid));
          rd_by_id[axi_arid]     = rd_wait[found];
          rd_by_id[axi_arid].seq = ar_seq++;
          rd_id_busy[axi_arid]   = 1;
          rd_wait.delete(found);
          m.id   = axi_arid;
          m.due  = cycle + $urandom_range(lat_min, lat_max);
          m.data = rand_line();
          m.resp = ($urandom_range(9) == 0) ? 2'b10 : 2'b00;
          m.user = ($urandom_range(9) == 0);
          r_pend.push_back(m);
          if (first_ar < 0) first_ar = cycle;
          ar_count++;
        end
      end

      // aw handshake: the line names the request, w follows in aw order
      if (axi_awvalid && axi_awready) begin
        found = -1;
        foreach (wr_wait[i]) if (found < 0 && line_addr(wr_wait[i].cline) == axi_awaddr) found = i;
        check(found >= 0, $sformatf("aw to %h matches no issued write", axi_awaddr));
        if (found >= 0) begin
          check(!wr_id_busy[axi_awid], $sformatf("write id %0d reused while busy", axi_awid));
          wr_by_id[axi_awid]      = wr_wait[found];
          wr_by_id[axi_awid].seq  = aw_seq++;
          wr_by_id[axi_awid].awid = int'(axi_awid);
          wr_id_busy[axi_awid]    = 1;
          // the memory may answer as soon as the id is outstanding, before the w beat
          if ($urandom_range(99) < early_b_rate) begin
            wr_by_id[axi_awid].early = 1;
            m.id   = int'(axi_awid);
            m.due  = cycle + $urandom_range(0, 3);
            m.resp = ($urandom_range(9) == 0) ? 2'b10 : 2'b00;
            b_pend.push_back(m);
          end
          aw_order.push_back(wr_by_id[axi_awid]);
          wr_wait.delete(found);
        end
      end
      if (axi_wvalid && axi_wready) begin
        w_data_q.push_back(axi_wdata);
        w_strb_q.push_back(axi_wstrb);
        w_at_q.push_back(cycle);
        w_beats++;
      end

      // pair aw and w in order, then answer the write
      while (aw_order.size() != 0 && w_data_q.size() != 0) begin
        q = aw_order.pop_front();
        if (q.op == LOP_SAN_WR) begin
          exp_data = '0;
          exp_mask = '1;
        end else if (q.op == LOP_SCRUB_WB) begin
          exp_data = q.wb_data;
          exp_mask = '1;
        end else begin
          exp_data = store_data[q.slot];
          exp_mask = store_mask[q.slot];
          slot_due.push_back(w_at_q[0] + 1);
          slot_exp.push_back(q.slot);
        end
        check(w_data_q[0] == exp_data, $sformatf("wdata of line %h, op %0d", q.cline, q.op));
        check(w_strb_q[0] == exp_mask, $sformatf("wstrb of line %h, op %0d", q.cline, q.op));
        void'(w_data_q.pop_front());
        void'(w_strb_q.pop_front());
        void'(w_at_q.pop_front());
        if (!q.early) begin
          m.id   = q.awid;
          m.due  = cycle + $urandom_range(lat_min, lat_max);
          m.resp = ($urandom_range(9) == 0) ? 2'b10 : 2'b00;
          b_pend.push_back(m);
        end
      end

      // store read port, data two cycles after the grant
      gnt_vld[2]  = gnt_vld[1];
      gnt_slot[2] = gnt_slot[1];
      gnt_vld[1]  = gnt_vld[0];
      gnt_slot[1] = gnt_slot[0];
      gnt_vld[0]  = mem_wd_rd_vld && wds_wd_rd_gnt;
      gnt_slot[0] = mem_wd_rd_slot;
      if (mem_wd_rd_vld && wds_wd_rd_gnt)
        check(slot_busy[mem_wd_rd_slot], "store read of a free slot");
      bank_free <= ($urandom_range(99) < gnt_rate);
      wds_wd_rd_dvld <= gnt_vld[1];
      wds_wd_rd_data <= gnt_vld[1] ? store_data[gnt_slot[1]] : rand_line();
      wds_wd_rd_mask <= gnt_vld[1] ? store_mask[gnt_slot[1]] : 64'($urandom);

      // pd_bg read port: the line two cycles after the request, noise in every other cycle
      if (mem_wb_rd_vld) begin
        check(wb_busy[mem_wb_rd_slot], $sformatf("write-back read of idle slot %0d", mem_wb_rd_slot
              ));
        wb_reads++;
      end
      wb_rd_vld[1]  = wb_rd_vld[0];
      wb_rd_slot[1] = wb_rd_slot[0];
      wb_rd_vld[0]  = mem_wb_rd_vld;
      wb_rd_slot[0] = mem_wb_rd_slot;
      bg_wb_rd_data <= wb_rd_vld[1] ? wb_line[wb_rd_slot[1]] : rand_line();

      // memory returns, any order, with beats the block did not ask for among them
      next_arready = ($urandom_range(99) < ar_ready_rate);
      next_awready = ($urandom_range(99) < aw_ready_rate);
      axi_rvalid <= 1'b0;
      found = -1;
      foreach (r_pend[i])
        if (found < 0 && r_pend[i].due <= cycle && $urandom_range(3) != 0) found = i;
      if ($urandom_range(99) < inj_rate) begin
        inject_r();
      end else if (found >= 0) begin
        m = r_pend[found];
        r_pend.delete(found);
        axi_rvalid <= 1'b1;
        axi_rid <= 8'(m.id);
        axi_rdata <= m.data;
        axi_rresp <= m.resp;
        axi_rlast <= 1'b1;
        axi_ruser <= m.user;
      end
      axi_bvalid <= 1'b0;
      found = -1;
      foreach (b_pend[i])
        if (found < 0 && b_pend[i].due <= cycle && $urandom_range(3) != 0) found = i;
      if ($urandom_range(99) < inj_rate) begin
        inject_b();
      end else if (found >= 0) begin
        m = b_pend[found];
        b_pend.delete(found);
        axi_bvalid <= 1'b1;
        axi_bid <= 8'(m.id);
        axi_bresp <= m.resp;
      end
      axi_arready <= next_arready;
      axi_awready <= next_awready;
      if (w_after_b)
        axi_wready <= aw_order.size() != 0 && aw_order[0].b_seen && w_data_q.size() == 0 &&
            ($urandom_range(99) < w_ready_rate);
      else axi_wready <= ($urandom_range(99) < w_ready_rate);

      // read ids come back from the completion side, and the cap upstream sees them a cycle later
      if (rd_rel_late) rd_out--;
      rd_rel_late = 0;
      rsp_rdid_free_vld <= 1'b0;
      if (rdid_rel.size() != 0 && $urandom_range(99) < rel_rate) begin
        k = rdid_rel.pop_front();
        rsp_rdid_free_vld <= 1'b1;
        rsp_rdid_free <= 8'(k);
        rd_id_busy[k] = 0;
        rd_rel_late   = 1;
      end

      // a held request is counted but not yet taken
      held = stop_at_once && lane_vld && mem_stop;
      if (rd_out - int'(held && port_rd) > rd_peak) rd_peak = rd_out - int'(held && port_rd);
      if (wr_out - int'(held && !port_rd) > wr_peak) wr_peak = wr_out - int'(held && !port_rd);

      // lane issue, obeying the stop with part of its slack, or at once with the request held
      stop_seen = mem_stop;
      if (!stop_seen) issued_after_stop = 0;
      can_issue = !held && (!stop_seen || (issued_after_stop < slack_use));
      if (!held) lane_vld <= 1'b0;
      if (can_issue && $urandom_range(99) < iss_rate) begin
        q.cline = 31'($urandom_range(line_span - 1));
        q.rid = {1'b0, 2'($urandom), 8'($urandom)};
        q.hidx = 10'($urandom);
        q.epoch = 1'($urandom);
        q.issued = cycle;
        q.awid = -1;
        q.early = 0;
        q.b_seen = 0;
        if (!line_busy.exists(q.cline)) begin
          k = $urandom_range(WB_SLOTS - 1);
          if ($urandom_range(99) < rd_share) begin
            if (rd_out < out_limit) begin
              q.op   = LOP_RD;
              q.slot = 9'($urandom);
              // some reads are scrub reads, with the background request id
              if ($urandom_range(99) < wb_share) begin
                q.op  = LOP_SCRUB_RD;
                q.rid = {SRC_BG, 5'b10000, 3'(k)};
                scrub_rd_issued++;
              end
              rd_wait.push_back(q);
              rd_out++;
              rd_issued++;
              line_busy[q.cline] = 1;
              lane_vld <= 1'b1;
              port_rd = 1;
            end
          end else if ($urandom_range(99) < wb_share) begin
            // a write-back needs its pd_bg slot; the slot field of the descriptor is noise
            if (wr_out < out_limit && !wb_busy[k]) begin
              q.op = LOP_SCRUB_WB;
              q.rid = {SRC_BG, 5'b10000, 3'(k)};
              q.slot = 9'($urandom);
              wb_busy[k] = 1;
              wb_line[k] = rand_line();
              // an early b frees the pd_bg slot while this w beat may still wait
              q.wb_data = wb_line[k];
              wr_wait.push_back(q);
              wr_out++;
              wr_issued++;
              wb_issued++;
              line_busy[q.cline] = 1;
              lane_vld <= 1'b1;
              port_rd = 0;
            end
          end else if (wr_out < out_limit) begin
            k = $urandom_range(2);
            q.op = (k == 0) ? LOP_WR : (k == 1) ? LOP_PWR : LOP_SAN_WR;
            q.slot = 9'($urandom);
            if (q.op == LOP_SAN_WR || !slot_busy[q.slot]) begin
              if (q.op != LOP_SAN_WR) begin
                slot_busy[q.slot]  = 1;
                store_data[q.slot] = rand_line();
                store_mask[q.slot] = (q.op == LOP_WR) ? '1 : {$urandom, $urandom};
              end
              wr_wait.push_back(q);
              wr_out++;
              wr_issued++;
              line_busy[q.cline] = 1;
              lane_vld <= 1'b1;
              port_rd = 0;
            end
          end
        end
        if (stop_seen) issued_after_stop++;
      end
      if (!held) begin
        sf_iss_desc <= {2'b00, q.epoch, 11'($urandom), 2'b00, q.slot, q.cline, q.op, q.rid};
        sf_iss_hidx <= q.hidx;
      end

      if (cycle > WATCHDOG) begin
        $display("%0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "watchdog: no end after %0d cycles", WATCHDOG);
      end
    end
  end

  task automatic run(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic knobs(int iss, int rd, int ar, int aw, int w, int gnt);
    iss_rate = iss;
    rd_share = rd;
    ar_ready_rate = ar;
    aw_ready_rate = aw;
    w_ready_rate = w;
    gnt_rate = gnt;
  endtask

  task automatic drain(string phase);
    int t0 = cycle;
    iss_rate = 0;
    ar_ready_rate = 100;
    aw_ready_rate = 100;
    w_ready_rate = 100;
    gnt_rate = 100;
    rel_rate = 100;
    while ((rd_out != 0 || wr_out != 0) && cycle - t0 < 20000) @(posedge clk);
    run(5);
    check(rd_out == 0 && wr_out == 0, $sformatf(
          "%s: %0d reads and %0d writes never completed", phase, rd_out, wr_out));
    check(rd_wait.size() == 0 && wr_wait.size() == 0, $sformatf("%s: requests never issued", phase
          ));
    check(slot_seen.size() == 0 && slot_exp.size() == 0, $sformatf(
          "%s: slot releases unmatched", phase));
    check(aw_order.size() == 0 && w_data_q.size() == 0, $sformatf(
          "%s: %0d aw and %0d w handshakes unpaired", phase, aw_order.size(), w_data_q.size()));
    check(wb_issued == wb_done && wb_issued == wb_reads, $sformatf(
          "%s: %0d write-backs issued, %0d read from pd_bg, %0d answered",
          phase,
          wb_issued,
          wb_reads,
          wb_done
          ));
  endtask

  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    lane_vld = 0;
    stop_at_once = 0;
    sf_iss_desc = '0;
    sf_iss_hidx = '0;
    axi_awready = 0;
    axi_wready = 0;
    axi_arready = 0;
    axi_bvalid = 0;
    axi_rvalid = 0;
    axi_bid = 0;
    axi_bresp = 0;
    axi_rid = 0;
    axi_rdata = '0;
    axi_rresp = 0;
    axi_rlast = 1;
    axi_ruser = 0;
    bank_free = 0;
    wds_wd_rd_dvld = 0;
    wds_wd_rd_data = '0;
    wds_wd_rd_mask = '0;
    bg_wb_rd_data = '0;
    wb_share = 0;
    for (int i = 0; i < WB_SLOTS; i++) wb_busy[i] = 0;
    for (int i = 0; i < 2; i++) wb_rd_vld[i] = 0;
    rsp_rdid_free_vld = 0;
    rsp_rdid_free = 0;
    r_exp.vld = 0;
    r_exp_s1.vld = 0;
    r_exp_s2.vld = 0;
    b_exp.vld = 0;
    b_exp_s1.vld = 0;
    inj_rate = 0;
    early_b_rate = 0;
    w_after_b = 0;
    b_before_w = 0;
    first_ar = -1;
    for (int i = 0; i < 3; i++) gnt_vld[i] = 0;
    for (int i = 0; i < 256; i++) begin
      rd_id_busy[i] = 0;
      wr_id_busy[i] = 0;
      rd_port_out[i] = 0;
      wr_port_out[i] = 0;
    end
    for (int i = 0; i < 512; i++) slot_busy[i] = 0;
    knobs(0, 50, 100, 100, 100, 100);
    out_limit = 200;
    lat_min   = 5;
    lat_max   = 40;
    rel_rate  = 100;
    slack_use = 0;
    line_span = 4096;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    run(5);

    // one read alone: ar one cycle after the issue
    begin
      int t_iss;
      rd_share = 100;
      iss_rate = 100;
      @(posedge clk);
      iss_rate = 0;
      wait (sf_iss_vld);
      t_iss = cycle;
      wait (axi_arvalid);
      check(cycle - t_iss == 1, $sformatf("ar %0d cycles after the issue, expected 1", cycle - t_iss
            ));
      $display("issue to arvalid: %0d cycle", cycle - t_iss);
      drain("single read");
    end

    // one write-back alone: pd_bg read two cycles after the issue, aw and w three after that
    begin
      int t_iss;
      int t_rd;
      rd_share = 0;
      wb_share = 100;
      iss_rate = 100;
      @(posedge clk);
      iss_rate = 0;
      wait (sf_iss_vld);
      t_iss = cycle;
      wait (mem_wb_rd_vld);
      t_rd = cycle;
      wait (axi_awvalid);
      check(t_rd - t_iss == 2 && cycle - t_rd == 3, $sformatf(
            "write-back read %0d cycles after the issue, aw %0d after the read",
            t_rd - t_iss,
            cycle - t_rd
            ));
      check(axi_wvalid && axi_wstrb == '1 && axi_wdata == wb_line[wr_wait[0].rid[2:0]],
            "write-back w beat");
      drain("single write-back");
      check(wb_done == 1, "single write-back: no response");
    end

    // random traffic with backpressure on every channel, scrub reads and write-backs among it
    slack_use = 3;
    wb_share  = 20;
    knobs(80, 60, 60, 50, 50, 70);
    rel_rate = 70;
    run(8000);
    drain("backpressure");
    check(wb_done > 100 && scrub_rd_issued > 100, $sformatf(
          "backpressure: %0d write-backs and %0d scrub reads", wb_done, scrub_rd_issued));

    // beats the block did not ask for, among random traffic with backpressure:
    // each is dropped, completes nothing and frees no id, and the traffic around
    // it completes
    // read ids are released slowly so that answered ids wait for release, and
    // the lane stops at once because the ids can run out
    inj_rate     = 15;
    rel_rate     = 20;
    slack_use    = 0;
    stop_at_once = 1;
    knobs(80, 60, 60, 50, 50, 70);
    run(8000);
    inj_rate = 0;
    drain("unasked beats");
    stop_at_once = 0;
    $display(
        "unasked beats: r %0d unknown, %0d rlast low, %0d both, %0d answered before, %0d beside their ar; b %0d unknown, %0d beside their aw; %0d r and %0d b dropped",
        inj_r_unknown, inj_r_partial, inj_r_both, inj_r_dup, inj_r_same_ar, inj_b_unknown,
        inj_b_same_aw, r_drops, b_drops);
    check(r_drops == inj_r_unknown + inj_r_partial + inj_r_both && b_drops == inj_b_unknown,
          "unasked beats: drops counted at the outputs differ from the beats sent");
    check(inj_r_unknown > 50 && inj_r_partial > 50 && inj_r_both > 50 && inj_r_dup > 10 &&
          inj_r_same_ar > 5 && inj_b_unknown > 50 && inj_b_same_aw > 5,
          "unasked beats: a kind of beat was too rare");

    // Every b beat arrives before the w handshake of its write, on eight lines
    // so that the next request to a line follows its b closely. Each b must
    // complete its write, and the w beat must still follow with the write's
    // data, strobes and slot release.
    begin
      int b0;
      int d0;
      b0 = b_before_w;
      d0 = wr_done;
      line_span = 8;
      wb_share = 20;
      early_b_rate = 100;
      w_after_b = 1;
      slack_use = 3;
      knobs(70, 30, 70, 70, 70, 80);
      run(3000);
      drain("b before w");
      check(b_before_w - b0 == wr_done - d0 && wr_done - d0 > 200, $sformatf(
            "b before w: %0d of %0d writes answered before their w handshake",
            b_before_w - b0,
            wr_done - d0
            ));
      $display("b before w: %0d of %0d writes answered before their w handshake", b_before_w - b0,
               wr_done - d0);

      // early answers among random backpressure, some before the w and some after
      b0 = b_before_w;
      d0 = wr_done;
      w_after_b = 0;
      early_b_rate = 30;
      line_span = 64;
      knobs(80, 40, 60, 60, 20, 70);
      run(3000);
      drain("early b");
      early_b_rate = 0;
      wb_share = 0;
      line_span = 4096;
      $display("early b: %0d of %0d writes answered before their w handshake", b_before_w - b0,
               wr_done - d0);
      check(b_before_w - b0 > 30, $sformatf(
            "early b: only %0d writes answered before their w handshake", b_before_w - b0));
    end

    // heavy stalls fill the queues and the stop holds the lane
    slack_use = STOP_SLACK - 1;
    knobs(100, 50, 15, 10, 10, 40);
    run(4000);
    drain("stalls");

    // write-backs at their highest rate among full-rate writes, with store grants missing
    begin
      int w0;
      w0 = wb_done;
      slack_use = 3;
      wb_share = 50;
      knobs(100, 10, 90, 80, 80, 50);
      run(4000);
      drain("write-backs");
      $display("write-backs: %0d answered in 4000 cycles", wb_done - w0);
      check(wb_done - w0 >= 400, $sformatf("write-backs: only %0d answered", wb_done - w0));
    end
    wb_share  = 0;

    // every id in flight at once
    out_limit = PD_RD_IDS;
    lat_min   = 300;
    lat_max   = 400;
    slack_use = 3;
    rd_peak   = 0;
    wr_peak   = 0;
    knobs(100, 100, 100, 100, 100, 100);
    run(600);
    check(rd_peak == PD_RD_IDS, $sformatf(
          "all ids: at most %0d reads in flight, expected %0d", rd_peak, PD_RD_IDS));
    out_limit = PD_WR_IDS;
    knobs(100, 0, 100, 100, 100, 100);
    run(600);
    check(wr_peak == PD_WR_IDS, $sformatf(
          "all ids: at most %0d writes in flight, expected %0d", wr_peak, PD_WR_IDS));
    drain("all ids");

    // more requests than ids, as with caps summing past the ids or write-backs
    // beside capped writes, so the stop alone holds the lane
    out_limit    = 512;
    slack_use    = 0;
    stop_at_once = 1;
    rd_peak      = 0;
    wr_peak      = 0;
    knobs(100, 100, 100, 100, 100, 100);
    run(600);
    check(rd_peak == PD_RD_IDS, $sformatf(
          "ids short: at most %0d reads in flight, expected %0d", rd_peak, PD_RD_IDS));
    wb_share = 20;
    knobs(100, 0, 100, 100, 100, 100);
    run(600);
    check(wr_peak == PD_WR_IDS, $sformatf(
          "ids short: at most %0d writes in flight, expected %0d", wr_peak, PD_WR_IDS));
    $display("ids short: at most %0d reads and %0d writes in flight", rd_peak, wr_peak);
    drain("ids short");
    stop_at_once = 0;
    wb_share     = 0;
    lat_min      = 5;
    lat_max      = 40;

    // full rate reads, then full rate writes
    begin
      int n0;
      int i0;
      line_span = 1 << 24;
      out_limit = 200;
      knobs(100, 100, 100, 100, 100, 100);
      n0 = ar_count;
      i0 = rd_issued;
      run(2000);
      $display("reads: %0d issued, %0d ar in 2000 cycles", rd_issued - i0, ar_count - n0);
      check(rd_issued - i0 >= 1990 && ar_count - n0 >= rd_issued - i0 - 2, $sformatf(
            "read rate: %0d issued, %0d ar", rd_issued - i0, ar_count - n0));
      drain("read rate");
      knobs(100, 0, 100, 100, 100, 100);
      n0 = w_beats;
      i0 = wr_issued;
      run(2000);
      $display("writes: %0d issued, %0d w beats in 2000 cycles", wr_issued - i0, w_beats - n0);
      check(wr_issued - i0 >= 1950 && w_beats - n0 >= wr_issued - i0 - 8, $sformatf(
            "write rate: %0d issued, %0d w beats", wr_issued - i0, w_beats - n0));
      drain("write rate");
    end

    // returns came back out of issue order and still named their own lines
    $display("out of order: %0d of %0d reads, %0d of %0d writes; %0d scrub reads, %0d write-backs",
             r_out_of_order, rd_done, b_out_of_order, wr_done, scrub_rd_issued, wb_done);
    check(r_out_of_order > 1000 && b_out_of_order > 1000, "too few out-of-order returns");
    check(r_drops == inj_r_unknown + inj_r_partial + inj_r_both && b_drops == inj_b_unknown,
          "beats dropped outside the injection phase");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "pd_mem unit test failed");
    $finish;
  end

endmodule
