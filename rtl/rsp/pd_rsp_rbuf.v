module pd_rsp_rbuf (
    clk,
    rst_n,
    wr_vld,
    wr_rdid,
    wr_host,
    wr_idx,
    wr_data,
    wr_poison,
    ready,
    sel_vld,
    sel_host,
    sel_drop,
    out_vld,
    out_host,
    out_idx,
    out_rdid,
    out_drop,
    out_data,
    out_poison
);

  // shared sizes, not every one is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "pd_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;

  // read data in, written at the read id
  input wire wr_vld;
  input wire [PD_AXI_ID_W-1:0] wr_rdid;
  input wire [PD_HOST_W-1:0] wr_host;
  input wire [PD_TRK_W-1:0] wr_idx;
  input wire [PD_DATA_W-1:0] wr_data;
  input wire wr_poison;

  // per-host ready lists and the select
  output wire [PD_HOSTS-1:0] ready;
  input wire sel_vld;
  input wire [PD_HOST_W-1:0] sel_host;
  input wire sel_drop;

  // entry read out, three cycles after the select
  output reg out_vld;
  output reg [PD_HOST_W-1:0] out_host;
  output reg [PD_TRK_W-1:0] out_idx;
  output reg [PD_AXI_ID_W-1:0] out_rdid;
  output reg out_drop;
  output wire [PD_DATA_W-1:0] out_data;
  output wire out_poison;

  localparam ID_W = PD_AXI_ID_W;
  localparam ENTRY_W = PD_DATA_W + 1;

  // ready lists, one per host, linked through the read id
  reg [ID_W-1:0] head_q[0:PD_HOSTS-1];
  reg [ID_W-1:0] tail_q[0:PD_HOSTS-1];
  reg [PD_HOSTS-1:0] nonempty_q;
  reg [ID_W-1:0] next_q[0:PD_RD_IDS-1];
  reg [PD_TRK_W-1:0] idx_q[0:PD_RD_IDS-1];

  wire [ID_W-1:0] sel_id = head_q[sel_host];
  wire sel_last = (head_q[sel_host] == tail_q[sel_host]);
  wire ins_link = wr_vld && nonempty_q[wr_host] && !(sel_vld && (sel_host == wr_host) && sel_last);

  integer h;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonempty_q <= {PD_HOSTS{1'b0}};
      for (h = 0; h < PD_HOSTS; h = h + 1) begin
        head_q[h] <= {ID_W{1'b0}};
        tail_q[h] <= {ID_W{1'b0}};
      end
    end else begin
      for (h = 0; h < PD_HOSTS; h = h + 1) begin
        if (sel_vld && (sel_host == h[1:0]) && sel_last) begin
          if (wr_vld && (wr_host == h[1:0])) begin
            head_q[h] <= wr_rdid;
            tail_q[h] <= wr_rdid;
          end else begin
            nonempty_q[h] <= 1'b0;
          end
        end else begin
          if (sel_vld && (sel_host == h[1:0])) begin
            head_q[h] <= next_q[head_q[h][PD_RD_ID_ADDR_W-1:0]];
          end
          if (wr_vld && (wr_host == h[1:0])) begin
            tail_q[h] <= wr_rdid;
            if (!nonempty_q[h]) begin
              head_q[h]     <= wr_rdid;
              nonempty_q[h] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // links and tracker indexes
  always @(posedge clk) begin
    if (ins_link) begin
      next_q[tail_q[wr_host][PD_RD_ID_ADDR_W-1:0]] <= wr_rdid;
    end
    if (wr_vld) begin
      idx_q[wr_rdid[PD_RD_ID_ADDR_W-1:0]] <= wr_idx;
    end
  end

  assign ready = nonempty_q;

  // return buffer
  wire [ENTRY_W-1:0] rdata;

  pd_ram_1r1w #(
      .DEPTH(PD_RD_IDS),
      .WIDTH(ENTRY_W)
  ) u_buf (
      .clk  (clk),
      .we   (wr_vld),
      .waddr(wr_rdid[PD_RD_ID_ADDR_W-1:0]),
      .wdata({wr_poison, wr_data}),
      .re   (sel_vld),
      .raddr(sel_id[PD_RD_ID_ADDR_W-1:0]),
      .rdata(rdata)
  );

  // follow the ram read
  // the tracker index is looked up a cycle after the select, off the host-select path
  reg            vld_s2;
  reg [     1:0] host_s2;
  reg [ID_W-1:0] rdid_s2;
  reg            drop_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vld_s2  <= 1'b0;
      out_vld <= 1'b0;
    end else begin
      vld_s2  <= sel_vld;
      out_vld <= vld_s2;
    end
  end

  always @(posedge clk) begin
    host_s2  <= sel_host;
    rdid_s2  <= sel_id;
    drop_s2  <= sel_drop;
    out_host <= host_s2;
    out_idx  <= idx_q[rdid_s2[PD_RD_ID_ADDR_W-1:0]];
    out_rdid <= rdid_s2;
    out_drop <= drop_s2;
  end

  assign out_data   = rdata[PD_DATA_W-1:0];
  assign out_poison = rdata[PD_DATA_W];

endmodule
