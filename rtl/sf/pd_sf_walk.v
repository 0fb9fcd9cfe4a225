module pd_sf_walk (
    clk,
    rst_n,
    rcfg_sw_vld,
    rcfg_sw_block,
    rcfg_sw_host_only,
    rcfg_sw_host,
    hin_port_rst,
    walk_done,
    walk_held,
    trk_sweep_live,
    walk_go,
    walk_kind,
    walk_block,
    walk_hosts,
    sf_sw_busy,
    sf_sw_done,
    sweep_hold,
    sweep_hold_end
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam C = PD_CHANS;
  localparam H = PD_HOSTS;
  localparam KIND_W = PD_SF_WALK_W;
  localparam [KIND_W-1:0] KIND_BLOCK = PD_SF_WALK_BLOCK;
  localparam [KIND_W-1:0] KIND_HOST = PD_SF_WALK_HOST;
  localparam [KIND_W-1:0] KIND_CLEAR = PD_SF_WALK_CLEAR;

  input wire clk;
  input wire rst_n;
  input wire rcfg_sw_vld;
  input wire [PD_BLK_W-1:0] rcfg_sw_block;
  input wire rcfg_sw_host_only;
  input wire [PD_HOST_W-1:0] rcfg_sw_host;
  input wire [H-1:0] hin_port_rst;
  input wire [C-1:0] walk_done;
  input wire [C-1:0] walk_held;
  input wire trk_sweep_live;
  output reg walk_go;
  output reg [KIND_W-1:0] walk_kind;
  output reg [PD_BLK_W-1:0] walk_block;
  output reg [H-1:0] walk_hosts;
  output wire sf_sw_busy;
  output reg sf_sw_done;
  output reg sweep_hold;
  output reg sweep_hold_end;

  reg          sweep_pend_q;
  reg          sweep_host_only_q;
  reg  [H-1:0] sweep_hosts_q;
  reg  [H-1:0] clear_pend_q;
  reg  [H-1:0] port_rst_q;
  reg          walk_act_q;
  reg  [C-1:0] lane_done_q;
  reg          drain_q;

  wire [H-1:0] rst_rise;
  wire         start_sweep;
  wire         start_clear;
  wire         walk_end;

  // pending work
  // A port entering reset asks for a presence clear of its host. Clears of
  // several hosts pending together share one walk.
  assign rst_rise = hin_port_rst & ~port_rst_q;
  assign start_sweep = !walk_act_q && sweep_pend_q;
  assign start_clear = !walk_act_q && !sweep_pend_q && (|clear_pend_q);
  assign walk_end = walk_act_q && (&(lane_done_q | walk_done));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_rst_q   <= {H{1'b0}};
      clear_pend_q <= {H{1'b0}};
      sweep_pend_q <= 1'b0;
    end else begin
      port_rst_q   <= hin_port_rst;
      clear_pend_q <= (start_clear ? {H{1'b0}} : clear_pend_q) | rst_rise;
      if (rcfg_sw_vld) begin
        sweep_pend_q <= 1'b1;
      end else if (start_sweep) begin
        sweep_pend_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rcfg_sw_vld) begin
      walk_block        <= rcfg_sw_block;
      sweep_host_only_q <= rcfg_sw_host_only;
      sweep_hosts_q     <= {{(H - 1) {1'b0}}, 1'b1} << rcfg_sw_host;
    end
  end

  // walk control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_go     <= 1'b0;
      walk_kind   <= KIND_CLEAR;
      walk_hosts  <= {H{1'b0}};
      walk_act_q  <= 1'b0;
      lane_done_q <= {C{1'b0}};
      drain_q     <= 1'b0;
      sf_sw_done  <= 1'b0;
    end else begin
      walk_go    <= start_sweep || start_clear;
      sf_sw_done <= 1'b0;
      if (start_sweep) begin
        walk_kind  <= sweep_host_only_q ? KIND_HOST : KIND_BLOCK;
        walk_hosts <= sweep_host_only_q ? sweep_hosts_q : {H{1'b1}};
        walk_act_q <= 1'b1;
      end else if (start_clear) begin
        walk_kind  <= KIND_CLEAR;
        walk_hosts <= clear_pend_q;
        walk_act_q <= 1'b1;
      end else if (walk_end) begin
        walk_act_q <= 1'b0;
      end
      if (walk_go) begin
        lane_done_q <= {C{1'b0}};
      end else if (walk_end) begin
        lane_done_q <= {C{1'b0}};
      end else begin
        lane_done_q <= lane_done_q | walk_done;
      end

      // a sweep ends once its last tracker entry is released
      if (walk_end && (walk_kind != KIND_CLEAR)) begin
        drain_q <= 1'b1;
      end else if (drain_q && !trk_sweep_live) begin
        drain_q    <= 1'b0;
        sf_sw_done <= 1'b1;
      end
    end
  end

  // sweep priority on the tracker
  // Once a sweep step has been held up, host requests take no tracker entry
  // until the walk ends, so traffic cannot keep a sweep from its entries. The
  // end pulse wakes the requests that parked on a full tracker meanwhile.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_hold     <= 1'b0;
      sweep_hold_end <= 1'b0;
    end else begin
      sweep_hold_end <= sweep_hold && (walk_end || !walk_act_q);
      if (walk_end || !walk_act_q) begin
        sweep_hold <= 1'b0;
      end else if ((walk_kind != KIND_CLEAR) && (|walk_held)) begin
        sweep_hold <= 1'b1;
      end
    end
  end

  assign sf_sw_busy = sweep_pend_q || (walk_act_q && (walk_kind != KIND_CLEAR)) || drain_q;

endmodule
