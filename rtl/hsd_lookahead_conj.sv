// Product conj(u) v of an LDL^H factor and a complex value, in halves of v, one register stage.
module hsd_lookahead_conj
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned VALUE_W = 38,
    parameter int unsigned OUT_W   = VALUE_W  // low bits of the rounded product
) (
    input  logic                      clk,
    input  logic                      en,
    input  la_factor_t                in_factor,
    input  logic signed [VALUE_W-1:0] in_re,
    input  logic signed [VALUE_W-1:0] in_im,
    output logic signed [  OUT_W-1:0] out_re,     // round(Re conj(u) v / 2^16)
    output logic signed [  OUT_W-1:0] out_im
);

  // The low half of v is unsigned and the high half carries the sign, so
  // each multiplier is about half as wide as v.
  localparam int unsigned LOW_W = VALUE_W / 2;
  localparam int unsigned HIGH_W = VALUE_W - LOW_W;
  localparam int unsigned HALF_PROD_W = LA_FACTOR_W + HIGH_W + 1;
  localparam int unsigned FULL_W = LA_FACTOR_W + VALUE_W + 2;

  typedef logic signed [HALF_PROD_W-1:0] half_t;
  typedef logic signed [FULL_W-1:0] full_t;

  half_t rr_low_q, rr_high_q, ii_low_q, ii_high_q;
  half_t ri_low_q, ri_high_q, ir_low_q, ir_high_q;
  full_t sum_re, sum_im;

  always_ff @(posedge clk) begin
    if (en) begin
      rr_low_q  <= half_t'(in_factor.re) * half_t'($signed({1'b0, in_re[LOW_W-1:0]}));
      rr_high_q <= half_t'(in_factor.re) * half_t'($signed(in_re[VALUE_W-1:LOW_W]));
      ii_low_q  <= half_t'(in_factor.im) * half_t'($signed({1'b0, in_im[LOW_W-1:0]}));
      ii_high_q <= half_t'(in_factor.im) * half_t'($signed(in_im[VALUE_W-1:LOW_W]));
      ri_low_q  <= half_t'(in_factor.re) * half_t'($signed({1'b0, in_im[LOW_W-1:0]}));
      ri_high_q <= half_t'(in_factor.re) * half_t'($signed(in_im[VALUE_W-1:LOW_W]));
      ir_low_q  <= half_t'(in_factor.im) * half_t'($signed({1'b0, in_re[LOW_W-1:0]}));
      ir_high_q <= half_t'(in_factor.im) * half_t'($signed(in_re[VALUE_W-1:LOW_W]));
    end
  end

  // conj(u) v = (ur vr + ui vi) + j (ur vi - ui vr)
  assign sum_re = ((full_t'(rr_high_q) + full_t'(ii_high_q)) <<< LOW_W) + full_t'(rr_low_q) + full_t'(ii_low_q);
  assign sum_im = ((full_t'(ri_high_q) - full_t'(ir_high_q)) <<< LOW_W) + full_t'(ri_low_q) - full_t'(ir_low_q);

  assign out_re = OUT_W'((sum_re + full_t'(1 << (LA_FACTOR_FRAC - 1))) >>> LA_FACTOR_FRAC);
  assign out_im = OUT_W'((sum_im + full_t'(1 << (LA_FACTOR_FRAC - 1))) >>> LA_FACTOR_FRAC);

endmodule
