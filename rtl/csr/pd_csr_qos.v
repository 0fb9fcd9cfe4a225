module pd_csr_qos (
    clk,
    rst_n,
    qos_req,
    qos_reg,
    qos_wdata,
    qos_strb,
    qos_rdata,
    qos_merged,
    qos_code,
    qos_wr,
    qos_wr_req,
    qos_wr_reg,
    qos_wr_data,
    csr_qos_weight,
    csr_qos_peak_int,
    csr_qos_peak_tol,
    csr_qos_sust_int,
    csr_qos_sust_tol,
    csr_qos_guar_int,
    csr_qos_guar_lim,
    csr_qos_cap,
    csr_qos_park,
    csr_qos_load_thr
);

  `include "pd_params.vh"

  localparam R = PD_REQS;
  localparam PARK_W = PD_QOS_PARK_CNT_W;
  localparam SUM_W = PD_CAP_W + 3;
  localparam DATA_W = PD_QOS_DATA_W;

  input wire clk;
  input wire rst_n;

  // addressed register in the access phase: requester 0 to 4, register 0 (QOS_WEIGHT) to 9
  // (QOS_LOAD_THR)
  input wire [PD_SRC_W-1:0] qos_req;
  input wire [PD_QOS_REG_W-1:0] qos_reg;
  input wire [DATA_W-1:0] qos_wdata;
  input wire [PD_APB_STRB_W-1:0] qos_strb;
  output reg [PD_APB_DATA_W-1:0] qos_rdata;
  output wire [DATA_W-1:0] qos_merged;
  output reg [PD_RC_CODE_W-1:0] qos_code;

  // accepted write, one cycle after its access phase
  input wire qos_wr;
  input wire [PD_SRC_W-1:0] qos_wr_req;
  input wire [PD_QOS_REG_W-1:0] qos_wr_reg;
  input wire [DATA_W-1:0] qos_wr_data;

  output wire [R*PD_QOS_WEIGHT_W-1:0] csr_qos_weight;
  output wire [R*PD_QOS_INT_W-1:0] csr_qos_peak_int;
  output wire [R*PD_QOS_TOL_W-1:0] csr_qos_peak_tol;
  output wire [R*PD_QOS_INT_W-1:0] csr_qos_sust_int;
  output wire [R*PD_QOS_TOL_W-1:0] csr_qos_sust_tol;
  output wire [R*PD_QOS_INT_W-1:0] csr_qos_guar_int;
  output wire [R*PD_QOS_TOL_W-1:0] csr_qos_guar_lim;
  output wire [R*PD_CHANS*PD_CAP_W-1:0] csr_qos_cap;
  output wire [R*PD_CHANS*PARK_W-1:0] csr_qos_park;
  output wire [PD_HOSTS*PD_LOAD_THRS*PD_CAP_W-1:0] csr_qos_load_thr;

  localparam [3:0] REG_WEIGHT = 4'd0;
  localparam [3:0] REG_PEAK_INT = 4'd1;
  localparam [3:0] REG_PEAK_TOL = 4'd2;
  localparam [3:0] REG_SUST_INT = 4'd3;
  localparam [3:0] REG_SUST_TOL = 4'd4;
  localparam [3:0] REG_GUAR_INT = 4'd5;
  localparam [3:0] REG_GUAR_LIM = 4'd6;
  localparam [3:0] REG_CAP = 4'd7;
  localparam [3:0] REG_PARK = 4'd8;
  localparam [3:0] REG_LOAD_THR = 4'd9;

  localparam [3:0] ERR_CAP_SUM = 4'd12;
  localparam [3:0] ERR_PARK_SUM = 4'd13;
  localparam [3:0] ERR_WEIGHT = 4'd14;

  localparam [SUM_W-1:0] CAP_LIMIT = PD_CAP_TOTAL;
  localparam [SUM_W-1:0] PARK_LIMIT = PD_PARK_DEPTH;

  // reset values, host requesters then the background requester
  localparam [PD_CAP_W-1:0] HOST_CAP = 9'd48;
  localparam [PARK_W-1:0] HOST_PARK = 7'd14;
  localparam [PD_CAP_W-1:0] BG_CAP = 9'd64;
  localparam [PARK_W-1:0] BG_PARK = 7'd8;
  localparam [PD_CAP_W-1:0] THR1 = 9'd24;
  localparam [PD_CAP_W-1:0] THR2 = 9'd48;
  localparam [PD_CAP_W-1:0] THR3 = 9'd72;

  reg [7:0] weight_q[0:R-1];
  reg [15:0] peak_int_q[0:R-1];
  reg [23:0] peak_tol_q[0:R-1];
  reg [15:0] sust_int_q[0:R-1];
  reg [23:0] sust_tol_q[0:R-1];
  reg [15:0] guar_int_q[0:R-1];
  reg [23:0] guar_lim_q[0:R-1];
  reg [PD_CAP_W-1:0] cap0_q[0:R-1];
  reg [PD_CAP_W-1:0] cap1_q[0:R-1];
  reg [PARK_W-1:0] park0_q[0:R-1];
  reg [PARK_W-1:0] park1_q[0:R-1];
  reg [PD_CAP_W-1:0] thr1_q[0:PD_HOSTS-1];
  reg [PD_CAP_W-1:0] thr2_q[0:PD_HOSTS-1];
  reg [PD_CAP_W-1:0] thr3_q[0:PD_HOSTS-1];

  // register image of the addressed register
  wire [1:0] host_sel = qos_req[1:0];
  wire is_host = (qos_req != PD_SRC_BG);

  always @(*) begin
    qos_rdata = 32'd0;
    case (qos_reg)
      REG_WEIGHT:   qos_rdata[7:0] = weight_q[qos_req];
      REG_PEAK_INT: qos_rdata[15:0] = peak_int_q[qos_req];
      REG_PEAK_TOL: qos_rdata[23:0] = peak_tol_q[qos_req];
      REG_SUST_INT: qos_rdata[15:0] = sust_int_q[qos_req];
      REG_SUST_TOL: qos_rdata[23:0] = sust_tol_q[qos_req];
      REG_GUAR_INT: qos_rdata[15:0] = guar_int_q[qos_req];
      REG_GUAR_LIM: qos_rdata[23:0] = guar_lim_q[qos_req];
      REG_CAP: begin
        qos_rdata[8:0]   = cap0_q[qos_req];
        qos_rdata[24:16] = cap1_q[qos_req];
      end
      REG_PARK: begin
        qos_rdata[6:0]   = park0_q[qos_req];
        qos_rdata[22:16] = park1_q[qos_req];
      end
      REG_LOAD_THR: begin
        if (is_host) begin
          qos_rdata[8:0]   = thr1_q[host_sel];
          qos_rdata[18:10] = thr2_q[host_sel];
          qos_rdata[28:20] = thr3_q[host_sel];
        end
      end
      default: begin
      end
    endcase
  end

  wire [DATA_W-1:0] byte_mask = {
    {5{qos_strb[3]}}, {8{qos_strb[2]}}, {8{qos_strb[1]}}, {8{qos_strb[0]}}
  };
  wire [DATA_W-1:0] merged = (qos_rdata[DATA_W-1:0] & ~byte_mask) | (qos_wdata & byte_mask);

  assign qos_merged = merged;

  // next values of the caps and quotas, so the sums below always match the registers
  reg [PD_CAP_W-1:0] cap0_d [0:R-1];
  reg [PD_CAP_W-1:0] cap1_d [0:R-1];
  reg [  PARK_W-1:0] park0_d[0:R-1];
  reg [  PARK_W-1:0] park1_d[0:R-1];

  always @(*) begin : next_limits
    integer r;
    for (r = 0; r < R; r = r + 1) begin
      cap0_d[r]  = cap0_q[r];
      cap1_d[r]  = cap1_q[r];
      park0_d[r] = park0_q[r];
      park1_d[r] = park1_q[r];
      if (qos_wr && (qos_wr_req == r[PD_SRC_W-1:0]) && (qos_wr_reg == REG_CAP)) begin
        cap0_d[r] = qos_wr_data[8:0];
        cap1_d[r] = qos_wr_data[24:16];
      end
      if (qos_wr && (qos_wr_req == r[PD_SRC_W-1:0]) && (qos_wr_reg == REG_PARK)) begin
        park0_d[r] = qos_wr_data[6:0];
        park1_d[r] = qos_wr_data[22:16];
      end
    end
  end

  // sums of the other requesters, registered from the next values
  reg [SUM_W-1:0] cap0_other_q[0:R-1];
  reg [SUM_W-1:0] cap1_other_q[0:R-1];
  reg [SUM_W-1:0] park0_other_q[0:R-1];
  reg [SUM_W-1:0] park1_other_q[0:R-1];
  reg [SUM_W-1:0] cap0_other[0:R-1];
  reg [SUM_W-1:0] cap1_other[0:R-1];
  reg [SUM_W-1:0] park0_other[0:R-1];
  reg [SUM_W-1:0] park1_other[0:R-1];
  integer o;

  always @(*) begin : other_sums
    integer r;
    for (r = 0; r < R; r = r + 1) begin
      cap0_other[r]  = {SUM_W{1'b0}};
      cap1_other[r]  = {SUM_W{1'b0}};
      park0_other[r] = {SUM_W{1'b0}};
      park1_other[r] = {SUM_W{1'b0}};
      for (o = 0; o < R; o = o + 1) begin
        if (o != r) begin
          cap0_other[r]  = cap0_other[r] + {3'b000, cap0_d[o]};
          cap1_other[r]  = cap1_other[r] + {3'b000, cap1_d[o]};
          park0_other[r] = park0_other[r] + {5'b00000, park0_d[o]};
          park1_other[r] = park1_other[r] + {5'b00000, park1_d[o]};
        end
      end
    end
  end

  always @(posedge clk) begin : other_sums_reg
    integer r;
    for (r = 0; r < R; r = r + 1) begin
      cap0_other_q[r]  <= cap0_other[r];
      cap1_other_q[r]  <= cap1_other[r];
      park0_other_q[r] <= park0_other[r];
      park1_other_q[r] <= park1_other[r];
    end
  end

  // refusals
  wire [SUM_W-1:0] cap0_new = cap0_other_q[qos_req] + {3'b000, merged[8:0]};
  wire [SUM_W-1:0] cap1_new = cap1_other_q[qos_req] + {3'b000, merged[24:16]};
  wire [SUM_W-1:0] park0_new = park0_other_q[qos_req] + {5'b00000, merged[6:0]};
  wire [SUM_W-1:0] park1_new = park1_other_q[qos_req] + {5'b00000, merged[22:16]};

  always @(*) begin
    qos_code = 4'd0;
    if ((qos_reg == REG_WEIGHT) && (merged[7:0] == 8'd0)) begin
      qos_code = ERR_WEIGHT;
    end else if ((qos_reg == REG_CAP) && ((cap0_new > CAP_LIMIT) || (cap1_new > CAP_LIMIT))) begin
      qos_code = ERR_CAP_SUM;
    end else if ((qos_reg == REG_PARK) &&
                 ((park0_new > PARK_LIMIT) || (park1_new > PARK_LIMIT))) begin
      qos_code = ERR_PARK_SUM;
    end
  end

  wire wr_host = (qos_wr_req != PD_SRC_BG);

  // registers
  always @(posedge clk or negedge rst_n) begin : qos_regs
    integer r;
    if (!rst_n) begin
      for (r = 0; r < R; r = r + 1) begin
        weight_q[r]   <= 8'd1;
        peak_int_q[r] <= 16'd0;
        peak_tol_q[r] <= 24'd0;
        sust_int_q[r] <= 16'd0;
        sust_tol_q[r] <= 24'd0;
        guar_int_q[r] <= 16'd0;
        guar_lim_q[r] <= 24'd0;
        cap0_q[r]     <= (r == R - 1) ? BG_CAP : HOST_CAP;
        cap1_q[r]     <= (r == R - 1) ? BG_CAP : HOST_CAP;
        park0_q[r]    <= (r == R - 1) ? BG_PARK : HOST_PARK;
        park1_q[r]    <= (r == R - 1) ? BG_PARK : HOST_PARK;
      end
      for (r = 0; r < PD_HOSTS; r = r + 1) begin
        thr1_q[r] <= THR1;
        thr2_q[r] <= THR2;
        thr3_q[r] <= THR3;
      end
    end else if (qos_wr) begin
      case (qos_wr_reg)
        REG_WEIGHT:   weight_q[qos_wr_req] <= qos_wr_data[7:0];
        REG_PEAK_INT: peak_int_q[qos_wr_req] <= qos_wr_data[15:0];
        REG_PEAK_TOL: peak_tol_q[qos_wr_req] <= qos_wr_data[23:0];
        REG_SUST_INT: sust_int_q[qos_wr_req] <= qos_wr_data[15:0];
        REG_SUST_TOL: sust_tol_q[qos_wr_req] <= qos_wr_data[23:0];
        REG_GUAR_INT: guar_int_q[qos_wr_req] <= qos_wr_data[15:0];
        REG_GUAR_LIM: guar_lim_q[qos_wr_req] <= qos_wr_data[23:0];
        REG_CAP: begin
          cap0_q[qos_wr_req] <= qos_wr_data[8:0];
          cap1_q[qos_wr_req] <= qos_wr_data[24:16];
        end
        REG_PARK: begin
          park0_q[qos_wr_req] <= qos_wr_data[6:0];
          park1_q[qos_wr_req] <= qos_wr_data[22:16];
        end
        REG_LOAD_THR: begin
          if (wr_host) begin
            thr1_q[qos_wr_req[PD_HOST_W-1:0]] <= qos_wr_data[8:0];
            thr2_q[qos_wr_req[PD_HOST_W-1:0]] <= qos_wr_data[18:10];
            thr3_q[qos_wr_req[PD_HOST_W-1:0]] <= qos_wr_data[28:20];
          end
        end
        default: begin
        end
      endcase
    end
  end

  // flat vectors to pd_qos; a write shows on them in its own cycle, as if the register had
  // been written at the end of the access phase, so the settings take effect no later than
  // before the write path was registered
  genvar g;

  generate
    for (g = 0; g < R; g = g + 1) begin : g_req
      localparam [PD_SRC_W-1:0] REQ_ID = g;
      wire hit = qos_wr && (qos_wr_req == REQ_ID);

      assign csr_qos_weight[g*8+:8] = (hit && (qos_wr_reg == REG_WEIGHT)) ?
          qos_wr_data[7:0] : weight_q[g];
      assign csr_qos_peak_int[g*16+:16] = (hit && (qos_wr_reg == REG_PEAK_INT)) ?
          qos_wr_data[15:0] : peak_int_q[g];
      assign csr_qos_peak_tol[g*24+:24] = (hit && (qos_wr_reg == REG_PEAK_TOL)) ?
          qos_wr_data[23:0] : peak_tol_q[g];
      assign csr_qos_sust_int[g*16+:16] = (hit && (qos_wr_reg == REG_SUST_INT)) ?
          qos_wr_data[15:0] : sust_int_q[g];
      assign csr_qos_sust_tol[g*24+:24] = (hit && (qos_wr_reg == REG_SUST_TOL)) ?
          qos_wr_data[23:0] : sust_tol_q[g];
      assign csr_qos_guar_int[g*16+:16] = (hit && (qos_wr_reg == REG_GUAR_INT)) ?
          qos_wr_data[15:0] : guar_int_q[g];
      assign csr_qos_guar_lim[g*24+:24] = (hit && (qos_wr_reg == REG_GUAR_LIM)) ?
          qos_wr_data[23:0] : guar_lim_q[g];
      assign csr_qos_cap[(g*2+0)*PD_CAP_W+:PD_CAP_W] = cap0_d[g];
      assign csr_qos_cap[(g*2+1)*PD_CAP_W+:PD_CAP_W] = cap1_d[g];
      assign csr_qos_park[(g*2+0)*PARK_W+:PARK_W] = park0_d[g];
      assign csr_qos_park[(g*2+1)*PARK_W+:PARK_W] = park1_d[g];
    end
    for (g = 0; g < PD_HOSTS; g = g + 1) begin : g_host
      localparam [PD_SRC_W-1:0] HOST_ID = g;
      wire hit = qos_wr && (qos_wr_req == HOST_ID) && (qos_wr_reg == REG_LOAD_THR);

      assign csr_qos_load_thr[(g*3+0)*PD_CAP_W+:PD_CAP_W] = hit ? qos_wr_data[8:0] : thr1_q[g];
      assign csr_qos_load_thr[(g*3+1)*PD_CAP_W+:PD_CAP_W] = hit ? qos_wr_data[18:10] : thr2_q[g];
      assign csr_qos_load_thr[(g*3+2)*PD_CAP_W+:PD_CAP_W] = hit ? qos_wr_data[28:20] : thr3_q[g];
    end
  endgenerate

endmodule
