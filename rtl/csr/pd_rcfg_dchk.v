module pd_rcfg_dchk (
    clk,
    rst_n,
    csr_dec_en,
    csr_dec_ways,
    csr_dec_gran,
    csr_dec_pos,
    csr_dec_base,
    csr_dec_size,
    csr_dec_dbase,
    chk_start,
    chk_done,
    chk_fail,
    chk_code,
    chk_index,
    dcfg_load,
    dcfg_next,
    rcfg_dcfg
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam NDEC = PD_HOSTS * PD_DECS;
  localparam LIM_W = PD_HPA_UNIT_W + 1;
  localparam DLIM_W = PD_DPA_UNIT_W + 2;
  localparam SIZE_W = PD_BLK_W;
  localparam SW_W = SIZE_W + 5;

  input wire clk;
  input wire rst_n;

  // shadow decoders, decoder i = host * 4 + d
  input wire [NDEC-1:0] csr_dec_en;
  input wire [NDEC*PD_WAYS_CODE_W-1:0] csr_dec_ways;
  input wire [NDEC*PD_GRAN_W-1:0] csr_dec_gran;
  input wire [NDEC*PD_POS_W-1:0] csr_dec_pos;
  input wire [NDEC*PD_HPA_UNIT_W-1:0] csr_dec_base;
  input wire [NDEC*SIZE_W-1:0] csr_dec_size;
  input wire [NDEC*PD_DPA_UNIT_W-1:0] csr_dec_dbase;

  // check and load
  input wire chk_start;
  output reg chk_done;
  output reg chk_fail;
  output reg [PD_RC_CODE_W-1:0] chk_code;
  output reg [PD_RC_INDEX_W-1:0] chk_index;
  input wire dcfg_load;

  output reg [NDEC*PD_DCFG_W-1:0] dcfg_next;
  output reg [NDEC*PD_DCFG_W-1:0] rcfg_dcfg;

  localparam [3:0] ERR_FIELD = 4'd8;
  localparam [3:0] ERR_OVERLAP = 4'd9;
  localparam [3:0] ERR_BEYOND = 4'd10;

  localparam [LIM_W-1:0] HPA_TOP = {1'b1, {PD_HPA_UNIT_W{1'b0}}};
  localparam [DLIM_W-1:0] POOL_TOP = 12'd1024;

  // step counter
  reg       run_q;
  reg [4:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      step_q <= 5'd0;
    end else if (chk_start) begin
      run_q  <= 1'b1;
      step_q <= 5'd0;
    end else if (run_q) begin
      run_q  <= (step_q != NDEC - 1);
      step_q <= step_q + 5'd1;
    end
  end

  // stage a: field checks and size times ways
  wire [       3:0] sel = step_q[3:0];
  wire              sel_en = csr_dec_en[sel];
  wire [       2:0] sel_ways = csr_dec_ways[sel*3+:3];
  wire [       2:0] sel_gran = csr_dec_gran[sel*3+:3];
  wire [       3:0] sel_pos = csr_dec_pos[sel*4+:4];
  wire [SIZE_W-1:0] sel_size = csr_dec_size[sel*SIZE_W+:SIZE_W];

  reg  [       3:0] ways_val;
  reg  [       1:0] ways_shift;
  reg               ways_three;

  always @(*) begin
    ways_three = 1'b0;
    case (sel_ways)
      PD_WAYS_1: begin
        ways_val   = 4'd1;
        ways_shift = 2'd0;
      end
      PD_WAYS_2: begin
        ways_val   = 4'd2;
        ways_shift = 2'd1;
      end
      PD_WAYS_4: begin
        ways_val   = 4'd4;
        ways_shift = 2'd2;
      end
      PD_WAYS_8: begin
        ways_val   = 4'd8;
        ways_shift = 2'd3;
      end
      PD_WAYS_3: begin
        ways_val   = 4'd3;
        ways_shift = 2'd0;
        ways_three = 1'b1;
      end
      PD_WAYS_6: begin
        ways_val   = 4'd6;
        ways_shift = 2'd1;
        ways_three = 1'b1;
      end
      PD_WAYS_12: begin
        ways_val   = 4'd12;
        ways_shift = 2'd2;
        ways_three = 1'b1;
      end
      default: begin
        ways_val   = 4'd0;
        ways_shift = 2'd0;
      end
    endcase
  end

  wire field_bad = (sel_size == {SIZE_W{1'b0}}) | (sel_ways > PD_WAYS_12) | (sel_gran > 3'd6) |
      (sel_pos >= ways_val);
  wire [SIZE_W+1:0] size_three = {2'b00, sel_size} + {1'b0, sel_size, 1'b0};
  wire [SIZE_W+1:0] size_base = ways_three ? size_three : {2'b00, sel_size};
  wire [SW_W-1:0] size_ways = {3'b000, size_base} << ways_shift;

  reg vld_s1;
  reg [3:0] idx_s1;
  reg en_s1;
  reg bad_s1;
  reg [SW_W-1:0] sw_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= run_q;
    end
  end

  always @(posedge clk) begin
    idx_s1 <= sel;
    en_s1  <= sel_en;
    bad_s1 <= field_bad;
    sw_s1  <= size_ways;
  end

  // stage b: limits
  wire [PD_HPA_UNIT_W-1:0] base_s1 = csr_dec_base[idx_s1*PD_HPA_UNIT_W+:PD_HPA_UNIT_W];
  wire [PD_DPA_UNIT_W-1:0] dbase_s1 = csr_dec_dbase[idx_s1*PD_DPA_UNIT_W+:PD_DPA_UNIT_W];
  wire [       SIZE_W-1:0] size_s1 = csr_dec_size[idx_s1*SIZE_W+:SIZE_W];

  reg                      vld_s2;
  reg  [              3:0] idx_s2;
  reg                      en_s2;
  reg                      bad_s2;
  reg  [        LIM_W-1:0] lim_s2;
  reg  [       DLIM_W-1:0] dlim_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
    end
  end

  always @(posedge clk) begin
    idx_s2  <= idx_s1;
    en_s2   <= en_s1;
    bad_s2  <= bad_s1;
    lim_s2  <= {1'b0, base_s1} + {{(LIM_W - SW_W) {1'b0}}, sw_s1};
    dlim_s2 <= {2'b00, dbase_s1} + {1'b0, size_s1};
  end

  // stage c: range and the limit store
  reg [ LIM_W-1:0] lim_q [0:NDEC-1];
  reg [DLIM_W-1:0] dlim_q[0:NDEC-1];

  always @(posedge clk) begin
    if (vld_s2) begin
      lim_q[idx_s2]  <= lim_s2;
      dlim_q[idx_s2] <= dlim_s2;
    end
  end

  wire       beyond_s2 = (lim_s2 > HPA_TOP) | (dlim_s2 > POOL_TOP);

  reg        vld_s3;
  reg  [3:0] idx_s3;
  reg        en_s3;
  reg  [3:0] code_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s3 <= 1'b0;
    end else begin
      vld_s3 <= vld_s2;
    end
  end

  always @(posedge clk) begin
    idx_s3 <= idx_s2;
    en_s3  <= en_s2;
    if (!en_s2) begin
      code_s3 <= 4'd0;
    end else if (bad_s2) begin
      code_s3 <= ERR_FIELD;
    end else if (beyond_s2) begin
      code_s3 <= ERR_BEYOND;
    end else begin
      code_s3 <= 4'd0;
    end
  end

  // stage d: overlap with the lower decoders of the same host
  wire [1:0] host_s3 = idx_s3[3:2];
  wire [1:0] dnum_s3 = idx_s3[1:0];
  wire [PD_HPA_UNIT_W-1:0] base_s3 = csr_dec_base[idx_s3*PD_HPA_UNIT_W+:PD_HPA_UNIT_W];
  wire [PD_DPA_UNIT_W-1:0] dbase_s3 = csr_dec_dbase[idx_s3*PD_DPA_UNIT_W+:PD_DPA_UNIT_W];
  wire [LIM_W-1:0] lim_s3 = lim_q[idx_s3];
  wire [DLIM_W-1:0] dlim_s3 = dlim_q[idx_s3];

  reg [2:0] overlap;
  integer k;

  always @(*) begin
    for (k = 0; k < 3; k = k + 1) begin
      overlap[k] = en_s3 && (k < dnum_s3) && csr_dec_en[{host_s3, k[1:0]}] &&
          ((({1'b0, csr_dec_base[{host_s3, k[1:0]}*PD_HPA_UNIT_W+:PD_HPA_UNIT_W]} < lim_s3) &&
            ({1'b0, base_s3} < lim_q[{host_s3, k[1:0]}])) ||
           (({2'b00, csr_dec_dbase[{host_s3, k[1:0]}*PD_DPA_UNIT_W+:PD_DPA_UNIT_W]} < dlim_s3) &&
            ({2'b00, dbase_s3} < dlim_q[{host_s3, k[1:0]}])));
    end
  end

  wire [3:0] code_s4 = (code_s3 != 4'd0) ? code_s3 : ((|overlap) ? ERR_OVERLAP : 4'd0);

  // first failing decoder in index order
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_done  <= 1'b0;
      chk_fail  <= 1'b0;
      chk_code  <= 4'd0;
      chk_index <= 4'd0;
    end else if (chk_start) begin
      chk_done  <= 1'b0;
      chk_fail  <= 1'b0;
      chk_code  <= 4'd0;
      chk_index <= 4'd0;
    end else if (vld_s3) begin
      if (idx_s3 == NDEC - 1) begin
        chk_done <= 1'b1;
      end
      if (!chk_fail && (code_s4 != 4'd0)) begin
        chk_fail  <= 1'b1;
        chk_code  <= code_s4;
        chk_index <= idx_s3;
      end
    end
  end

  // settings the commit would load, and the active settings
  integer i;

  always @(*) begin
    for (i = 0; i < NDEC; i = i + 1) begin
      dcfg_next[i*PD_DCFG_W+:PD_DCFG_W] = {
        dlim_q[i][PD_DPA_UNIT_W:0],
        csr_dec_dbase[i*PD_DPA_UNIT_W+:PD_DPA_UNIT_W],
        lim_q[i][PD_HPA_UNIT_W-1:0],
        csr_dec_base[i*PD_HPA_UNIT_W+:PD_HPA_UNIT_W],
        csr_dec_pos[i*PD_POS_W+:PD_POS_W],
        csr_dec_gran[i*PD_GRAN_W+:PD_GRAN_W],
        csr_dec_ways[i*PD_WAYS_CODE_W+:PD_WAYS_CODE_W],
        csr_dec_en[i]
      };
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcfg_dcfg <= {(NDEC * PD_DCFG_W) {1'b0}};
    end else if (dcfg_load) begin
      rcfg_dcfg <= dcfg_next;
    end
  end

endmodule
