module pd_csr (
    input wire clk,
    input wire rst_n,

    // apb4 subordinate
    input  wire        apb_psel,
    input  wire        apb_penable,
    input  wire        apb_pwrite,
    input  wire [15:0] apb_paddr,
    input  wire [31:0] apb_pwdata,
    input  wire [ 3:0] apb_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // pprot is ignored
    input  wire [ 2:0] apb_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg  [31:0] apb_prdata,
    output wire        apb_pready,
    output wire        apb_pslverr,

    // block status and events
    input wire [1:0] instance_id,
    input wire [3:0] host_ready,
    input wire [3:0] hin_port_rst,
    input wire [3:0] hin_perr_vld,
    input wire [4*3-1:0] hin_perr_kind,
    input wire [4*16-1:0] hin_perr_tag,
    input wire [3:0] hin_perr_lost,
    input wire [3:0] bg_err_event,

    // interrupts
    output wire [3:0] irq_host,
    output wire       irq_fm,

    // quality of service settings
    output wire [  5*8-1:0] csr_qos_weight,
    output wire [ 5*16-1:0] csr_qos_peak_int,
    output wire [ 5*24-1:0] csr_qos_peak_tol,
    output wire [ 5*16-1:0] csr_qos_sust_int,
    output wire [ 5*24-1:0] csr_qos_sust_tol,
    output wire [ 5*16-1:0] csr_qos_guar_int,
    output wire [ 5*24-1:0] csr_qos_guar_lim,
    output wire [5*2*9-1:0] csr_qos_cap,
    output wire [5*2*7-1:0] csr_qos_park,
    output wire [4*3*9-1:0] csr_qos_load_thr,

    // shadow decoders, decoder i = host * 4 + d
    output reg [   16-1:0] csr_dec_en,
    output reg [ 16*3-1:0] csr_dec_ways,
    output reg [ 16*3-1:0] csr_dec_gran,
    output reg [ 16*4-1:0] csr_dec_pos,
    output reg [16*24-1:0] csr_dec_base,
    output reg [16*11-1:0] csr_dec_size,
    output reg [16*10-1:0] csr_dec_dbase,
    output reg [      2:0] csr_chan_gran,

    // requests to pd_rcfg
    output reg         csr_rc_req,
    output reg  [ 1:0] csr_rc_kind,
    output reg  [31:0] csr_rc_wdata,
    output reg  [10:0] csr_tbl_index,
    output reg  [ 1:0] csr_tbl_host,
    output reg         csr_tbl_sel,
    input  wire        rcfg_rc_done,
    input  wire        rcfg_rc_err,
    input  wire [ 3:0] rcfg_rc_code,
    input  wire [ 3:0] rcfg_rc_index,
    input  wire [31:0] rcfg_rc_rdata,
    input  wire [20:0] rcfg_tbl_data1,

    // status from pd_rcfg
    input wire        rcfg_init_done,
    input wire        rcfg_commit_busy,
    input wire [ 3:0] rcfg_queued,
    input wire        rcfg_chan_lock,
    input wire        rcfg_commit_done,
    input wire        rcfg_epoch,
    input wire [15:0] rcfg_epoch_cnt0,
    input wire [15:0] rcfg_epoch_cnt1
);

  `include "pd_params.vh"

  localparam [31:0] ID_VALUE = 32'h5044_0001;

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

  // address decode
  wire [7:0] offset = apb_paddr[7:0];
  reg  [4:0] reg_sel;
  reg        read_only;
  reg        write_only;
  reg  [2:0] req_sel;
  reg  [3:0] dec_sel;

  always @(*) begin
    reg_sel    = R_NONE;
    read_only  = 1'b0;
    write_only = 1'b0;
    req_sel    = {1'b0, apb_paddr[9:8]};
    dec_sel    = {apb_paddr[9:8], offset[5:4]};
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

  reg [31:0] value;

  // transfer classification
  wire access = apb_psel & apb_penable;
  wire full_strobe = (apb_pstrb == 4'hf);
  wire cmd_reg = (reg_sel == R_MAP_CMD) || (reg_sel == R_COMMIT);
  wire slow = (apb_pwrite && cmd_reg && full_strobe) || (!apb_pwrite && (reg_sel == R_TBL_DATA0));
  wire bad = (reg_sel == R_NONE) || (apb_pwrite && read_only) || (!apb_pwrite && write_only) ||
      (apb_pwrite && cmd_reg && !full_strobe);

  wire [23:0] byte_mask = {{8{apb_pstrb[2]}}, {8{apb_pstrb[1]}}, {8{apb_pstrb[0]}}};
  wire [23:0] wbits = apb_pwdata[23:0] & byte_mask;
  wire [23:0] merged = (value[23:0] & ~byte_mask) | wbits;

  // local refusals
  wire [31:0] qos_rdata;
  wire [3:0] qos_code;
  reg [3:0] local_code;
  reg [3:0] local_index;

  always @(*) begin
    local_code  = 4'd0;
    local_index = 4'd0;
    if (apb_pwrite && (reg_sel == R_CTRL) && (rcfg_chan_lock || (merged[2:0] > CHAN_GRAN_MAX))) begin
      local_code = ERR_CHAN_GRAN;
    end else if (apb_pwrite && (reg_sel == R_QOS)) begin
      local_code  = qos_code;
      local_index = {1'b0, req_sel};
    end
  end

  wire refused = (local_code != 4'd0);
  wire write_ok = access & apb_pwrite & ~slow & ~bad & ~refused;
  wire read_pop = access & ~apb_pwrite & (reg_sel == R_PERR_LOG);

  assign apb_pready  = slow ? rcfg_rc_done : 1'b1;
  assign apb_pslverr = apb_pready & (slow ? rcfg_rc_err : (bad | refused));

  // requests to pd_rcfg
  reg pend_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q     <= 1'b0;
      csr_rc_req <= 1'b0;
    end else begin
      csr_rc_req <= access & slow & ~pend_q;
      if (access && slow && !pend_q) begin
        pend_q <= 1'b1;
      end else if (rcfg_rc_done) begin
        pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (access && slow && !pend_q) begin
      csr_rc_kind  <= (reg_sel == R_MAP_CMD) ? KIND_MAP_CMD :
          ((reg_sel == R_COMMIT) ? KIND_COMMIT : KIND_TBL_READ);
      csr_rc_wdata <= apb_pwdata;
    end
  end

  // last refusal
  reg [3:0] last_err_q;
  reg [3:0] last_index_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_err_q   <= 4'd0;
      last_index_q <= 4'd0;
    end else if (access && slow && rcfg_rc_done && rcfg_rc_err) begin
      last_err_q   <= rcfg_rc_code;
      last_index_q <= rcfg_rc_index;
    end else if (access && !slow && !bad && refused) begin
      last_err_q   <= local_code;
      last_index_q <= local_index;
    end
  end

  // global registers
  reg  [3:0] fm_status_q;
  reg  [3:0] fm_enable_q;
  reg  [3:0] fm_mask_q;
  reg  [3:0] port_err_q;
  reg  [3:0] host_status_q;
  reg  [3:0] host_enable_q;
  reg  [3:0] host_mask_q;
  reg        init_done_q;
  reg  [3:0] host_ready_q;

  wire [3:0] fm_event;
  assign fm_event[FM_PROTO_ERR]   = |(hin_perr_vld | hin_perr_lost);
  assign fm_event[FM_COMMIT_DONE] = rcfg_commit_done;
  assign fm_event[FM_INIT_DONE]   = rcfg_init_done & ~init_done_q;
  assign fm_event[FM_PORT_READY]  = |(host_ready & ~host_ready_q);

  wire [1:0] host = apb_paddr[9:8];
  wire write_fm_status = write_ok && (reg_sel == R_FM_STATUS);
  wire write_port_err = write_ok && (reg_sel == R_PORT_ERR);
  wire write_host_status = write_ok && (reg_sel == R_HOST_STATUS);
  reg [3:0] host_clear;
  integer h;

  always @(*) begin
    for (h = 0; h < PD_HOSTS; h = h + 1) begin
      host_clear[h] = write_host_status && (host == h[1:0]) && wbits[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fm_status_q   <= 4'd0;
      fm_enable_q   <= 4'd0;
      fm_mask_q     <= 4'd0;
      port_err_q    <= 4'd0;
      host_status_q <= 4'd0;
      host_enable_q <= 4'd0;
      host_mask_q   <= 4'd0;
      init_done_q   <= 1'b0;
      host_ready_q  <= 4'd0;
      csr_chan_gran <= 3'd0;
      csr_tbl_index <= 11'd0;
      csr_tbl_host  <= 2'd0;
      csr_tbl_sel   <= 1'b0;
    end else begin
      init_done_q <= rcfg_init_done;
      host_ready_q <= host_ready;
      fm_status_q   <= (fm_status_q & ~(write_fm_status ? wbits[3:0] : 4'd0)) |
          (fm_event & fm_enable_q);
      port_err_q <= (port_err_q & ~(write_port_err ? wbits[3:0] : 4'd0)) | hin_perr_vld | hin_perr_lost;
      host_status_q <= (host_status_q & ~host_clear) | (bg_err_event & host_enable_q);
      if (write_ok) begin
        case (reg_sel)
          R_CTRL: csr_chan_gran <= merged[2:0];
          R_FM_ENABLE: fm_enable_q <= merged[3:0];
          R_FM_MASK: fm_mask_q <= merged[3:0];
          R_HOST_ENABLE: host_enable_q[host] <= merged[0];
          R_HOST_MASK: host_mask_q[host] <= merged[0];
          R_TBL_ADDR: begin
            csr_tbl_index <= merged[10:0];
            csr_tbl_host  <= merged[13:12];
            csr_tbl_sel   <= merged[16];
          end
          default: begin
          end
        endcase
      end
    end
  end

  assign irq_fm   = |(fm_status_q & ~fm_mask_q);
  assign irq_host = host_status_q & ~host_mask_q;

  // shadow decoders
  wire [1:0] dec_reg = offset[3:2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_dec_en    <= {16{1'b0}};
      csr_dec_ways  <= {16 * 3{1'b0}};
      csr_dec_gran  <= {16 * 3{1'b0}};
      csr_dec_pos   <= {16 * 4{1'b0}};
      csr_dec_base  <= {16 * 24{1'b0}};
      csr_dec_size  <= {16 * 11{1'b0}};
      csr_dec_dbase <= {16 * 10{1'b0}};
    end else if (write_ok && (reg_sel == R_DEC)) begin
      case (dec_reg)
        DEC_BASE:     csr_dec_base[dec_sel*24+:24] <= merged[23:0];
        DEC_SIZE:     csr_dec_size[dec_sel*11+:11] <= merged[10:0];
        DEC_CTRL: begin
          csr_dec_en[dec_sel]        <= merged[0];
          csr_dec_ways[dec_sel*3+:3] <= merged[6:4];
          csr_dec_gran[dec_sel*3+:3] <= merged[10:8];
          csr_dec_pos[dec_sel*4+:4]  <= merged[19:16];
        end
        DEC_DPA_BASE: csr_dec_dbase[dec_sel*10+:10] <= merged[9:0];
      endcase
    end
  end

  reg [31:0] dec_value;

  always @(*) begin
    dec_value = 32'd0;
    case (dec_reg)
      DEC_BASE:     dec_value[23:0] = csr_dec_base[dec_sel*24+:24];
      DEC_SIZE:     dec_value[10:0] = csr_dec_size[dec_sel*11+:11];
      DEC_CTRL: begin
        dec_value[0]     = csr_dec_en[dec_sel];
        dec_value[6:4]   = csr_dec_ways[dec_sel*3+:3];
        dec_value[10:8]  = csr_dec_gran[dec_sel*3+:3];
        dec_value[19:16] = csr_dec_pos[dec_sel*4+:4];
      end
      DEC_DPA_BASE: dec_value[9:0] = csr_dec_dbase[dec_sel*10+:10];
    endcase
  end

  // quality of service registers
  pd_csr_qos u_qos (
      .clk             (clk),
      .rst_n           (rst_n),
      .qos_wr          (write_ok && (reg_sel == R_QOS)),
      .qos_req         (req_sel),
      .qos_reg         (offset[5:2]),
      .qos_wdata       (apb_pwdata[28:0]),
      .qos_strb        (apb_pstrb),
      .qos_rdata       (qos_rdata),
      .qos_code        (qos_code),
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
    case (reg_sel)
      R_ID:          value = ID_VALUE;
      R_INSTANCE:    value[1:0] = instance_id;
      R_STATUS: begin
        value[0]    = rcfg_init_done;
        value[1]    = rcfg_commit_busy;
        value[3]    = rcfg_epoch;
        value[7:4]  = host_ready;
        value[11:8] = hin_port_rst;
      end
      R_CTRL:        value[2:0] = csr_chan_gran;
      R_FM_STATUS:   value[3:0] = fm_status_q;
      R_FM_ENABLE:   value[3:0] = fm_enable_q;
      R_FM_MASK:     value[3:0] = fm_mask_q;
      R_PERR_LOG:    value = perr_rdata;
      R_PORT_ERR:    value[3:0] = port_err_q;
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
        value[10:0]  = csr_tbl_index;
        value[13:12] = csr_tbl_host;
        value[16]    = csr_tbl_sel;
      end
      R_TBL_DATA0:   value = rcfg_rc_rdata;
      R_TBL_DATA1:   value[20:0] = rcfg_tbl_data1;
      R_DEC:         value = dec_value;
      R_QOS:         value = qos_rdata;
      R_HOST_STATUS: value[0] = host_status_q[host];
      R_HOST_ENABLE: value[0] = host_enable_q[host];
      R_HOST_MASK:   value[0] = host_mask_q[host];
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
