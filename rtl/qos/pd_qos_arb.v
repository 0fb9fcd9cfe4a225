module pd_qos_arb #(
    parameter REQS = 5
) (
    input  wire            clk,
    input  wire            rst_n,
    input  wire [REQS-1:0] elig,
    input  wire [REQS-1:0] behind,
    input  wire [REQS-1:0] credit,
    input  wire [REQS-1:0] credit_next,
    input  wire [REQS-1:0] borrow_next,
    output wire [REQS-1:0] gnt
);

  localparam [3:0] GUAR_RUN_MAX = 4'd15;

  reg [REQS-1:0] guar_last_q;
  reg [REQS-1:0] share_last_q;
  reg [     3:0] guar_run_q;

  // round robin after the last winner of a class
  function [REQS-1:0] pick;
    input [REQS-1:0] req;
    input [REQS-1:0] last;
    reg [REQS-1:0] after;
    reg [REQS-1:0] upper;
    integer j;
    begin
      after = {REQS{1'b0}};
      for (j = 1; j < REQS; j = j + 1) begin
        after[j] = after[j-1] | last[j-1];
      end
      upper = req & after;
      if (upper != {REQS{1'b0}}) begin
        pick = upper & (~upper + 1'b1);
      end else begin
        pick = req & (~req + 1'b1);
      end
    end
  endfunction

  // After 15 guarantee grants in a row a requester that is not behind takes the
  // turn as a share grant. Outside a guarantee turn every eligible requester is
  // in open_req, so the share class always draws from it.
  wire [REQS-1:0] guar_req = elig & behind;
  wire [REQS-1:0] open_req = elig & ~behind;
  wire [REQS-1:0] share_req = open_req & credit;
  wire [REQS-1:0] next_req = open_req & credit_next;
  wire [REQS-1:0] ahead_req = open_req & borrow_next;
  wire            run_full = guar_run_q == GUAR_RUN_MAX;
  wire            use_guar = guar_req != {REQS{1'b0}} && !(run_full && open_req != {REQS{1'b0}});
  wire            use_credit = share_req != {REQS{1'b0}};
  wire            use_next = next_req != {REQS{1'b0}};
  wire            use_ahead = ahead_req != {REQS{1'b0}};

  // The classes after the guarantees need no round start. In a round-start cycle
  // no eligible requester holds credit, so the next-round classes hold the new
  // round's credit holders and borrowers.
  assign gnt = use_guar ? pick(
      guar_req, guar_last_q
  ) : use_credit ? pick(
      share_req, share_last_q
  ) : use_next ? pick(
      next_req, share_last_q
  ) : use_ahead ? pick(
      ahead_req, share_last_q
  ) : pick(
      open_req, share_last_q
  );

  // guarantee grants in a row, held over cycles without a grant
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guar_last_q  <= {REQS{1'b0}};
      share_last_q <= {REQS{1'b0}};
      guar_run_q   <= 4'd0;
    end else if (use_guar) begin
      guar_last_q <= gnt;
      guar_run_q  <= run_full ? GUAR_RUN_MAX : guar_run_q + 4'd1;
    end else if (elig != {REQS{1'b0}}) begin
      share_last_q <= gnt;
      guar_run_q   <= 4'd0;
    end
  end

endmodule
