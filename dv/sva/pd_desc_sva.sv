module pd_desc_sva (
    clk,
    rst_n,
    map_req_vld,
    map_req_desc,
    haz_iss_vld,
    haz_iss_desc,
    sf_iss_vld,
    sf_iss_desc,
    mem_stop
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int H = PD_HOSTS;
  localparam int C = PD_CHANS;
  localparam int LDW = PD_LD_W;
  localparam int TAGS = 1 << PD_TRK_W;

  input logic clk;
  input logic rst_n;
  input logic [H-1:0] map_req_vld;
  input logic [H*LDW-1:0] map_req_desc;
  input logic [C-1:0] haz_iss_vld;
  input logic [C*LDW-1:0] haz_iss_desc;
  input logic [C-1:0] sf_iss_vld;
  input logic [C*LDW-1:0] sf_iss_desc;
  input logic [C-1:0] mem_stop;

  // descriptor of each host request as pd_map built it, by host and tag index
  logic [LDW-1:0] mapped_q[H][TAGS];
  logic [TAGS-1:0] known_q[H];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < H; h++) known_q[h] <= '0;
    end else begin
      for (int h = 0; h < H; h++) begin
        if (map_req_vld[h]) begin
          mapped_q[h][map_req_desc[h*LDW+PD_LD_IDX_LSB+:PD_TRK_W]] <= map_req_desc[h*LDW+:LDW];
          known_q[h][map_req_desc[h*LDW+PD_LD_IDX_LSB+:PD_TRK_W]] <= 1'b1;
        end
      end
    end
  end

  function automatic bit as_mapped(logic [LDW-1:0] desc);
    int src = int'(desc[PD_LD_SRC_LSB+:PD_SRC_W]);
    int idx = int'(desc[PD_LD_IDX_LSB+:PD_TRK_W]);
    if (src >= H) return 1'b1;
    return known_q[src][idx] && (mapped_q[src][idx] == desc);
  endfunction

  // the request buffers, the ordering stage and the filter carry a host request's descriptor
  // unchanged, owner-may-hold and owner included
  for (genvar c = 0; c < C; c++) begin : g_lane
    a_filter_in_as_mapped :
    assert property (@(posedge clk) disable iff (!rst_n)
        haz_iss_vld[c] |-> as_mapped(haz_iss_desc[c*LDW+:LDW]));
    a_memory_out_as_mapped :
    assert property (@(posedge clk) disable iff (!rst_n)
        sf_iss_vld[c] && !mem_stop[c] |-> as_mapped(sf_iss_desc[c*LDW+:LDW]));
  end

endmodule

bind pd_top pd_desc_sva u_pd_desc_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .map_req_vld (map_req_vld),
    .map_req_desc(map_req_desc),
    .haz_iss_vld (haz_iss_vld),
    .haz_iss_desc(haz_iss_desc),
    .sf_iss_vld  (sf_iss_vld),
    .sf_iss_desc (sf_iss_desc),
    .mem_stop    (mem_stop)
);
