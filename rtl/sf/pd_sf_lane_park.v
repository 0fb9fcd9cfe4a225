module pd_sf_lane_park (
    clk,
    rst_n,
    park_vld,
    park_ready,
    pick_hold,
    park_full,
    park_id,
    park_decided,
    park_acked,
    park_desc,
    park_hidx,
    rel_vld,
    rel_id,
    full_wake,
    reinj_vld,
    reinj_decided,
    reinj_retry,
    reinj_acked,
    reinj_desc,
    reinj_hidx
);

  /* verilator lint_off UNUSEDPARAM */  // shared includes hold every unit's constants
  `include "pd_params.vh"
  `include "pd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SLOTS = PD_SF_PARK_DEPTH;
  localparam SLOT_W = PD_SF_PARK_W;
  localparam ENTRY_W = PD_LD_W + PD_HAZ_W + 1;

  input wire clk;
  input wire rst_n;
  input wire park_vld;
  input wire park_ready;
  input wire pick_hold;
  input wire park_full;
  input wire [PD_TRK_ID_W-1:0] park_id;
  input wire park_decided;
  input wire park_acked;
  input wire [PD_LD_W-1:0] park_desc;
  input wire [PD_HAZ_W-1:0] park_hidx;
  input wire rel_vld;
  input wire [PD_TRK_ID_W-1:0] rel_id;
  input wire full_wake;
  output reg reinj_vld;
  output reg reinj_decided;
  input wire reinj_retry;
  output wire reinj_acked;
  output wire [PD_LD_W-1:0] reinj_desc;
  output wire [PD_HAZ_W-1:0] reinj_hidx;

  // a slot is free, waiting on a tracker entry, waiting on a full tracker,
  // ready, or picked with its descriptor read in flight.
  reg  [      SLOTS-1:0] slot_wait_q;
  reg  [      SLOTS-1:0] slot_full_q;
  reg  [      SLOTS-1:0] slot_ready_q;
  reg  [      SLOTS-1:0] slot_fly_q;
  reg  [      SLOTS-1:0] slot_decided_q;
  reg  [PD_TRK_ID_W-1:0] slot_id_q       [0:SLOTS-1];

  reg                    pick_vld_s1;
  reg                    pick_decided_s1;
  reg  [     SLOT_W-1:0] pick_slot_s1;
  reg  [     SLOT_W-1:0] pick_slot_s2;

  wire [      SLOTS-1:0] slot_free;
  wire [      SLOTS-1:0] park_onehot;
  wire [     SLOT_W-1:0] park_slot;
  wire [      SLOTS-1:0] pick_onehot;
  wire [     SLOT_W-1:0] pick_slot;
  wire                   pick_vld;
  wire                   pick_decided;
  reg  [      SLOTS-1:0] wake;
  wire [    ENTRY_W-1:0] reinj_entry;

  function [SLOTS-1:0] lowest_onehot;
    input [SLOTS-1:0] vec;
    reg [SLOTS-1:0] below;
    integer step;
    begin
      below = vec << 1;
      for (step = 1; step < SLOTS; step = step * 2) begin
        below = below | (below << step);
      end
      lowest_onehot = vec & ~below;
    end
  endfunction

  function [SLOT_W-1:0] onehot_index;
    input [SLOTS-1:0] vec;
    integer k;
    begin
      onehot_index = {SLOT_W{1'b0}};
      for (k = 0; k < SLOTS; k = k + 1) begin
        if (vec[k]) begin
          onehot_index = onehot_index | k[SLOT_W-1:0];
        end
      end
    end
  endfunction

  // slot allocation
  assign slot_free   = ~(slot_wait_q | slot_full_q | slot_ready_q | slot_fly_q);
  assign park_onehot = lowest_onehot(slot_free);
  assign park_slot   = onehot_index(park_onehot);

  // wake on release
  always @* begin : wake_search
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      wake[i] = (rel_vld && (slot_full_q[i] || (slot_wait_q[i] && (slot_id_q[i] == rel_id)))) ||
          (full_wake && slot_full_q[i]);
    end
  end

  // pick, lowest ready slot first
  assign pick_onehot = lowest_onehot(slot_ready_q);
  assign pick_slot = onehot_index(pick_onehot);
  assign pick_vld = (|slot_ready_q) && !pick_hold;
  assign pick_decided = |(pick_onehot & slot_decided_q);

  // slot state
  // A decided request that finds the issue port taken goes back to ready and
  // keeps its slot, so a blocked issue never needs a second write.
  always @(posedge clk or negedge rst_n) begin : slot_state
    integer i;
    if (!rst_n) begin
      slot_wait_q  <= {SLOTS{1'b0}};
      slot_full_q  <= {SLOTS{1'b0}};
      slot_ready_q <= {SLOTS{1'b0}};
      slot_fly_q   <= {SLOTS{1'b0}};
    end else begin
      for (i = 0; i < SLOTS; i = i + 1) begin
        if (park_vld && park_onehot[i]) begin
          slot_wait_q[i]  <= !park_ready && !park_full;
          slot_full_q[i]  <= !park_ready && park_full;
          slot_ready_q[i] <= park_ready;
        end else if (reinj_vld && (pick_slot_s2 == i[SLOT_W-1:0])) begin
          slot_fly_q[i]   <= 1'b0;
          slot_ready_q[i] <= reinj_retry;
        end else if (pick_vld && pick_onehot[i]) begin
          slot_ready_q[i] <= 1'b0;
          slot_fly_q[i]   <= 1'b1;
        end else if (wake[i]) begin
          slot_wait_q[i]  <= 1'b0;
          slot_full_q[i]  <= 1'b0;
          slot_ready_q[i] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin : slot_data
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (park_vld && park_onehot[i]) begin
        slot_id_q[i]      <= park_id;
        slot_decided_q[i] <= park_decided;
      end
    end
  end

  // descriptor, hazard index and acked flag
  pd_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(ENTRY_W)
  ) u_entry (
      .clk  (clk),
      .we   (park_vld),
      .waddr(park_slot),
      .wdata({park_acked, park_hidx, park_desc}),
      .re   (pick_vld),
      .raddr(pick_slot),
      .rdata(reinj_entry)
  );

  assign reinj_desc  = reinj_entry[PD_LD_W-1:0];
  assign reinj_hidx  = reinj_entry[PD_LD_W+:PD_HAZ_W];
  assign reinj_acked = reinj_entry[ENTRY_W-1];

  // re-injection two cycles after the pick
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_vld_s1     <= 1'b0;
      pick_decided_s1 <= 1'b0;
      reinj_vld       <= 1'b0;
      reinj_decided   <= 1'b0;
    end else begin
      pick_vld_s1     <= pick_vld;
      pick_decided_s1 <= pick_decided;
      reinj_vld       <= pick_vld_s1;
      reinj_decided   <= pick_decided_s1;
    end
  end

  always @(posedge clk) begin
    pick_slot_s1 <= pick_slot;
    pick_slot_s2 <= pick_slot_s1;
  end

endmodule
