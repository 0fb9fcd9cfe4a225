module pd_csr (
    clk,
    rst_n,
    apb_psel,
    apb_penable,
    apb_pwrite,
    apb_paddr,
    apb_pwdata,
    apb_pstrb,
    apb_pprot,
    apb_prdata,
    apb_pready,
    apb_pslverr,
    instance_id,
    host_ready,
    hin_port_rst,
    hin_perr_vld,
    hin_perr_kind,
    hin_perr_tag,
    hin_perr_lost,
    bg_err_event,
    sf_to_vld,
    sf_to_hosts,
    sf_trk_count,
    irq_host,
    irq_fm,
    csr_qos_weight,
    csr_qos_peak_int,
    csr_qos_peak_tol,
    csr_qos_sust_int,
    csr_qos_sust_tol,
    csr_qos_guar_int,
    csr_qos_guar_lim,
    csr_qos_cap,
    csr_qos_park,
    csr_qos_load_thr,
    csr_sf_tick,
    csr_dec_en,
    csr_dec_ways,
    csr_dec_gran,
    csr_dec_pos,
    csr_dec_base,
    csr_dec_size,
    csr_dec_dbase,
    csr_chan_gran,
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
    rcfg_init_done,
    rcfg_commit_busy,
    rcfg_share_busy,
    rcfg_share_done,
    rcfg_release_done,
    rcfg_unshare_done,
    rcfg_dirty_add_done,
    bg_fm_event,
    csr_bg_req,
    csr_bg_we,
    csr_bg_addr,
    csr_bg_wdata,
    csr_bg_strb,
    bg_csr_done,
    bg_csr_rdata,
    bg_csr_err,
    csr_tel_req,
    csr_tel_we,
    csr_tel_addr,
    csr_tel_wdata,
    csr_tel_strb,
    tel_csr_done,
    tel_csr_rdata,
    tel_csr_err,
    rcfg_queued,
    rcfg_chan_lock,
    rcfg_commit_done,
    rcfg_epoch,
    rcfg_epoch_cnt0,
    rcfg_epoch_cnt1
);

  `include "pd_params.vh"

  localparam H = PD_HOSTS;
  localparam R = PD_REQS;
  localparam NDEC = PD_HOSTS * PD_DECS;
  localparam PARK_W = PD_QOS_PARK_CNT_W;
  localparam TRK_CNT_W = PD_TRK_ID_W + 1;
  localparam QOS_DATA_W = PD_QOS_DATA_W;
  localparam BG_ADDR_W = PD_BG_ADDR_W;
  localparam TEL_ADDR_W = PD_TEL_REG_ADDR_W;
  localparam DATA1_W = PD_REV_W - PD_APB_DATA_W;
  localparam [31:0] ID_VALUE = 32'h5044_0001;

  input wire clk;
  input wire rst_n;

  // apb4 subordinate
  input wire apb_psel;
  input wire apb_penable;
  input wire apb_pwrite;
  input wire [PD_APB_ADDR_W-1:0] apb_paddr;
  input wire [PD_APB_DATA_W-1:0] apb_pwdata;
  input wire [PD_APB_STRB_W-1:0] apb_pstrb;
  /* verilator lint_off UNUSEDSIGNAL */
  // pprot is ignored
  input wire [PD_APB_PROT_W-1:0] apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg [PD_APB_DATA_W-1:0] apb_prdata;
  output wire apb_pready;
  output wire apb_pslverr;

  // block status and events
  input wire [PD_INSTANCE_W-1:0] instance_id;
  input wire [H-1:0] host_ready;
  input wire [H-1:0] hin_port_rst;
  input wire [H-1:0] hin_perr_vld;
  input wire [H*PD_PERR_KIND_W-1:0] hin_perr_kind;
  input wire [H*PD_TAG_W-1:0] hin_perr_tag;
  input wire [H-1:0] hin_perr_lost;
  input wire [H-1:0] bg_err_event;
  input wire sf_to_vld;
  input wire [H-1:0] sf_to_hosts;
  input wire [TRK_CNT_W-1:0] sf_trk_count;

  // interrupts
  output wire [H-1:0] irq_host;
  output wire irq_fm;

  // quality of service and snoop filter settings
  output wire [R*PD_QOS_WEIGHT_W-1:0] csr_qos_weight;
  output wire [R*PD_QOS_INT_W-1:0] csr_qos_peak_int;
  output wire [R*PD_QOS_TOL_W-1:0] csr_qos_peak_tol;
  output wire [R*PD_QOS_INT_W-1:0] csr_qos_sust_int;
  output wire [R*PD_QOS_TOL_W-1:0] csr_qos_sust_tol;
  output wire [R*PD_QOS_INT_W-1:0] csr_qos_guar_int;
  output wire [R*PD_QOS_TOL_W-1:0] csr_qos_guar_lim;
  output wire [R*PD_CHANS*PD_CAP_W-1:0] csr_qos_cap;
  output wire [R*PD_CHANS*PARK_W-1:0] csr_qos_park;
  output wire [H*PD_LOAD_THRS*PD_CAP_W-1:0] csr_qos_load_thr;
  output reg [PD_SF_TICK_W-1:0] csr_sf_tick;

  // shadow decoders, decoder i = host * 4 + d
  output reg [NDEC-1:0] csr_dec_en;
  output reg [NDEC*PD_WAYS_CODE_W-1:0] csr_dec_ways;
  output reg [NDEC*PD_GRAN_W-1:0] csr_dec_gran;
  output reg [NDEC*PD_POS_W-1:0] csr_dec_pos;
  output reg [NDEC*PD_HPA_UNIT_W-1:0] csr_dec_base;
  output reg [NDEC*PD_BLK_W-1:0] csr_dec_size;
  output reg [NDEC*PD_DPA_UNIT_W-1:0] csr_dec_dbase;
  output reg [PD_CHAN_GRAN_W-1:0] csr_chan_gran;

  // requests to pd_rcfg
  output reg csr_rc_req;
  output reg [PD_RC_KIND_W-1:0] csr_rc_kind;
  output reg [PD_APB_DATA_W-1:0] csr_rc_wdata;
  output reg [PD_BLK_W-1:0] csr_tbl_index;
  output reg [PD_HOST_W-1:0] csr_tbl_host;
  output reg csr_tbl_sel;
  input wire rcfg_rc_done;
  input wire rcfg_rc_err;
  input wire [PD_RC_CODE_W-1:0] rcfg_rc_code;
  input wire [PD_RC_INDEX_W-1:0] rcfg_rc_index;
  input wire [PD_APB_DATA_W-1:0] rcfg_rc_rdata;
  input wire [DATA1_W-1:0] rcfg_tbl_data1;

  // status from pd_rcfg
  input wire rcfg_init_done;
  input wire rcfg_commit_busy;
  input wire rcfg_share_busy;
  input wire rcfg_share_done;
  input wire rcfg_release_done;
  input wire rcfg_unshare_done;
  input wire rcfg_dirty_add_done;
  input wire bg_fm_event;
  input wire [PD_CMD_CNT_W-1:0] rcfg_queued;
  input wire rcfg_chan_lock;
  input wire rcfg_commit_done;
  input wire rcfg_epoch;
  input wire [PD_EPOCH_CNT_W-1:0] rcfg_epoch_cnt0;
  input wire [PD_EPOCH_CNT_W-1:0] rcfg_epoch_cnt1;

  // forwarded regions
  output reg csr_bg_req;
  output reg csr_bg_we;
  output reg [BG_ADDR_W-1:0] csr_bg_addr;
  output reg [PD_APB_DATA_W-1:0] csr_bg_wdata;
  output reg [PD_APB_STRB_W-1:0] csr_bg_strb;
  input wire bg_csr_done;
  input wire [PD_APB_DATA_W-1:0] bg_csr_rdata;
  input wire bg_csr_err;
  output reg csr_tel_req;
  output reg csr_tel_we;
  output reg [TEL_ADDR_W-1:0] csr_tel_addr;
  output reg [PD_APB_DATA_W-1:0] csr_tel_wdata;
  output reg [PD_APB_STRB_W-1:0] csr_tel_strb;
  input wire tel_csr_done;
  input wire [PD_APB_DATA_W-1:0] tel_csr_rdata;
  input wire tel_csr_err;

  // registers
  localparam [4:0] R_NONE = 5'd0;
  localparam [4:0] R_ID = 5'd1;
  localparam [4:0] R_INSTANCE = 5'd2;
  localparam [4:0] R_STATUS = 5'd3;
  localparam [4:0] R_CTRL = 5'd4;
  localparam [4:0] R_FM_STATUS = 5'd5;
  localparam [4:0] R_FM_ENABLE = 5'd6;
  localparam [4:0] R_FM_MASK = 5'd7;
  localparam [4:0] R_PERR_LOG = 5'd8;
  localparam [4:0] R_PORT_ERR = 5'd9;
  localparam [4:0] R_EPOCH_CNT0 = 5'd10;
  localparam [4:0] R_EPOCH_CNT1 = 5'd11;
  localparam [4:0] R_MAP_CMD = 5'd12;
  localparam [4:0] R_COMMIT = 5'd13;
  localparam [4:0] R_RCFG_STATUS = 5'd14;
  localparam [4:0] R_TBL_ADDR = 5'd15;
  localparam [4:0] R_TBL_DATA0 = 5'd16;
  localparam [4:0] R_TBL_DATA1 = 5'd17;
  localparam [4:0] R_DEC = 5'd18;
  localparam [4:0] R_QOS = 5'd19;
  localparam [4:0] R_HOST_STATUS = 5'd20;
  localparam [4:0] R_HOST_ENABLE = 5'd21;
  localparam [4:0] R_HOST_MASK = 5'd22;
  localparam [4:0] R_SF_CTRL = 5'd23;
  localparam [4:0] R_SF_STATUS = 5'd24;
  localparam [4:0] R_SF_TO_CNT = 5'd25;
  localparam [4:0] R_BG = 5'd26;
  localparam [4:0] R_TEL = 5'd27;

  // decoder register within a decoder
  localparam [1:0] DEC_BASE = 2'd0;
  localparam [1:0] DEC_SIZE = 2'd1;
  localparam [1:0] DEC_CTRL = 2'd2;
  localparam [1:0] DEC_DPA_BASE = 2'd3;

  // requests to pd_rcfg
  localparam [1:0] KIND_MAP_CMD = 2'd0;
  localparam [1:0] KIND_COMMIT = 2'd1;
  localparam [1:0] KIND_TBL_READ = 2'd2;

  localparam [3:0] ERR_CHAN_GRAN = 4'd11;
  localparam [2:0] CHAN_GRAN_MAX = 3'd4;

  // fabric-manager interrupt sources
  localparam FM_PROTO_ERR = 0;
  localparam FM_COMMIT_DONE = 1;
  localparam FM_INIT_DONE = 2;
  localparam FM_PORT_READY = 3;
  localparam FM_SNP_TIMEOUT = 4;
  localparam FM_SHARE_DONE = 5;
  localparam FM_RELEASE_DONE = 6;
  localparam FM_UNSHARE_DONE = 7;
  localparam FM_ERRLOG = 8;
  localparam FM_DIRTY_ADD_DONE = 9;
  localparam FM_W = 10;

  localparam [PD_SF_TICK_W-1:0] SF_TICK_RESET = 16'h1000;
  localparam CNT_W = 16;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  // address decode in the setup phase, so the access phase starts from registers
  reg [4:0] reg_sel;
  reg read_only;
  reg write_only;
  reg [PD_SRC_W-1:0] req_sel;
  wire [7:0] offset = apb_paddr[7:0];

  always @(*) begin
    reg_sel    = R_NONE;
    read_only  = 1'b0;
    write_only = 1'b0;
    req_sel    = {1'b0, apb_paddr[9:8]};
    if (apb_paddr[1:0] == 2'b00) begin
      if (apb_paddr[15:8] == 8'h00) begin
        case (offset)
          8'h00:   reg_sel = R_ID;
          8'h04:   reg_sel = R_INSTANCE;
          8'h08:   reg_sel = R_STATUS;
          8'h0C:   reg_sel = R_CTRL;
          8'h10:   reg_sel = R_FM_STATUS;
          8'h14:   reg_sel = R_FM_ENABLE;
          8'h18:   reg_sel = R_FM_MASK;
          8'h1C:   reg_sel = R_PERR_LOG;
          8'h20:   reg_sel = R_PORT_ERR;
          8'h24:   reg_sel = R_EPOCH_CNT0;
          8'h28:   reg_sel = R_EPOCH_CNT1;
          default: reg_sel = R_NONE;
        endcase
        read_only = (reg_sel == R_ID) || (reg_sel == R_INSTANCE) || (reg_sel == R_STATUS) ||
            (reg_sel == R_PERR_LOG) || (reg_sel == R_EPOCH_CNT0) || (reg_sel == R_EPOCH_CNT1);
      end else if (apb_paddr[15:8] == 8'h01) begin
        case (offset)
          8'h00:   reg_sel = R_MAP_CMD;
          8'h04:   reg_sel = R_COMMIT;
          8'h08:   reg_sel = R_RCFG_STATUS;
          8'h10:   reg_sel = R_TBL_ADDR;
          8'h14:   reg_sel = R_TBL_DATA0;
          8'h18:   reg_sel = R_TBL_DATA1;
          default: reg_sel = R_NONE;
        endcase
        read_only = (reg_sel == R_RCFG_STATUS) || (reg_sel == R_TBL_DATA0) ||
            (reg_sel == R_TBL_DATA1);
        write_only = (reg_sel == R_MAP_CMD) || (reg_sel == R_COMMIT);
      end else if (apb_paddr[15:8] == 8'h02) begin
        if (offset == 8'h00) begin
          reg_sel = R_SF_CTRL;
        end else if (offset == 8'h04) begin
          reg_sel = R_SF_STATUS;
        end else if (offset[7:4] == 4'h1) begin
          reg_sel = R_SF_TO_CNT;
        end
        read_only = (reg_sel == R_SF_STATUS);
      end else if (apb_paddr[15:8] == 8'h03) begin
        reg_sel = R_BG;
      end else if (apb_paddr[15:10] == 6'b000001) begin
        reg_sel = R_TEL;
      end else if (apb_paddr[15:10] == 6'b000100) begin
        if (offset[7:6] == 2'b00) begin
          reg_sel = R_DEC;
        end else if ((offset[7:6] == 2'b10) && (offset[5:2] <= 4'd9)) begin
          reg_sel = R_QOS;
        end else if (offset == 8'hC0) begin
          reg_sel = R_HOST_STATUS;
        end else if (offset == 8'hC4) begin
          reg_sel = R_HOST_ENABLE;
        end else if (offset == 8'hC8) begin
          reg_sel = R_HOST_MASK;
        end
      end else if (apb_paddr[15:8] == 8'h14) begin
        req_sel = PD_SRC_BG;
        if ((offset[7:6] == 2'b10) && (offset[5:2] <= 4'd8)) begin
          reg_sel = R_QOS;
        end
      end
    end
  end

  reg [4:0] sel_q;
  reg ro_q;
  reg wo_q;
  reg [PD_SRC_W-1:0] req_q;
  reg [7:2] word_q;
  reg live_q;

  // no transfer completes while the register file is in reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_q <= R_NONE;
      ro_q  <= 1'b0;
      wo_q  <= 1'b0;
    end else if (apb_psel && !apb_penable) begin
      sel_q <= reg_sel;
      ro_q  <= read_only;
      wo_q  <= write_only;
    end
  end

  always @(posedge clk) begin
    if (apb_psel && !apb_penable) begin
      req_q  <= req_sel;
      word_q <= {apb_paddr[9:8], offset[5:2]};
    end
  end

  wire [PD_HOST_W-1:0] host = word_q[7:6];
  wire [3:0] dec_sel = word_q[7:4];
  wire [1:0] dec_reg = word_q[3:2];
  wire [3:0] qos_reg = word_q[5:2];
  wire [PD_HOST_W-1:0] cnt_host = word_q[3:2];

  reg [31:0] value;

  // transfer classification
  wire access = apb_psel & apb_penable;
  wire full_strobe = (apb_pstrb == 4'hf);
  wire cmd_reg = (sel_q == R_MAP_CMD) || (sel_q == R_COMMIT);
  wire rc_slow = (apb_pwrite && cmd_reg && full_strobe) || (!apb_pwrite && (sel_q == R_TBL_DATA0));
  wire fwd_bg = (sel_q == R_BG);
  wire fwd_tel = (sel_q == R_TEL);
  wire slow = rc_slow | fwd_bg | fwd_tel;
  wire bad = (sel_q == R_NONE) || (apb_pwrite && ro_q) || (!apb_pwrite && wo_q) ||
      (apb_pwrite && cmd_reg && !full_strobe);

  wire [QOS_DATA_W-1:0] byte_mask = {
    {5{apb_pstrb[3]}}, {8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}
  };
  wire [QOS_DATA_W-1:0] wbits = apb_pwdata[QOS_DATA_W-1:0] & byte_mask;
  wire [QOS_DATA_W-1:0] merged = (value[QOS_DATA_W-1:0] & ~byte_mask) | wbits;

  // local refusals
  wire [31:0] qos_rdata;
  wire [QOS_DATA_W-1:0] qos_merged;
  wire [3:0] qos_code;
  reg [3:0] local_code;
  reg [3:0] local_index;

  always @(*) begin
    local_code  = 4'd0;
    local_index = 4'd0;
    if (apb_pwrite && (sel_q == R_CTRL) && (rcfg_chan_lock || (merged[2:0] > CHAN_GRAN_MAX))) begin
      local_code = ERR_CHAN_GRAN;
    end else if (apb_pwrite && (sel_q == R_QOS)) begin
      local_code  = qos_code;
      local_index = {1'b0, req_q};
    end
  end

  wire refused = (local_code != 4'd0);
  wire write_ok = live_q & access & apb_pwrite & ~slow & ~bad & ~refused;
  wire read_pop = live_q & access & ~apb_pwrite & (sel_q == R_PERR_LOG);

  reg  slow_done;
  reg  slow_err;

  always @(*) begin
    if (fwd_bg) begin
      slow_done = bg_csr_done;
      slow_err  = bg_csr_err;
    end else if (fwd_tel) begin
      slow_done = tel_csr_done;
      slow_err  = tel_csr_err;
    end else begin
      slow_done = rcfg_rc_done;
      slow_err  = rcfg_rc_err;
    end
  end

  assign apb_pready  = live_q & (slow ? slow_done : 1'b1);
  assign apb_pslverr = apb_pready & (slow ? slow_err : (bad | refused));

  // accepted writes take effect in the next cycle, which takes the register update off the
  // decode and refusal path; the next access phase is two cycles later, so reads see them
  reg wr_q;
  reg [4:0] wr_sel_q;
  reg [7:2] wr_word_q;
  reg [PD_SRC_W-1:0] wr_req_q;
  reg [QOS_DATA_W-1:0] wr_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_q <= 1'b0;
    end else begin
      wr_q <= write_ok;
    end
  end

  always @(posedge clk) begin
    if (write_ok) begin
      wr_sel_q  <= sel_q;
      wr_word_q <= word_q;
      wr_req_q  <= req_q;
      // status registers clear the written ones, the others take the merged value
      if ((sel_q == R_FM_STATUS) || (sel_q == R_PORT_ERR) || (sel_q == R_HOST_STATUS)) begin
        wr_data_q <= wbits;
      end else if (sel_q == R_QOS) begin
        wr_data_q <= qos_merged;
      end else begin
        wr_data_q <= merged;
      end
    end
  end

  wire [PD_HOST_W-1:0] wr_host = wr_word_q[7:6];
  wire [3:0] wr_dec_sel = wr_word_q[7:4];
  wire [1:0] wr_dec_reg = wr_word_q[3:2];
  wire [PD_HOST_W-1:0] wr_cnt_host = wr_word_q[3:2];

  // requests to pd_rcfg
  reg pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q     <= 1'b0;
      csr_rc_req <= 1'b0;
    end else begin
      csr_rc_req <= access & rc_slow & ~pend_q;
      if (access && rc_slow && !pend_q) begin
        pend_q <= 1'b1;
      end else if (rcfg_rc_done) begin
        pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (access && rc_slow && !pend_q) begin
      csr_rc_kind  <= (sel_q == R_MAP_CMD) ? KIND_MAP_CMD :
          ((sel_q == R_COMMIT) ? KIND_COMMIT : KIND_TBL_READ);
      csr_rc_wdata <= apb_pwdata;
    end
  end

  // forwarded accesses start with the access phase, from the setup-phase decode
  wire setup = apb_psel & ~apb_penable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_bg_req  <= 1'b0;
      csr_tel_req <= 1'b0;
    end else begin
      csr_bg_req  <= setup & (reg_sel == R_BG);
      csr_tel_req <= setup & (reg_sel == R_TEL);
    end
  end

  always @(posedge clk) begin
    if (setup) begin
      csr_bg_we     <= apb_pwrite;
      csr_bg_addr   <= apb_paddr[BG_ADDR_W-1:0];
      csr_bg_wdata  <= apb_pwdata;
      csr_bg_strb   <= apb_pstrb;
      csr_tel_we    <= apb_pwrite;
      csr_tel_addr  <= apb_paddr[TEL_ADDR_W-1:0];
      csr_tel_wdata <= apb_pwdata;
      csr_tel_strb  <= apb_pstrb;
    end
  end

  // last refusal
  reg [3:0] last_err_q;
  reg [3:0] last_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_err_q   <= 4'd0;
      last_index_q <= 4'd0;
    end else if (access && rc_slow && rcfg_rc_done && rcfg_rc_err) begin
      last_err_q   <= rcfg_rc_code;
      last_index_q <= rcfg_rc_index;
    end else if (access && !slow && !bad && refused) begin
      last_err_q   <= local_code;
      last_index_q <= local_index;
    end
  end

  // global registers
  reg [FM_W-1:0] fm_status_q;
  reg [FM_W-1:0] fm_enable_q;
  reg [FM_W-1:0] fm_mask_q;
  reg [H-1:0] port_err_q;
  reg [H-1:0] host_status_q;
  reg [H-1:0] host_enable_q;
  reg [H-1:0] host_mask_q;
  reg init_done_q;
  reg [H-1:0] host_ready_q;

  wire [FM_W-1:0] fm_event;
  assign fm_event[FM_PROTO_ERR] = |(hin_perr_vld | hin_perr_lost);
  assign fm_event[FM_COMMIT_DONE] = rcfg_commit_done;
  assign fm_event[FM_INIT_DONE] = rcfg_init_done & ~init_done_q;
  assign fm_event[FM_PORT_READY] = |(host_ready & ~host_ready_q);
  assign fm_event[FM_SNP_TIMEOUT] = sf_to_vld;
  assign fm_event[FM_SHARE_DONE] = rcfg_share_done;
  assign fm_event[FM_RELEASE_DONE] = rcfg_release_done;
  assign fm_event[FM_UNSHARE_DONE] = rcfg_unshare_done;
  assign fm_event[FM_ERRLOG] = bg_fm_event;
  assign fm_event[FM_DIRTY_ADD_DONE] = rcfg_dirty_add_done;

  wire wr_apply_fm_status = wr_q && (wr_sel_q == R_FM_STATUS);
  wire wr_apply_port_err = wr_q && (wr_sel_q == R_PORT_ERR);
  reg [H-1:0] host_clear;
  integer h;

  always @(*) begin
    for (h = 0; h < H; h = h + 1) begin
      host_clear[h] = wr_q && (wr_sel_q == R_HOST_STATUS) && (wr_host == h[PD_HOST_W-1:0]) &&
          wr_data_q[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_status_q   <= {FM_W{1'b0}};
      fm_enable_q   <= {FM_W{1'b0}};
      fm_mask_q     <= {FM_W{1'b0}};
      port_err_q    <= {H{1'b0}};
      host_status_q <= {H{1'b0}};
      host_enable_q <= {H{1'b0}};
      host_mask_q   <= {H{1'b0}};
      init_done_q   <= 1'b0;
      host_ready_q  <= {H{1'b0}};
      csr_chan_gran <= 3'd0;
      csr_sf_tick   <= SF_TICK_RESET;
      csr_tbl_index <= {PD_BLK_W{1'b0}};
      csr_tbl_host  <= {PD_HOST_W{1'b0}};
      csr_tbl_sel   <= 1'b0;
    end else begin
      init_done_q <= rcfg_init_done;
      host_ready_q <= host_ready;
      fm_status_q   <= (fm_status_q & ~(wr_apply_fm_status ? wr_data_q[FM_W-1:0] : {FM_W{1'b0}})) |
          (fm_event & fm_enable_q);
      port_err_q <= (port_err_q & ~(wr_apply_port_err ? wr_data_q[H-1:0] : {H{1'b0}})) |
          hin_perr_vld | hin_perr_lost;
      host_status_q <= (host_status_q & ~host_clear) | (bg_err_event & host_enable_q);
      if (wr_q) begin
        case (wr_sel_q)
          R_CTRL: csr_chan_gran <= wr_data_q[2:0];
          R_FM_ENABLE: fm_enable_q <= wr_data_q[FM_W-1:0];
          R_FM_MASK: fm_mask_q <= wr_data_q[FM_W-1:0];
          R_HOST_ENABLE: host_enable_q[wr_host] <= wr_data_q[0];
          R_HOST_MASK: host_mask_q[wr_host] <= wr_data_q[0];
          R_SF_CTRL: csr_sf_tick <= wr_data_q[PD_SF_TICK_W-1:0];
          R_TBL_ADDR: begin
            csr_tbl_index <= wr_data_q[PD_BLK_W-1:0];
            csr_tbl_host  <= wr_data_q[12+:PD_HOST_W];
            csr_tbl_sel   <= wr_data_q[16];
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign irq_fm   = |(fm_status_q & ~fm_mask_q);
  assign irq_host = host_status_q & ~host_mask_q;

  // snoop time-out counts
  reg [CNT_W-1:0] to_cnt_q[0:H-1];

  always @(posedge clk or negedge rst_n) begin : to_counts
    integer c;
    if (!rst_n) begin
      for (c = 0; c < H; c = c + 1) begin
        to_cnt_q[c] <= {CNT_W{1'b0}};
      end
    end else begin
      for (c = 0; c < H; c = c + 1) begin
        if (wr_q && (wr_sel_q == R_SF_TO_CNT) && (wr_cnt_host == c[PD_HOST_W-1:0])) begin
          to_cnt_q[c] <= {{(CNT_W - 1) {1'b0}}, sf_to_vld & sf_to_hosts[c]};
        end else if (sf_to_vld && sf_to_hosts[c] && (to_cnt_q[c] != CNT_MAX)) begin
          to_cnt_q[c] <= to_cnt_q[c] + 1'b1;
        end
      end
    end
  end

  // shadow decoders
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dec_en    <= {NDEC{1'b0}};
      csr_dec_ways  <= {(NDEC * PD_WAYS_CODE_W) {1'b0}};
      csr_dec_gran  <= {(NDEC * PD_GRAN_W) {1'b0}};
      csr_dec_pos   <= {(NDEC * PD_POS_W) {1'b0}};
      csr_dec_base  <= {(NDEC * PD_HPA_UNIT_W) {1'b0}};
      csr_dec_size  <= {(NDEC * PD_BLK_W) {1'b0}};
      csr_dec_dbase <= {(NDEC * PD_DPA_UNIT_W) {1'b0}};
    end else if (wr_q && (wr_sel_q == R_DEC)) begin
      case (wr_dec_reg)
        DEC_BASE: csr_dec_base[wr_dec_sel*PD_HPA_UNIT_W+:PD_HPA_UNIT_W] <= wr_data_q[23:0];
        DEC_SIZE: csr_dec_size[wr_dec_sel*PD_BLK_W+:PD_BLK_W] <= wr_data_q[10:0];
        DEC_CTRL: begin
          csr_dec_en[wr_dec_sel] <= wr_data_q[0];
          csr_dec_ways[wr_dec_sel*PD_WAYS_CODE_W+:PD_WAYS_CODE_W] <= wr_data_q[6:4];
          csr_dec_gran[wr_dec_sel*PD_GRAN_W+:PD_GRAN_W] <= wr_data_q[10:8];
          csr_dec_pos[wr_dec_sel*PD_POS_W+:PD_POS_W] <= wr_data_q[19:16];
        end
        DEC_DPA_BASE: csr_dec_dbase[wr_dec_sel*PD_DPA_UNIT_W+:PD_DPA_UNIT_W] <= wr_data_q[9:0];
      endcase
    end
  end

  reg [31:0] dec_value;

  always @(*) begin
    dec_value = 32'd0;
    case (dec_reg)
      DEC_BASE:     dec_value[23:0] = csr_dec_base[dec_sel*PD_HPA_UNIT_W+:PD_HPA_UNIT_W];
      DEC_SIZE:     dec_value[10:0] = csr_dec_size[dec_sel*PD_BLK_W+:PD_BLK_W];
      DEC_CTRL: begin
        dec_value[0]     = csr_dec_en[dec_sel];
        dec_value[6:4]   = csr_dec_ways[dec_sel*PD_WAYS_CODE_W+:PD_WAYS_CODE_W];
        dec_value[10:8]  = csr_dec_gran[dec_sel*PD_GRAN_W+:PD_GRAN_W];
        dec_value[19:16] = csr_dec_pos[dec_sel*PD_POS_W+:PD_POS_W];
      end
      DEC_DPA_BASE: dec_value[9:0] = csr_dec_dbase[dec_sel*PD_DPA_UNIT_W+:PD_DPA_UNIT_W];
    endcase
  end

  // quality of service registers
  pd_csr_qos u_qos (
      .clk             (clk),
      .rst_n           (rst_n),
      .qos_req         (req_q),
      .qos_reg         (qos_reg),
      .qos_wdata       (apb_pwdata[QOS_DATA_W-1:0]),
      .qos_strb        (apb_pstrb),
      .qos_rdata       (qos_rdata),
      .qos_merged      (qos_merged),
      .qos_code        (qos_code),
      .qos_wr          (wr_q && (wr_sel_q == R_QOS)),
      .qos_wr_req      (wr_req_q),
      .qos_wr_reg      (wr_word_q[5:2]),
      .qos_wr_data     (wr_data_q),
      .csr_qos_weight  (csr_qos_weight),
      .csr_qos_peak_int(csr_qos_peak_int),
      .csr_qos_peak_tol(csr_qos_peak_tol),
      .csr_qos_sust_int(csr_qos_sust_int),
      .csr_qos_sust_tol(csr_qos_sust_tol),
      .csr_qos_guar_int(csr_qos_guar_int),
      .csr_qos_guar_lim(csr_qos_guar_lim),
      .csr_qos_cap     (csr_qos_cap),
      .csr_qos_park    (csr_qos_park),
      .csr_qos_load_thr(csr_qos_load_thr)
  );

  // protocol error log
  wire [31:0] perr_rdata;

  pd_csr_perr u_perr (
      .clk          (clk),
      .rst_n        (rst_n),
      .hin_perr_vld (hin_perr_vld),
      .hin_perr_kind(hin_perr_kind),
      .hin_perr_tag (hin_perr_tag),
      .hin_perr_lost(hin_perr_lost),
      .log_pop      (read_pop),
      .log_rdata    (perr_rdata)
  );

  // read data
  always @(*) begin
    value = 32'd0;
    case (sel_q)
      R_ID:          value = ID_VALUE;
      R_INSTANCE:    value[1:0] = instance_id;
      R_STATUS: begin
        value[0]    = rcfg_init_done;
        value[1]    = rcfg_commit_busy;
        value[2]    = rcfg_share_busy;
        value[3]    = rcfg_epoch;
        value[7:4]  = host_ready;
        value[11:8] = hin_port_rst;
      end
      R_CTRL:        value[2:0] = csr_chan_gran;
      R_FM_STATUS:   value[FM_W-1:0] = fm_status_q;
      R_FM_ENABLE:   value[FM_W-1:0] = fm_enable_q;
      R_FM_MASK:     value[FM_W-1:0] = fm_mask_q;
      R_PERR_LOG:    value = perr_rdata;
      R_PORT_ERR:    value[H-1:0] = port_err_q;
      R_EPOCH_CNT0:  value[15:0] = rcfg_epoch_cnt0;
      R_EPOCH_CNT1:  value[15:0] = rcfg_epoch_cnt1;
      R_RCFG_STATUS: begin
        value[3:0]   = rcfg_queued;
        value[4]     = rcfg_commit_busy;
        value[5]     = ~rcfg_init_done;
        value[11:8]  = last_err_q;
        value[15:12] = last_index_q;
      end
      R_TBL_ADDR: begin
        value[PD_BLK_W-1:0] = csr_tbl_index;
        value[12+:PD_HOST_W] = csr_tbl_host;
        value[16] = csr_tbl_sel;
      end
      R_TBL_DATA0:   value = rcfg_rc_rdata;
      R_TBL_DATA1:   value[PD_REV_W-33:0] = rcfg_tbl_data1;
      R_DEC:         value = dec_value;
      R_QOS:         value = qos_rdata;
      R_HOST_STATUS: value[0] = host_status_q[host];
      R_HOST_ENABLE: value[0] = host_enable_q[host];
      R_HOST_MASK:   value[0] = host_mask_q[host];
      R_SF_CTRL:     value[PD_SF_TICK_W-1:0] = csr_sf_tick;
      R_SF_STATUS:   value[TRK_CNT_W-1:0] = sf_trk_count;
      R_SF_TO_CNT:   value[CNT_W-1:0] = to_cnt_q[cnt_host];
      R_BG:          value = bg_csr_rdata;
      R_TEL:         value = tel_csr_rdata;
      default:       value = 32'd0;
    endcase
  end

  always @(*) begin
    apb_prdata = 32'd0;
    if (access && !apb_pwrite && !bad) begin
      apb_prdata = value;
    end
  end

endmodule
