module pd_sf_trk_pick #(
    parameter N = 64,
    parameter ID_W = 6
) (
    input  wire [   N-1:0] req,
    input  wire [   N-1:0] above,
    output wire [   N-1:0] grant,
    output reg  [ID_W-1:0] grant_id,
    output wire            grant_vld,
    output wire [   N-1:0] grant_above
);

  // bit k of the result is set when any bit below k is set
  function [N-1:0] any_below;
    input [N-1:0] vec;
    integer step;
    begin
      any_below = vec << 1;
      for (step = 1; step < N; step = step * 2) begin
        any_below = any_below | (any_below << step);
      end
    end
  endfunction

  // lowest request at or above the pointer, else the lowest request
  wire [N-1:0] req_above = req & above;
  wire [N-1:0] first_above = req_above & ~any_below(req_above);
  wire [N-1:0] first_any = req & ~any_below(req);

  assign grant = (|req_above) ? first_above : first_any;
  assign grant_vld = |req;
  assign grant_above = any_below(grant);

  always @(*) begin : encode
    integer k;
    grant_id = {ID_W{1'b0}};
    for (k = 0; k < N; k = k + 1) begin
      if (grant[k]) begin
        grant_id = grant_id | k[ID_W-1:0];
      end
    end
  end

endmodule
