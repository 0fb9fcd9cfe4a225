module pd_bg (
    clk,
    rst_n,
    csr_chan_gran,
    rcfg_san_vld,
    rcfg_san_block,
    rcfg_epoch,
    bg_san_busy,
    bg_san_done,
    bg_req_vld,
    bg_req_chan,
    bg_req_desc,
    qos_bg_pop,
    mem_r_vld,
    mem_r_rid,
    mem_r_hidx,
    mem_r_line,
    mem_r_data,
    mem_r_poison,
    mem_r_corr,
    mem_r_drop,
    mem_r_drop_id,
    mem_r_drop_last,
    mem_b_vld,
    mem_b_rid,
    mem_b_err,
    mem_b_line,
    mem_b_drop,
    bg_wb_vld,
    bg_wb_desc,
    bg_wb_hidx,
    haz_wb_take,
    mem_wb_rd_vld,
    mem_wb_rd_slot,
    bg_wb_rd_data,
    bg_rev_req,
    bg_rev_addr,
    map_rev_bg_gnt,
    map_rev_rdata,
    bg_xlt_vld,
    bg_xlt_host,
    bg_xlt_dpa_line,
    dec_bg_xlt_vld,
    dec_bg_xlt_hit,
    dec_bg_xlt_line,
    sf_to_vld,
    sf_to_hosts,
    bg_err_event,
    bg_fm_event,
    csr_bg_req,
    csr_bg_we,
    csr_bg_addr,
    csr_bg_wdata,
    csr_bg_strb,
    bg_csr_done,
    bg_csr_rdata,
    bg_csr_err
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam CHANS = PD_CHANS;
  localparam HOSTS = PD_HOSTS;
  localparam LDW = PD_LD_W;
  localparam BLK_W = PD_BLK_W;
  localparam RID_W = PD_RID_W;
  localparam HIDX_W = PD_HAZ_W;
  localparam DATA_W = PD_DATA_W;
  localparam CLINE_W = PD_CLINE_W;
  localparam PLINE_W = PD_PLINE_W;
  localparam HLINE_W = PD_HLINE_W;
  localparam REV_W = PD_REV_W;
  localparam COUNT_W = PD_BLOCK_OFF_W - PD_LINE_OFF_W + 1;
  localparam BUF_DEPTH = PD_QBUF_BG_DEPTH;
  localparam BUF_W = $clog2(BUF_DEPTH + 1);
  localparam SLOT_W = PD_SCRUB_SLOT_W;
  localparam STATE_W = PD_BLK_STATE_W;
  localparam ERR_W = PD_SAN_ERR_W;
  localparam ADDR_W = PD_BG_ADDR_W;
  localparam INT_W = PD_SCRUB_INT_W;
  localparam PASS_W = PD_SCRUB_PASS_W;
  localparam FLIGHT_W = $clog2(CHANS * PD_SCRUB_SLOTS + 1);

  // register offsets in the background region
  localparam [ADDR_W-1:0] REG_SAN_STATUS = 8'h00;
  localparam [ADDR_W-1:0] REG_SAN_SENT = 8'h04;
  localparam [ADDR_W-1:0] REG_SAN_ACKED = 8'h08;
  localparam [ADDR_W-1:0] REG_SAN_ERR = 8'h0C;
  localparam [ADDR_W-1:0] REG_SCRUB_CTRL = 8'h20;
  localparam [ADDR_W-1:0] REG_SCRUB_POS = 8'h24;
  localparam [ADDR_W-1:0] REG_SCRUB_STATUS = 8'h28;
  localparam [ADDR_W-1:0] REG_SCRUB_READS = 8'h2C;
  localparam [ADDR_W-1:0] REG_SCRUB_CORR = 8'h30;
  localparam [ADDR_W-1:0] REG_SCRUB_UNCORR = 8'h34;
  localparam [ADDR_W-1:0] REG_LOG_FIRST = 8'h40;
  localparam [ADDR_W-1:0] REG_LOG_LAST = 8'h8F;
  localparam BLOCK_LSB = 16;
  localparam INT_LSB = 16;
  localparam FLIGHT_LSB = 8;
  localparam PASS_LSB = 16;

  input wire clk;
  input wire rst_n;
  input wire [PD_CHAN_GRAN_W-1:0] csr_chan_gran;
  input wire rcfg_san_vld;
  input wire [BLK_W-1:0] rcfg_san_block;
  input wire rcfg_epoch;
  output wire bg_san_busy;
  output wire bg_san_done;
  output reg bg_req_vld;
  output reg bg_req_chan;
  output reg [LDW-1:0] bg_req_desc;
  input wire qos_bg_pop;
  input wire [CHANS-1:0] mem_r_vld;
  input wire [CHANS*RID_W-1:0] mem_r_rid;
  input wire [CHANS*HIDX_W-1:0] mem_r_hidx;
  input wire [CHANS*CLINE_W-1:0] mem_r_line;
  input wire [CHANS*DATA_W-1:0] mem_r_data;
  input wire [CHANS-1:0] mem_r_poison;
  input wire [CHANS-1:0] mem_r_corr;
  input wire [CHANS-1:0] mem_r_drop;
  input wire [CHANS-1:0] mem_r_drop_id;
  input wire [CHANS-1:0] mem_r_drop_last;
  input wire [CHANS-1:0] mem_b_vld;
  input wire [CHANS*RID_W-1:0] mem_b_rid;
  input wire [CHANS-1:0] mem_b_err;
  input wire [CHANS*CLINE_W-1:0] mem_b_line;
  input wire [CHANS-1:0] mem_b_drop;
  output wire [CHANS-1:0] bg_wb_vld;
  output wire [CHANS*LDW-1:0] bg_wb_desc;
  output wire [CHANS*HIDX_W-1:0] bg_wb_hidx;
  input wire [CHANS-1:0] haz_wb_take;
  input wire [CHANS-1:0] mem_wb_rd_vld;
  input wire [CHANS*SLOT_W-1:0] mem_wb_rd_slot;
  output wire [CHANS*DATA_W-1:0] bg_wb_rd_data;
  output wire bg_rev_req;
  output wire [BLK_W-1:0] bg_rev_addr;
  input wire map_rev_bg_gnt;
  input wire [REV_W-1:0] map_rev_rdata;
  output wire bg_xlt_vld;
  output wire [PD_HOST_W-1:0] bg_xlt_host;
  output wire [PLINE_W-1:0] bg_xlt_dpa_line;
  input wire dec_bg_xlt_vld;
  input wire dec_bg_xlt_hit;
  input wire [HLINE_W-1:0] dec_bg_xlt_line;
  input wire sf_to_vld;
  input wire [HOSTS-1:0] sf_to_hosts;
  output wire [HOSTS-1:0] bg_err_event;
  output wire bg_fm_event;
  input wire csr_bg_req;
  input wire csr_bg_we;
  input wire [ADDR_W-1:0] csr_bg_addr;
  input wire [PD_APB_DATA_W-1:0] csr_bg_wdata;
  input wire [PD_APB_STRB_W-1:0] csr_bg_strb;
  output reg bg_csr_done;
  output reg [PD_APB_DATA_W-1:0] bg_csr_rdata;
  output reg bg_csr_err;

  wire [         BLK_W-1:0] san_block;
  wire [       COUNT_W-1:0] san_sent;
  wire [       COUNT_W-1:0] san_acked;
  wire [         ERR_W-1:0] san_err_count;
  wire [         BLK_W-1:0] san_err_block;
  wire                      san_err_clear;
  wire                      san_want;
  wire                      san_chan;
  wire [           LDW-1:0] san_desc;
  wire                      san_go;

  wire                      scrub_ctrl_we;
  wire                      scrub_pos_we;
  wire [ PD_APB_DATA_W-1:0] scrub_wdata;
  wire                      scrub_en;
  wire [         INT_W-1:0] scrub_interval;
  wire [       PLINE_W-1:0] scrub_pos;
  wire                      scrub_active;
  wire [      FLIGHT_W-1:0] scrub_in_flight;
  wire [        PASS_W-1:0] scrub_passes;
  wire [PD_SCRUB_CNT_W-1:0] scrub_reads;
  wire [PD_SCRUB_CNT_W-1:0] scrub_corr;
  wire [PD_SCRUB_CNT_W-1:0] scrub_uncorr;
  wire                      scrub_rev_req;
  wire [         BLK_W-1:0] scrub_rev_addr;
  wire                      scrub_rev_gnt;
  wire                      scrub_want;
  wire                      scrub_chan;
  wire [           LDW-1:0] scrub_desc;
  wire                      scrub_go;

  wire                      log_rev_req;
  wire [         BLK_W-1:0] log_rev_addr;
  wire                      log_rev_gnt;
  wire                      log_reg_req;
  wire                      log_reg_done;
  wire [ PD_APB_DATA_W-1:0] log_reg_rdata;
  wire                      log_reg_err;

  // sanitize engine
  pd_bg_san u_san (
      .clk           (clk),
      .rst_n         (rst_n),
      .rcfg_san_vld  (rcfg_san_vld),
      .rcfg_san_block(rcfg_san_block),
      .rcfg_epoch    (rcfg_epoch),
      .bg_san_busy   (bg_san_busy),
      .bg_san_done   (bg_san_done),
      .san_want      (san_want),
      .san_chan      (san_chan),
      .san_desc      (san_desc),
      .san_go        (san_go),
      .mem_b_vld     (mem_b_vld),
      .mem_b_rid     (mem_b_rid),
      .mem_b_err     (mem_b_err),
      .san_err_clear (san_err_clear),
      .san_block     (san_block),
      .san_sent      (san_sent),
      .san_acked     (san_acked),
      .san_err_count (san_err_count),
      .san_err_block (san_err_block)
  );

  // patrol scrub engine
  pd_bg_scrub u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_chan_gran  (csr_chan_gran),
      .rcfg_epoch     (rcfg_epoch),
      .scrub_ctrl_we  (scrub_ctrl_we),
      .scrub_pos_we   (scrub_pos_we),
      .scrub_wdata    (scrub_wdata),
      .scrub_en       (scrub_en),
      .scrub_interval (scrub_interval),
      .scrub_pos      (scrub_pos),
      .scrub_active   (scrub_active),
      .scrub_in_flight(scrub_in_flight),
      .scrub_passes   (scrub_passes),
      .scrub_reads    (scrub_reads),
      .scrub_corr     (scrub_corr),
      .scrub_uncorr   (scrub_uncorr),
      .scrub_rev_req  (scrub_rev_req),
      .scrub_rev_addr (scrub_rev_addr),
      .scrub_rev_gnt  (scrub_rev_gnt),
      .scrub_rev_state(map_rev_rdata[PD_REV_STATE_LSB+:STATE_W]),
      .scrub_want     (scrub_want),
      .scrub_chan     (scrub_chan),
      .scrub_desc     (scrub_desc),
      .scrub_go       (scrub_go),
      .mem_r_vld      (mem_r_vld),
      .mem_r_rid      (mem_r_rid),
      .mem_r_hidx     (mem_r_hidx),
      .mem_r_data     (mem_r_data),
      .mem_r_poison   (mem_r_poison),
      .mem_r_corr     (mem_r_corr),
      .mem_b_vld      (mem_b_vld),
      .mem_b_rid      (mem_b_rid),
      .bg_wb_vld      (bg_wb_vld),
      .bg_wb_desc     (bg_wb_desc),
      .bg_wb_hidx     (bg_wb_hidx),
      .haz_wb_take    (haz_wb_take),
      .mem_wb_rd_vld  (mem_wb_rd_vld),
      .mem_wb_rd_slot (mem_wb_rd_slot),
      .bg_wb_rd_data  (bg_wb_rd_data)
  );

  // error logs
  pd_bg_log u_log (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_chan_gran  (csr_chan_gran),
      .mem_r_vld      (mem_r_vld),
      .mem_r_rid      (mem_r_rid),
      .mem_r_line     (mem_r_line),
      .mem_r_poison   (mem_r_poison),
      .mem_r_corr     (mem_r_corr),
      .mem_r_drop     (mem_r_drop),
      .mem_r_drop_id  (mem_r_drop_id),
      .mem_r_drop_last(mem_r_drop_last),
      .mem_b_vld      (mem_b_vld),
      .mem_b_rid      (mem_b_rid),
      .mem_b_line     (mem_b_line),
      .mem_b_err      (mem_b_err),
      .mem_b_drop     (mem_b_drop),
      .sf_to_vld      (sf_to_vld),
      .sf_to_hosts    (sf_to_hosts),
      .log_rev_req    (log_rev_req),
      .log_rev_addr   (log_rev_addr),
      .log_rev_gnt    (log_rev_gnt),
      .map_rev_rdata  (map_rev_rdata),
      .bg_xlt_vld     (bg_xlt_vld),
      .bg_xlt_host    (bg_xlt_host),
      .bg_xlt_dpa_line(bg_xlt_dpa_line),
      .dec_bg_xlt_vld (dec_bg_xlt_vld),
      .dec_bg_xlt_hit (dec_bg_xlt_hit),
      .dec_bg_xlt_line(dec_bg_xlt_line),
      .bg_err_event   (bg_err_event),
      .bg_fm_event    (bg_fm_event),
      .log_reg_req    (log_reg_req),
      .log_reg_we     (csr_bg_we),
      .log_reg_addr   (csr_bg_addr),
      .log_reg_wdata  (csr_bg_wdata),
      .log_reg_strb   (csr_bg_strb),
      .log_reg_done   (log_reg_done),
      .log_reg_rdata  (log_reg_rdata),
      .log_reg_err    (log_reg_err)
  );

  // background buffer of pd_qos
  // The count falls with the registered pop, one cycle after the grant, so it
  // never reads below the entries held in pd_qos. When both engines want to
  // send, the one that did not send last goes.
  reg  [BUF_W-1:0] buf_count;
  reg              scrub_turn;
  wire             buf_room = (buf_count != BUF_DEPTH[BUF_W-1:0]);
  wire             send = san_go || scrub_go;

  assign san_go   = san_want && buf_room && (!scrub_want || !scrub_turn);
  assign scrub_go = scrub_want && buf_room && (!san_want || scrub_turn);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count  <= {BUF_W{1'b0}};
      scrub_turn <= 1'b0;
      bg_req_vld <= 1'b0;
    end else begin
      buf_count  <= buf_count + {{(BUF_W - 1) {1'b0}}, send} - {{(BUF_W - 1) {1'b0}}, qos_bg_pop};
      bg_req_vld <= send;
      if (san_go) begin
        scrub_turn <= 1'b1;
      end else if (scrub_go) begin
        scrub_turn <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    bg_req_chan <= scrub_go ? scrub_chan : san_chan;
    bg_req_desc <= scrub_go ? scrub_desc : san_desc;
  end

  // reverse-table port, shared by the log and scrub in turn
  reg  rev_scrub_turn;
  wire rev_pick_scrub = scrub_rev_req && (!log_rev_req || rev_scrub_turn);

  assign bg_rev_req    = log_rev_req || scrub_rev_req;
  assign bg_rev_addr   = rev_pick_scrub ? scrub_rev_addr : log_rev_addr;
  assign scrub_rev_gnt = map_rev_bg_gnt && rev_pick_scrub;
  assign log_rev_gnt   = map_rev_bg_gnt && !rev_pick_scrub;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rev_scrub_turn <= 1'b0;
    end else if (map_rev_bg_gnt) begin
      rev_scrub_turn <= !rev_pick_scrub;
    end
  end

  // register decode
  reg [31:0] read_data;
  reg read_ok;
  reg write_ok;
  wire log_access = (csr_bg_addr >= REG_LOG_FIRST) && (csr_bg_addr <= REG_LOG_LAST);
  wire [31:0] byte_mask = {
    {8{csr_bg_strb[3]}}, {8{csr_bg_strb[2]}}, {8{csr_bg_strb[1]}}, {8{csr_bg_strb[0]}}
  };
  wire [31:0] ctrl_value = {scrub_interval, {(INT_LSB - 1) {1'b0}}, scrub_en};
  wire [31:0] write_base = (csr_bg_addr == REG_SCRUB_CTRL) ? ctrl_value : scrub_pos;

  always @(*) begin
    read_data = 32'd0;
    read_ok   = 1'b1;
    write_ok  = 1'b0;
    case (csr_bg_addr)
      REG_SAN_STATUS: begin
        read_data[0] = bg_san_busy;
        read_data[BLOCK_LSB+:BLK_W] = san_block;
      end
      REG_SAN_SENT: begin
        read_data[0+:COUNT_W] = san_sent;
      end
      REG_SAN_ACKED: begin
        read_data[0+:COUNT_W] = san_acked;
      end
      REG_SAN_ERR: begin
        read_data[0+:ERR_W] = san_err_count;
        read_data[BLOCK_LSB+:BLK_W] = san_err_block;
        write_ok = 1'b1;
      end
      REG_SCRUB_CTRL: begin
        read_data = ctrl_value;
        write_ok  = 1'b1;
      end
      REG_SCRUB_POS: begin
        read_data = scrub_pos;
        write_ok  = !scrub_en;
      end
      REG_SCRUB_STATUS: begin
        read_data[0] = scrub_active;
        read_data[FLIGHT_LSB+:FLIGHT_W] = scrub_in_flight;
        read_data[PASS_LSB+:PASS_W] = scrub_passes;
      end
      REG_SCRUB_READS: begin
        read_data = scrub_reads;
      end
      REG_SCRUB_CORR: begin
        read_data = scrub_corr;
      end
      REG_SCRUB_UNCORR: begin
        read_data = scrub_uncorr;
      end
      default: begin
        read_ok = 1'b0;
      end
    endcase
  end

  wire local_write = csr_bg_req && csr_bg_we && write_ok;

  assign san_err_clear = local_write && (csr_bg_addr == REG_SAN_ERR);
  assign scrub_ctrl_we = local_write && (csr_bg_addr == REG_SCRUB_CTRL);
  assign scrub_pos_we  = local_write && (csr_bg_addr == REG_SCRUB_POS);
  assign scrub_wdata   = (write_base & ~byte_mask) | (csr_bg_wdata & byte_mask);
  assign log_reg_req   = csr_bg_req && log_access;

  // Local registers answer one cycle after the request, the logs one cycle
  // after their own answer.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bg_csr_done  <= 1'b0;
      bg_csr_err   <= 1'b0;
      bg_csr_rdata <= 32'd0;
    end else begin
      bg_csr_done <= (csr_bg_req && !log_access) || log_reg_done;
      if (log_reg_done) begin
        bg_csr_err   <= log_reg_err;
        bg_csr_rdata <= log_reg_rdata;
      end else if (csr_bg_req && !log_access) begin
        bg_csr_err   <= csr_bg_we ? !write_ok : !read_ok;
        bg_csr_rdata <= csr_bg_we ? 32'd0 : read_data;
      end else begin
        bg_csr_err <= 1'b0;
      end
    end
  end

endmodule
