module pd_dec (
    clk,
    rst_n,
    rcfg_dcfg,
    hin_req_vld,
    hin_req_idx,
    hin_req_op,
    hin_req_line,
    hin_req_slot,
    hin_req_perr,
    dec_vld,
    dec_idx,
    dec_op,
    dec_slot,
    dec_perr,
    dec_err,
    dec_dpa_line,
    dec_busy
);

  /* verilator lint_off UNUSEDPARAM */
  // shared definitions, only some of them used here
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // active decoder settings of this host
  input wire [PD_DECS*PD_DCFG_W-1:0] rcfg_dcfg;

  // request from pd_hin
  input wire hin_req_vld;
  input wire [PD_TRK_W-1:0] hin_req_idx;
  input wire [PD_OP_W-1:0] hin_req_op;
  input wire [PD_HLINE_W-1:0] hin_req_line;
  input wire [PD_SLOT_W-1:0] hin_req_slot;
  input wire hin_req_perr;

  // decoded request to pd_map
  output reg dec_vld;
  output reg [PD_TRK_W-1:0] dec_idx;
  output reg [PD_OP_W-1:0] dec_op;
  output reg [PD_SLOT_W-1:0] dec_slot;
  output reg dec_perr;
  output reg dec_err;
  output reg [PD_PLINE_W-1:0] dec_dpa_line;
  output wire dec_busy;

  // line address fields
  localparam UNIT_LSB = 28 - PD_LINE_OFF_W;
  localparam DPA_UNIT_LSB = UNIT_LSB;
  localparam GRAN_MIN_SHIFT = 8 - PD_LINE_OFF_W;
  localparam GRAN_MAX_CODE = 6;
  localparam GOFS_W = GRAN_MIN_SHIFT + GRAN_MAX_CODE;
  localparam WAY_LO_W = PD_WAYS_LO_W;
  localparam K_W = PD_WAYS_K_W;
  localparam SHIFT_W = 4;
  localparam DLIMIT_W = PD_DCFG_W - PD_DCFG_DLIMIT_LSB;

  // the offset above the unit is below S * W, at most 1,024 * 12 units
  localparam OFF_HI_W = 14;
  localparam OFF_W = UNIT_LSB + OFF_HI_W;
  localparam CHUNK_W = OFF_W - GRAN_MIN_SHIFT;

  // divide by three, upper digits in s3 and lower digits in s4
  localparam DIV_LO_DIGITS = 8;
  localparam DIV_HI_DIGITS = (CHUNK_W >> 1) - DIV_LO_DIGITS;
  localparam DIV_LO_W = 2 * DIV_LO_DIGITS;
  localparam DIV_HI_W = 2 * DIV_HI_DIGITS;
  localparam QUOT_W = PD_PLINE_W;

  // selected decoder fields: offset, ways, gran, pos, dpa base
  localparam SEL_W = OFF_HI_W + PD_WAYS_CODE_W + PD_GRAN_W + PD_POS_W + PD_DPA_UNIT_W;

  integer j;
  genvar d;

  // s1: select against base and stored limit
  wire [PD_HPA_UNIT_W-1:0] req_unit = hin_req_line[PD_HLINE_W-1:UNIT_LSB];
  wire [PD_DECS-1:0] dec_hit;
  wire [PD_DECS*SEL_W-1:0] dec_fields;
  reg [SEL_W-1:0] sel_fields;

  generate
    for (d = 0; d < PD_DECS; d = d + 1) begin : g_select
      wire [PD_DCFG_W-1:0] cfg = rcfg_dcfg[d*PD_DCFG_W+:PD_DCFG_W];
      wire [PD_HPA_UNIT_W-1:0] base = cfg[PD_DCFG_BASE_LSB+:PD_HPA_UNIT_W];
      wire [PD_HPA_UNIT_W-1:0] limit = cfg[PD_DCFG_LIMIT_LSB+:PD_HPA_UNIT_W];
      wire [PD_HPA_UNIT_W:0] diff = {1'b0, req_unit} - {1'b0, base};

      // a limit of zero is the top of the host address space, 2^24 units
      wire below_limit = {1'b0, req_unit} < {limit == {PD_HPA_UNIT_W{1'b0}}, limit};

      assign dec_hit[d] = cfg[PD_DCFG_EN] && !diff[PD_HPA_UNIT_W] && below_limit;
      assign dec_fields[d*SEL_W+:SEL_W] = {
        diff[OFF_HI_W-1:0],
        cfg[PD_DCFG_WAYS_LSB+:PD_WAYS_CODE_W],
        cfg[PD_DCFG_GRAN_LSB+:PD_GRAN_W],
        cfg[PD_DCFG_POS_LSB+:PD_POS_W],
        cfg[PD_DCFG_DBASE_LSB+:PD_DPA_UNIT_W]
      };

      /* verilator lint_off UNUSEDSIGNAL */
      // the dpa limit is used by the reverse path only
      wire [DLIMIT_W-1:0] unused_dlimit = cfg[PD_DCFG_DLIMIT_LSB+:DLIMIT_W];
      wire [PD_HPA_UNIT_W-OFF_HI_W:0] unused_diff = diff[PD_HPA_UNIT_W:OFF_HI_W];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // one-hot select, committed decoders never overlap
  always @(*) begin
    sel_fields = {SEL_W{1'b0}};
    for (j = 0; j < PD_DECS; j = j + 1) begin
      sel_fields = sel_fields | (dec_fields[j*SEL_W+:SEL_W] & {SEL_W{dec_hit[j]}});
    end
  end

  reg                      vld_s1;
  reg                      hit_s1;
  reg [      OFF_HI_W-1:0] off_hi_s1;
  reg [      UNIT_LSB-1:0] off_lo_s1;
  reg [PD_WAYS_CODE_W-1:0] ways_s1;
  reg [     PD_GRAN_W-1:0] gran_s1;
  reg [      PD_POS_W-1:0] pos_s1;
  reg [ PD_DPA_UNIT_W-1:0] dbase_s1;
  reg [      PD_TRK_W-1:0] idx_s1;
  reg [       PD_OP_W-1:0] op_s1;
  reg [     PD_SLOT_W-1:0] slot_s1;
  reg                      perr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= hin_req_vld;
    end
  end

  always @(posedge clk) begin
    hit_s1 <= |dec_hit;
    {off_hi_s1, ways_s1, gran_s1, pos_s1, dbase_s1} <= sel_fields;
    off_lo_s1 <= hin_req_line[UNIT_LSB-1:0];
    idx_s1 <= hin_req_idx;
    op_s1 <= hin_req_op;
    slot_s1 <= hin_req_slot;
    perr_s1 <= hin_req_perr;
  end

  // s2: offset and chunk
  wire                is3_c2;
  wire [     K_W-1:0] k_c2;
  wire [WAY_LO_W-1:0] way_mask_c2;

  pd_dec_ways u_ways (
      .ways_code(ways_s1),
      .is3      (is3_c2),
      .k        (k_c2),
      .low_mask (way_mask_c2)
  );

  wire [        OFF_W-1:0] off_c2 = {off_hi_s1, off_lo_s1};
  wire [      SHIFT_W-1:0] gran_shift_c2 = GRAN_MIN_SHIFT[SHIFT_W-1:0] + {1'b0, gran_s1};
  wire [      SHIFT_W-1:0] quot_shift_c2 = gran_shift_c2 + {2'b00, k_c2};
  wire [        OFF_W-1:0] chunk_c2 = off_c2 >> gran_shift_c2;
  wire [        OFF_W-1:0] way_quot_c2 = off_c2 >> quot_shift_c2;
  wire [       GOFS_W-1:0] gran_mask_c2 = ~({GOFS_W{1'b1}} << gran_shift_c2);

  reg                      vld_s2;
  reg                      hit_s2;
  reg  [      CHUNK_W-1:0] q_s2;
  reg  [     WAY_LO_W-1:0] way_lo_s2;
  reg  [       GOFS_W-1:0] gofs_s2;
  reg                      is3_s2;
  reg  [          K_W-1:0] k_s2;
  reg  [    PD_GRAN_W-1:0] gran_s2;
  reg  [     PD_POS_W-1:0] pos_s2;
  reg  [PD_DPA_UNIT_W-1:0] dbase_s2;
  reg  [     PD_TRK_W-1:0] idx_s2;
  reg  [      PD_OP_W-1:0] op_s2;
  reg  [    PD_SLOT_W-1:0] slot_s2;
  reg                      perr_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2 <= 1'b0;
    end else begin
      vld_s2 <= vld_s1;
    end
  end

  always @(posedge clk) begin
    hit_s2 <= hit_s1;
    q_s2 <= way_quot_c2[CHUNK_W-1:0];
    way_lo_s2 <= chunk_c2[WAY_LO_W-1:0] & way_mask_c2;
    gofs_s2 <= off_lo_s1[GOFS_W-1:0] & gran_mask_c2;
    is3_s2 <= is3_c2;
    k_s2 <= k_c2;
    gran_s2 <= gran_s1;
    pos_s2 <= pos_s1;
    dbase_s2 <= dbase_s1;
    idx_s2 <= idx_s1;
    op_s2 <= op_s1;
    slot_s2 <= slot_s1;
    perr_s2 <= perr_s1;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // the top offset bits always shift out, and the position needs only the low chunk bits
  wire [ OFF_W-CHUNK_W-1:0] unused_way_quot = way_quot_c2[OFF_W-1:CHUNK_W];
  wire [OFF_W-WAY_LO_W-1:0] unused_chunk = chunk_c2[OFF_W-1:WAY_LO_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // s3: divide by three, upper digits
  wire [      DIV_HI_W-1:0] div_hi_quot_c3;
  wire [               1:0] div_hi_rem_c3;

  pd_dec_div3 #(
      .DIGITS(DIV_HI_DIGITS)
  ) u_div_hi (
      .rem_in  (2'd0),
      .dividend(q_s2[CHUNK_W-1:DIV_LO_W]),
      .quotient(div_hi_quot_c3),
      .rem_out (div_hi_rem_c3)
  );

  reg                     vld_s3;
  reg                     hit_s3;
  reg [     DIV_HI_W-1:0] quot_hi_s3;
  reg [     DIV_LO_W-1:0] q_lo_s3;
  reg [              1:0] rem_s3;
  reg [     WAY_LO_W-1:0] way_lo_s3;
  reg [       GOFS_W-1:0] gofs_s3;
  reg                     is3_s3;
  reg [          K_W-1:0] k_s3;
  reg [    PD_GRAN_W-1:0] gran_s3;
  reg [     PD_POS_W-1:0] pos_s3;
  reg [PD_DPA_UNIT_W-1:0] dbase_s3;
  reg [     PD_TRK_W-1:0] idx_s3;
  reg [      PD_OP_W-1:0] op_s3;
  reg [    PD_SLOT_W-1:0] slot_s3;
  reg                     perr_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s3 <= 1'b0;
    end else begin
      vld_s3 <= vld_s2;
    end
  end

  always @(posedge clk) begin
    hit_s3 <= hit_s2;
    quot_hi_s3 <= is3_s2 ? div_hi_quot_c3 : q_s2[CHUNK_W-1:DIV_LO_W];
    q_lo_s3 <= q_s2[DIV_LO_W-1:0];
    rem_s3 <= is3_s2 ? div_hi_rem_c3 : 2'd0;
    way_lo_s3 <= way_lo_s2;
    gofs_s3 <= gofs_s2;
    is3_s3 <= is3_s2;
    k_s3 <= k_s2;
    gran_s3 <= gran_s2;
    pos_s3 <= pos_s2;
    dbase_s3 <= dbase_s2;
    idx_s3 <= idx_s2;
    op_s3 <= op_s2;
    slot_s3 <= slot_s2;
    perr_s3 <= perr_s2;
  end

  // s4: divide by three, lower digits
  wire [DIV_LO_W-1:0] div_lo_quot_c4;
  wire [         1:0] div_lo_rem_c4;

  pd_dec_div3 #(
      .DIGITS(DIV_LO_DIGITS)
  ) u_div_lo (
      .rem_in  (rem_s3),
      .dividend(q_lo_s3),
      .quotient(div_lo_quot_c4),
      .rem_out (div_lo_rem_c4)
  );

  wire [       DIV_HI_W+DIV_LO_W-1:0] quot_c4 = {quot_hi_s3, is3_s3 ? div_lo_quot_c4 : q_lo_s3};

  /* verilator lint_off UNUSEDSIGNAL */
  // quotient bits from 2^30 up are zero for every committed setting
  wire [DIV_HI_W+DIV_LO_W-QUOT_W-1:0] unused_quot = quot_c4[DIV_HI_W+DIV_LO_W-1:QUOT_W];
  /* verilator lint_on UNUSEDSIGNAL */

  reg                                 vld_s4;
  reg                                 hit_s4;
  reg  [                  QUOT_W-1:0] quot_s4;
  reg  [                         1:0] rem_s4;
  reg  [                WAY_LO_W-1:0] way_lo_s4;
  reg  [                  GOFS_W-1:0] gofs_s4;
  reg  [                     K_W-1:0] k_s4;
  reg  [               PD_GRAN_W-1:0] gran_s4;
  reg  [                PD_POS_W-1:0] pos_s4;
  reg  [           PD_DPA_UNIT_W-1:0] dbase_s4;
  reg  [                PD_TRK_W-1:0] idx_s4;
  reg  [                 PD_OP_W-1:0] op_s4;
  reg  [               PD_SLOT_W-1:0] slot_s4;
  reg                                 perr_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s4 <= 1'b0;
    end else begin
      vld_s4 <= vld_s3;
    end
  end

  always @(posedge clk) begin
    hit_s4 <= hit_s3;
    quot_s4 <= quot_c4[QUOT_W-1:0];
    rem_s4 <= is3_s3 ? div_lo_rem_c4 : 2'd0;
    way_lo_s4 <= way_lo_s3;
    gofs_s4 <= gofs_s3;
    k_s4 <= k_s3;
    gran_s4 <= gran_s3;
    pos_s4 <= pos_s3;
    dbase_s4 <= dbase_s3;
    idx_s4 <= idx_s3;
    op_s4 <= op_s3;
    slot_s4 <= slot_s3;
    perr_s4 <= perr_s3;
  end

  // s5: position check and dpa
  wire [PD_POS_W-1:0] way_c5 = ({2'b00, rem_s4} << k_s4) | {1'b0, way_lo_s4};
  wire pos_ok_c5 = (way_c5 == pos_s4);
  wire [SHIFT_W-1:0] gran_shift_c5 = GRAN_MIN_SHIFT[SHIFT_W-1:0] + {1'b0, gran_s4};
  wire [PD_PLINE_W-1:0] dpa_off_c5 = (quot_s4 << gran_shift_c5) |
      {{(PD_PLINE_W - GOFS_W) {1'b0}}, gofs_s4};
  wire [PD_DPA_UNIT_W-1:0] dpa_unit_c5 = dbase_s4 + dpa_off_c5[PD_PLINE_W-1:DPA_UNIT_LSB];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_vld <= 1'b0;
      dec_err <= 1'b0;
    end else begin
      dec_vld <= vld_s4;
      dec_err <= vld_s4 && !perr_s4 && !(hit_s4 && pos_ok_c5);
    end
  end

  always @(posedge clk) begin
    dec_idx <= idx_s4;
    dec_op <= op_s4;
    dec_slot <= slot_s4;
    dec_perr <= perr_s4;
    dec_dpa_line <= {dpa_unit_c5, dpa_off_c5[DPA_UNIT_LSB-1:0]};
  end

  assign dec_busy = vld_s1 || vld_s2 || vld_s3 || vld_s4 || dec_vld;

endmodule
