module pd_rcfg_dmov (
    clk,
    rst_n,
    rcfg_fwd_en,
    rcfg_fwd_we,
    rcfg_fwd_addr,
    rcfg_fwd_wdata,
    rcfg_dcfg,
    dcfg_next,
    chk_start,
    chk_done,
    chk_fail,
    chk_index
);

  `include "pd_params.vh"
  `include "pd_defs.vh"

  localparam H = PD_HOSTS;
  localparam NDEC = PD_HOSTS * PD_DECS;
  localparam CHUNK = 64;
  localparam CHUNK_W = 4;
  localparam [31:0] CHUNKS = PD_BLOCKS / (2 * CHUNK);
  localparam [31:0] LAST_CHUNK = CHUNKS - 1;
  localparam [CHUNK_W-1:0] CHUNK_LAST = LAST_CHUNK[CHUNK_W-1:0];
  localparam BLOCK_W = $clog2(PD_BLOCKS);
  localparam DLIM_W = PD_DPA_UNIT_W + 1;

  input wire clk;
  input wire rst_n;

  // forward map writes
  input wire [H-1:0] rcfg_fwd_en;
  input wire rcfg_fwd_we;
  input wire [H*PD_BLK_W-1:0] rcfg_fwd_addr;
  input wire [H*PD_FWD_W-1:0] rcfg_fwd_wdata;

  // active and committed settings
  input wire [NDEC*PD_DCFG_W-1:0] rcfg_dcfg;
  input wire [NDEC*PD_DCFG_W-1:0] dcfg_next;

  input wire chk_start;
  output reg chk_done;
  output reg chk_fail;
  output reg [PD_RC_INDEX_W-1:0] chk_index;

  // a copy of every forward entry's valid bit
  reg [PD_BLOCKS-1:0] mapped_q[0:H-1];

  genvar g;
  generate
    for (g = 0; g < H; g = g + 1) begin : g_host
      // the forward map ignores block number bits past its depth, and so does the copy
      wire [BLOCK_W-1:0] addr = rcfg_fwd_addr[g*PD_BLK_W+:BLOCK_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mapped_q[g] <= {PD_BLOCKS{1'b0}};
        end else if (rcfg_fwd_en[g] && rcfg_fwd_we) begin
          mapped_q[g][addr] <= rcfg_fwd_wdata[g*PD_FWD_W+PD_FWD_VALID];
        end
      end
    end
  endgenerate

  // decoders that the commit would move or disable
  reg [NDEC-1:0] moved_q;
  integer i;

  always @(posedge clk) begin
    if (chk_start) begin
      for (i = 0; i < NDEC; i = i + 1) begin
        moved_q[i] <= rcfg_dcfg[i*PD_DCFG_W+PD_DCFG_EN] &&
            (dcfg_next[i*PD_DCFG_W+:PD_DCFG_W] != rcfg_dcfg[i*PD_DCFG_W+:PD_DCFG_W]);
      end
    end
  end

  // walk: every 256 MB unit of each moved decoder's active range, 64 unit_map a cycle
  reg run_q;
  reg [3:0] dec_q;
  reg [CHUNK_W-1:0] chunk_q;

  wire dec_moved = moved_q[dec_q];
  wire last_chunk = !dec_moved || (chunk_q == CHUNK_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      dec_q   <= 4'd0;
      chunk_q <= {CHUNK_W{1'b0}};
    end else if (chk_start) begin
      run_q   <= 1'b1;
      dec_q   <= 4'd0;
      chunk_q <= {CHUNK_W{1'b0}};
    end else if (run_q) begin
      chunk_q <= last_chunk ? {CHUNK_W{1'b0}} : chunk_q + 1'b1;
      if (last_chunk) begin
        dec_q <= dec_q + 4'd1;
        run_q <= (dec_q != NDEC - 1);
      end
    end
  end

  // stage 1: the unit chunk of the decoder's host and its range mask
  wire [PD_HOST_W-1:0] host = dec_q[3:2];
  wire [2*CHUNK-1:0] blocks = mapped_q[host][chunk_q*2*CHUNK+:2*CHUNK];
  wire [PD_DPA_UNIT_W-1:0] dbase = rcfg_dcfg[dec_q*PD_DCFG_W+PD_DCFG_DBASE_LSB+:PD_DPA_UNIT_W];
  wire [DLIM_W-1:0] dlim = rcfg_dcfg[dec_q*PD_DCFG_W+PD_DCFG_DLIMIT_LSB+:DLIM_W];
  wire [DLIM_W-1:6] chunk_wide = {{(DLIM_W - 6 - CHUNK_W) {1'b0}}, chunk_q};
  wire [CHUNK-1:0] ones = {CHUNK{1'b1}};

  reg [CHUNK-1:0] unit_map;
  reg [CHUNK-1:0] above_base;
  reg [CHUNK-1:0] below_limit;
  integer u;

  always @(*) begin
    for (u = 0; u < CHUNK; u = u + 1) begin
      unit_map[u] = blocks[2*u] | blocks[2*u+1];
    end
    if (chunk_q > dbase[PD_DPA_UNIT_W-1:6]) begin
      above_base = ones;
    end else if (chunk_q == dbase[PD_DPA_UNIT_W-1:6]) begin
      above_base = ones << dbase[5:0];
    end else begin
      above_base = {CHUNK{1'b0}};
    end
    if (chunk_wide < dlim[DLIM_W-1:6]) begin
      below_limit = ones;
    end else if (chunk_wide == dlim[DLIM_W-1:6]) begin
      below_limit = ~(ones << dlim[5:0]);
    end else begin
      below_limit = {CHUNK{1'b0}};
    end
  end

  reg vld_s1;
  reg [3:0] dec_s1;
  reg [CHUNK-1:0] hits_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s1 <= 1'b0;
    end else begin
      vld_s1 <= run_q && dec_moved && !chk_start;
    end
  end

  always @(posedge clk) begin
    dec_s1  <= dec_q;
    hits_s1 <= unit_map & above_base & below_limit;
  end

  // stage 2: first decoder in index order whose range holds a mapped block
  reg run_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_s1 <= 1'b0;
    end else begin
      run_s1 <= run_q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_done  <= 1'b0;
      chk_fail  <= 1'b0;
      chk_index <= 4'd0;
    end else if (chk_start) begin
      chk_done  <= 1'b0;
      chk_fail  <= 1'b0;
      chk_index <= 4'd0;
    end else begin
      if (run_s1 && !run_q) begin
        chk_done <= 1'b1;
      end
      if (vld_s1 && !chk_fail && (hits_s1 != {CHUNK{1'b0}})) begin
        chk_fail  <= 1'b1;
        chk_index <= dec_s1;
      end
    end
  end

endmodule
