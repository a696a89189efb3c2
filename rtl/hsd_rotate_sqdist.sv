// Squared distance of one dimension to a lattice amplitude, three register stages.
module hsd_rotate_sqdist
  import hsd_pkg::*;
(
    input  logic    clk,
    input  logic    en,
    input  e_part_t num,
    input  r_part_t diag,
    input  amp_t    amp,
    output dist_t   sq_dist
);

  localparam int unsigned DIFF_W = E_W + 1;
  localparam int unsigned SPLIT = 12;  // low part of the difference
  localparam int unsigned KEEP_W = 2 * SPLIT + 1;  // differences squared exactly
  localparam int unsigned HIGH_W = KEEP_W - SPLIT;
  localparam int unsigned SUM_W = 2 * KEEP_W;
  localparam int unsigned DIST_SHIFT = 16;

  logic signed [DIFF_W-1:0] diff_q1;

  logic in_range;
  logic signed [HIGH_W-1:0] high;
  logic [SPLIT-1:0] low;
  logic in_range_q2;
  logic signed [2*HIGH_W-1:0] high_high_q2;
  logic signed [HIGH_W+SPLIT:0] high_low_q2;
  logic [2*SPLIT-1:0] low_low_q2;

  // The low bits fall below the distance scale and the sign is always clear.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SUM_W-1:0] square;
  /* verilator lint_on UNUSEDSIGNAL */

  // DIFFERENCE
  always_ff @(posedge clk) begin
    if (en) begin
      diff_q1 <= DIFF_W'(num) - DIFF_W'(diag) * DIFF_W'(amp);
    end
  end

  // PARTIAL SQUARES
  // Only differences inside 25 bits are squared, because any larger one
  // saturates the distance anyway.
  assign in_range = (diff_q1 >= -(DIFF_W'(1) <<< (KEEP_W - 1)))
      && (diff_q1 < (DIFF_W'(1) <<< (KEEP_W - 1)));
  assign high = $signed(diff_q1[KEEP_W-1:SPLIT]);
  assign low = diff_q1[SPLIT-1:0];

  always_ff @(posedge clk) begin
    if (en) begin
      in_range_q2  <= in_range;
      high_high_q2 <= (2 * HIGH_W)'(high) * (2 * HIGH_W)'(high);
      high_low_q2  <= (HIGH_W + SPLIT + 1)'(high) * (HIGH_W + SPLIT + 1)'($signed({1'b0, low}));
      low_low_q2   <= (2 * SPLIT)'(low) * (2 * SPLIT)'(low);
    end
  end

  // SUM AND SATURATION
  assign square = (SUM_W'(high_high_q2) <<< (2 * SPLIT))
      + (SUM_W'(high_low_q2) <<< (SPLIT + 1))
      + $signed(
      SUM_W'(low_low_q2)
  );

  always_ff @(posedge clk) begin
    if (en) begin
      if (!in_range_q2 || square[SUM_W-2:D_W+DIST_SHIFT] != '0) begin
        sq_dist <= DMAX;
      end else begin
        sq_dist <= square[D_W+DIST_SHIFT-1:DIST_SHIFT];
      end
    end
  end

endmodule
