// Saturated squared offset of one dimension, the metric of square_dist.
module hsd_engine_square
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input  narrow_t offset,
    output dist_t   metric
);

  // Only bits 47 to 16 of the square are kept
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [2*NARROW_W-1:0] product;
  /* verilator lint_on UNUSEDSIGNAL */

  // Squaring the signed offset skips the negation that square_dist starts with
  assign product = offset.value * offset.value;
  assign metric  = offset.fits ? product[47:16] : DMAX;

endmodule
