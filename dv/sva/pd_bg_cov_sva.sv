module pd_bg_san_cov_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        bg_san_busy,
    input logic [21:0] san_acked
);

  // no disable, because the sanitize is seen in the cycle before rst_n falls
  c_san_reset :
  cover property (@(posedge clk) rst_n && bg_san_busy && (san_acked > 22'd1000) ##1 !rst_n);

endmodule

bind pd_bg_san pd_bg_san_cov_sva u_pd_bg_san_cov_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .bg_san_busy(bg_san_busy),
    .san_acked  (san_acked)
);

module pd_bg_scrub_cov_sva #(
    parameter int SLOTS = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         scrub_pos_we,
    input logic [                 31:0] scrub_pos,
    input logic [$clog2(2*SLOTS+1)-1:0] scrub_in_flight,
    input logic [                 15:0] scrub_passes
);

  logic        pos_we_q;
  logic [31:0] pos_q;
  logic [15:0] passes_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_we_q <= 1'b1;
      pos_q    <= '0;
      passes_q <= '0;
    end else begin
      pos_we_q <= scrub_pos_we;
      pos_q    <= scrub_pos;
      passes_q <= scrub_passes;
    end
  end

  // every slot of both channels
  c_scrub_slots_full :
  cover property (@(posedge clk) disable iff (!rst_n) 32'(scrub_in_flight) == 2 * SLOTS);

  c_scrub_wrap :
  cover property (@(posedge clk) disable iff (!rst_n) scrub_passes != passes_q);

  // the walk moves on by more than one line only past a block it does not scrub
  c_scrub_skip :
  cover property (@(posedge clk) disable iff (!rst_n)
    !pos_we_q && (scrub_pos != pos_q) && (scrub_pos != pos_q + 32'd1));

endmodule

bind pd_bg_scrub pd_bg_scrub_cov_sva #(
    .SLOTS(SLOTS)
) u_pd_bg_scrub_cov_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .scrub_pos_we   (scrub_pos_we),
    .scrub_pos      (scrub_pos),
    .scrub_in_flight(scrub_in_flight),
    .scrub_passes   (scrub_passes)
);
