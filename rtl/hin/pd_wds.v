module pd_wds (
    clk,
    rst_n,
    hin_wd_vld,
    hin_wd_slot,
    hin_wd_data,
    hin_wd_mask,
    mem_wd_rd_vld,
    mem_wd_rd_slot,
    wds_wd_rd_gnt,
    wds_wd_rd_dvld,
    wds_wd_rd_data,
    wds_wd_rd_mask
);

  /* verilator lint_off UNUSEDPARAM */
  // shared table, only partly used here
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = PD_HOSTS;
  localparam BANK_W = PD_HOST_W;
  localparam ENTRY_W = PD_DATA_W + PD_MASK_W;

  input wire clk;
  input wire rst_n;

  input wire [BANKS-1:0] hin_wd_vld;
  input wire [BANKS*PD_SLOT_W-1:0] hin_wd_slot;
  input wire [BANKS*PD_DATA_W-1:0] hin_wd_data;
  input wire [BANKS*PD_MASK_W-1:0] hin_wd_mask;

  input wire [PD_CHANS-1:0] mem_wd_rd_vld;
  input wire [PD_CHANS*PD_WSLOT_W-1:0] mem_wd_rd_slot;
  output wire [PD_CHANS-1:0] wds_wd_rd_gnt;
  output wire [PD_CHANS-1:0] wds_wd_rd_dvld;
  output reg [PD_CHANS*PD_DATA_W-1:0] wds_wd_rd_data;
  output reg [PD_CHANS*PD_MASK_W-1:0] wds_wd_rd_mask;

  // read arbitration, channels take turns on a bank conflict
  wire [BANK_W-1:0] rd_bank0 = mem_wd_rd_slot[PD_SLOT_W+:BANK_W];
  wire [BANK_W-1:0] rd_bank1 = mem_wd_rd_slot[PD_WSLOT_W+PD_SLOT_W+:BANK_W];
  wire [PD_SLOT_W-1:0] rd_row0 = mem_wd_rd_slot[0+:PD_SLOT_W];
  wire [PD_SLOT_W-1:0] rd_row1 = mem_wd_rd_slot[PD_WSLOT_W+:PD_SLOT_W];
  wire rd_conflict = mem_wd_rd_vld[0] && mem_wd_rd_vld[1] && (rd_bank0 == rd_bank1);
  reg rd_prio1_q;

  assign wds_wd_rd_gnt[0] = mem_wd_rd_vld[0] && !(rd_conflict && rd_prio1_q);
  assign wds_wd_rd_gnt[1] = mem_wd_rd_vld[1] && !(rd_conflict && !rd_prio1_q);

  // read pipeline follows the RAM latency
  reg [PD_CHANS-1:0] rd_vld_s1;
  reg [PD_CHANS-1:0] rd_vld_s2;
  reg [PD_CHANS*BANK_W-1:0] rd_bank_s1;
  reg [PD_CHANS*BANK_W-1:0] rd_bank_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_prio1_q <= 1'b0;
      rd_vld_s1  <= {PD_CHANS{1'b0}};
      rd_vld_s2  <= {PD_CHANS{1'b0}};
      rd_bank_s1 <= {PD_CHANS * BANK_W{1'b0}};
      rd_bank_s2 <= {PD_CHANS * BANK_W{1'b0}};
    end else begin
      if (rd_conflict) begin
        rd_prio1_q <= !rd_prio1_q;
      end
      rd_vld_s1  <= wds_wd_rd_gnt;
      rd_vld_s2  <= rd_vld_s1;
      rd_bank_s1 <= {rd_bank1, rd_bank0};
      rd_bank_s2 <= rd_bank_s1;
    end
  end

  assign wds_wd_rd_dvld = rd_vld_s2;

  // banks, bank b written only by port b
  wire [BANKS*ENTRY_W-1:0] bank_rdata;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire rd_hit0 = wds_wd_rd_gnt[0] && (rd_bank0 == b);
      wire rd_hit1 = wds_wd_rd_gnt[1] && (rd_bank1 == b);

      pd_ram_1r1w #(
          .DEPTH(PD_SLOTS),
          .WIDTH(ENTRY_W)
      ) u_bank (
          .clk  (clk),
          .we   (hin_wd_vld[b]),
          .waddr(hin_wd_slot[b*PD_SLOT_W+:PD_SLOT_W]),
          .wdata({hin_wd_mask[b*PD_MASK_W+:PD_MASK_W], hin_wd_data[b*PD_DATA_W+:PD_DATA_W]}),
          .re   (rd_hit0 || rd_hit1),
          .raddr(rd_hit0 ? rd_row0 : rd_row1),
          .rdata(bank_rdata[b*ENTRY_W+:ENTRY_W])
      );
    end
  endgenerate

  // return mux, four to one per channel
  reg [ENTRY_W-1:0] rd_entry;
  integer c;

  always @(*) begin
    for (c = 0; c < PD_CHANS; c = c + 1) begin
      rd_entry = bank_rdata[rd_bank_s2[c*BANK_W+:BANK_W]*ENTRY_W+:ENTRY_W];
      wds_wd_rd_data[c*PD_DATA_W+:PD_DATA_W] = rd_entry[0+:PD_DATA_W];
      wds_wd_rd_mask[c*PD_MASK_W+:PD_MASK_W] = rd_entry[PD_DATA_W+:PD_MASK_W];
    end
  end

endmodule
