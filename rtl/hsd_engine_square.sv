// Saturated squared offset of one dimension, the metric of square_dist.
module hsd_engine_square
  import hsd_pkg::*;
#(
    localparam int unsigned DIFF_W   = E_W + 1,
    localparam int unsigned NARROW_W = 25
) (
    input  logic  [DIFF_W-1:0] offset,
    output dist_t              metric
);

  logic signed [  NARROW_W-1:0] narrow;
  // Only bits 47 to 16 of the square are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*NARROW_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         fits;

  // Squaring the signed offset skips the negation that square_dist starts
  // with. An offset of -2^24 fits 25 bits but must still saturate.
  assign narrow = offset[NARROW_W-1:0];
  assign product = narrow * narrow;
  assign fits = (offset[DIFF_W-1:NARROW_W-1] == '0 || offset[DIFF_W-1:NARROW_W-1] == '1)
      && !(offset[NARROW_W-1] && offset[NARROW_W-2:0] == '0);
  assign metric = fits ? product[47:16] : DMAX;

endmodule
