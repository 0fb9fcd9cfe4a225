module pd_csr_perr (
    clk,
    rst_n,
    hin_perr_vld,
    hin_perr_kind,
    hin_perr_tag,
    hin_perr_lost,
    log_pop,
    log_rdata
);

  `include "pd_params.vh"

  input wire clk;
  input wire rst_n;

  input wire [PD_HOSTS-1:0] hin_perr_vld;
  input wire [PD_HOSTS*PD_PERR_KIND_W-1:0] hin_perr_kind;
  input wire [PD_HOSTS*PD_TAG_W-1:0] hin_perr_tag;
  input wire [PD_HOSTS-1:0] hin_perr_lost;

  input wire log_pop;
  output wire [PD_APB_DATA_W-1:0] log_rdata;

  localparam DEPTH = 8;
  localparam PTR_W = 3;
  localparam CNT_W = 4;
  localparam ENTRY_W = PD_PERR_KIND_W + PD_HOST_W + PD_TAG_W;

  reg [ENTRY_W-1:0] entry_q[0:DEPTH-1];
  reg [PTR_W-1:0] rd_ptr_q;
  reg [PTR_W-1:0] wr_ptr_q;
  reg [CNT_W-1:0] count_q;
  reg lost_q;

  wire empty = (count_q == {CNT_W{1'b0}});
  wire pop = log_pop & ~empty;

  // same-cycle events take consecutive places in host order; a pop frees the head for them
  wire [CNT_W-1:0] room = DEPTH[CNT_W-1:0] - count_q + {{(CNT_W - 1) {1'b0}}, pop};
  reg [CNT_W-1:0] place[0:PD_HOSTS-1];
  reg [PD_HOSTS-1:0] take;
  reg [CNT_W-1:0] taken;

  always @(*) begin : log_place
    integer h;
    taken = {CNT_W{1'b0}};
    for (h = 0; h < PD_HOSTS; h = h + 1) begin
      place[h] = taken;
      take[h]  = hin_perr_vld[h] && (taken < room);
      taken    = taken + {{(CNT_W - 1) {1'b0}}, take[h]};
    end
  end

  wire dropped = |(hin_perr_vld & ~take) | (|hin_perr_lost);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= {PTR_W{1'b0}};
      wr_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
      lost_q   <= 1'b0;
    end else begin
      rd_ptr_q <= rd_ptr_q + {{(PTR_W - 1) {1'b0}}, pop};
      wr_ptr_q <= wr_ptr_q + taken[PTR_W-1:0];
      count_q  <= count_q + taken - {{(CNT_W - 1) {1'b0}}, pop};
      if (dropped) begin
        lost_q <= 1'b1;
      end else if (log_pop) begin
        lost_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin : log_write
    integer h;
    for (h = 0; h < PD_HOSTS; h = h + 1) begin
      if (take[h]) begin
        entry_q[wr_ptr_q+place[h][PTR_W-1:0]] <= {
          hin_perr_tag[h*PD_TAG_W+:PD_TAG_W], h[PD_HOST_W-1:0], hin_perr_kind[h*PD_PERR_KIND_W+:PD_PERR_KIND_W]
        };
      end
    end
  end

  // read value
  wire [ENTRY_W-1:0] head = empty ? {ENTRY_W{1'b0}} : entry_q[rd_ptr_q];

  assign log_rdata = {
    head[ENTRY_W-1-:PD_TAG_W], 9'd0, lost_q, head[3+:PD_HOST_W], head[0+:3], ~empty
  };

endmodule
