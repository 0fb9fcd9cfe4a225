module pd_dec_rev (
    clk,
    rst_n,
    rcfg_dcfg,
    sf_xlt_vld,
    sf_xlt_host,
    sf_xlt_dpa_line,
    dec_xlt_vld,
    dec_xlt_hit,
    dec_xlt_line
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, only some of them used here
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // active decoder settings of every host
  input wire [PD_HOSTS*PD_DECS*PD_DCFG_W-1:0] rcfg_dcfg;

  // translation request
  input wire sf_xlt_vld;
  input wire [PD_HOST_W-1:0] sf_xlt_host;
  input wire [PD_PLINE_W-1:0] sf_xlt_dpa_line;

  // host line address
  output reg dec_xlt_vld;
  output reg dec_xlt_hit;
  output reg [PD_HLINE_W-1:0] dec_xlt_line;

  // line address fields
  localparam UNIT_LSB = 28 - PD_LINE_OFF_W;
  localparam GRAN_MIN_SHIFT = 8 - PD_LINE_OFF_W;
  localparam GRAN_MAX_CODE = 6;
  localparam GOFS_W = GRAN_MIN_SHIFT + GRAN_MAX_CODE;
  localparam WAY_LO_W = PD_WAYS_LO_W;
  localparam K_W = PD_WAYS_K_W;
  localparam SHIFT_W = 4;
  localparam HOST_CFG_W = PD_DECS * PD_DCFG_W;
  localparam DLIMIT_W = PD_DCFG_W - PD_DCFG_DLIMIT_LSB;

  // host offset is below S * W units, at most 1,024 * 12
  localparam HOFF_HI_W = 14;
  localparam HOFF_W = UNIT_LSB + HOFF_HI_W;

  // selected decoder fields: dpa offset, ways, gran, pos, host base
  localparam SEL_W = PD_DPA_UNIT_W + PD_WAYS_CODE_W + PD_GRAN_W + PD_POS_W + PD_HPA_UNIT_W;

  integer j;
  genvar d;

  // s1: host and decoder select against the dpa range
  wire [HOST_CFG_W-1:0] host_cfg = rcfg_dcfg[sf_xlt_host*HOST_CFG_W+:HOST_CFG_W];
  wire [PD_DPA_UNIT_W-1:0] req_unit = sf_xlt_dpa_line[PD_PLINE_W-1:UNIT_LSB];
  wire [PD_DECS-1:0] dec_hit;
  wire [PD_DECS*SEL_W-1:0] dec_fields;
  reg [SEL_W-1:0] sel_fields;

  generate
    for (d = 0; d < PD_DECS; d = d + 1) begin : g_select
      wire [PD_DCFG_W-1:0] cfg = host_cfg[d*PD_DCFG_W+:PD_DCFG_W];
      wire [PD_DPA_UNIT_W-1:0] dbase = cfg[PD_DCFG_DBASE_LSB+:PD_DPA_UNIT_W];
      wire [DLIMIT_W-1:0] dlimit = cfg[PD_DCFG_DLIMIT_LSB+:DLIMIT_W];
      wire [PD_DPA_UNIT_W:0] diff = {1'b0, req_unit} - {1'b0, dbase};
      wire below_limit = {1'b0, req_unit} < dlimit;

      assign dec_hit[d] = cfg[PD_DCFG_EN] && !diff[PD_DPA_UNIT_W] && below_limit;
      assign dec_fields[d*SEL_W+:SEL_W] = {
        diff[PD_DPA_UNIT_W-1:0],
        cfg[PD_DCFG_WAYS_LSB+:PD_WAYS_CODE_W],
        cfg[PD_DCFG_GRAN_LSB+:PD_GRAN_W],
        cfg[PD_DCFG_POS_LSB+:PD_POS_W],
        cfg[PD_DCFG_BASE_LSB+:PD_HPA_UNIT_W]
      };

      /* verilator lint_off UNUSEDSIGNAL */
      // the host limit is used by the forward path only
      wire [PD_HPA_UNIT_W-1:0] unused_limit = cfg[PD_DCFG_LIMIT_LSB+:PD_HPA_UNIT_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // one-hot select, a host's committed dpa ranges never overlap
  always @(*) begin
    sel_fields = {SEL_W{1'b0}};
    for (j = 0; j < PD_DECS; j = j + 1) begin
      sel_fields = sel_fields | (dec_fields[j*SEL_W+:SEL_W] & {SEL_W{dec_hit[j]}});
    end
  end

  reg                      vld_s1;
  reg                      hit_s1;
  reg [ PD_DPA_UNIT_W-1:0] off_hi_s1;
  reg [      UNIT_LSB-1:0] off_lo_s1;
  reg [PD_WAYS_CODE_W-1:0] ways_s1;
  reg [     PD_GRAN_W-1:0] gran_s1;
  reg [      PD_POS_W-1:0] pos_s1;
  reg [ PD_HPA_UNIT_W-1:0] base_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= sf_xlt_vld;
    end
  end

  always @(posedge clk) begin
    hit_s1 <= |dec_hit;
    {off_hi_s1, ways_s1, gran_s1, pos_s1, base_s1} <= sel_fields;
    off_lo_s1 <= sf_xlt_dpa_line[UNIT_LSB-1:0];
  end

  // s2: chunk times ways over three, plus the upper position digit
  wire                is3_c2;
  wire [     K_W-1:0] k_c2;
  wire [WAY_LO_W-1:0] way_mask_c2;

  pd_dec_ways u_ways (
      .ways_code(ways_s1),
      .is3      (is3_c2),
      .k        (k_c2),
      .low_mask (way_mask_c2)
  );

  wire [PD_PLINE_W-1:0] off_c2 = {off_hi_s1, off_lo_s1};
  wire [SHIFT_W-1:0] gran_shift_c2 = GRAN_MIN_SHIFT[SHIFT_W-1:0] + {1'b0, gran_s1};
  wire [PD_PLINE_W-1:0] chunk_c2 = off_c2 >> gran_shift_c2;
  wire [PD_POS_W-1:0] pos_hi_c2 = is3_c2 ? (pos_s1 >> k_c2) : {PD_POS_W{1'b0}};
  wire [PD_PLINE_W-1:0] chunk_x2_c2 = is3_c2 ? {chunk_c2[PD_PLINE_W-2:0], 1'b0} : {PD_PLINE_W{1'b0}};
  wire [GOFS_W-1:0] gran_mask_c2 = ~({GOFS_W{1'b1}} << gran_shift_c2);

  reg vld_s2;
  reg hit_s2;
  reg [PD_PLINE_W-1:0] way_quot_s2;
  reg [WAY_LO_W-1:0] pos_lo_s2;
  reg [GOFS_W-1:0] gofs_s2;
  reg [K_W-1:0] k_s2;
  reg [PD_GRAN_W-1:0] gran_s2;
  reg [PD_HPA_UNIT_W-1:0] base_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
    end
  end

  // the chunk is below 2^30 and three times it plus two fits the width
  always @(posedge clk) begin
    hit_s2 <= hit_s1;
    way_quot_s2 <= chunk_c2 + chunk_x2_c2 + {{(PD_PLINE_W - PD_POS_W) {1'b0}}, pos_hi_c2};
    pos_lo_s2 <= pos_s1[WAY_LO_W-1:0] & way_mask_c2;
    gofs_s2 <= off_lo_s1[GOFS_W-1:0] & gran_mask_c2;
    k_s2 <= k_c2;
    gran_s2 <= gran_s1;
    base_s2 <= base_s1;
  end

  // s3: chunk number, host offset and base
  wire [HOFF_W-1:0] chunk_c3 = ({{(HOFF_W - PD_PLINE_W) {1'b0}}, way_quot_s2} << k_s2) |
      {{(HOFF_W - WAY_LO_W) {1'b0}}, pos_lo_s2};
  wire [SHIFT_W-1:0] gran_shift_c3 = GRAN_MIN_SHIFT[SHIFT_W-1:0] + {1'b0, gran_s2};
  wire [HOFF_W-1:0] hoff_c3 = (chunk_c3 << gran_shift_c3) | {{(HOFF_W - GOFS_W) {1'b0}}, gofs_s2};
  wire [PD_HPA_UNIT_W-1:0] unit_c3 = base_s2 +
      {{(PD_HPA_UNIT_W - HOFF_HI_W) {1'b0}}, hoff_c3[HOFF_W-1:UNIT_LSB]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_xlt_vld <= 1'b0;
      dec_xlt_hit <= 1'b0;
    end else begin
      dec_xlt_vld <= vld_s2;
      dec_xlt_hit <= vld_s2 && hit_s2;
    end
  end

  always @(posedge clk) begin
    dec_xlt_line <= {unit_c3, hoff_c3[UNIT_LSB-1:0]};
  end

endmodule
