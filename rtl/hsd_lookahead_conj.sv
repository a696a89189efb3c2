// Exact product conj(n) x of a Schur column entry and a complex value, in halves of x, one register stage.
module hsd_lookahead_conj
  import hsd_lookahead_pkg::*;
#(
    parameter  int unsigned VALUE_W = 26,
    localparam int unsigned PROD_W  = LA_NUM_W + VALUE_W + 2
) (
    input  logic                      clk,
    input  logic                      en,
    input  la_num_t                   in_column,
    input  logic signed [VALUE_W-1:0] in_re,
    input  logic signed [VALUE_W-1:0] in_im,
    output logic signed [ PROD_W-1:0] out_re,
    output logic signed [ PROD_W-1:0] out_im
);

  // The low half of x is unsigned and the high half carries the sign, so
  // each multiplier is about half as wide as x.
  localparam int unsigned LOW_W = VALUE_W / 2;
  localparam int unsigned HIGH_W = VALUE_W - LOW_W;
  localparam int unsigned HALF_PROD_W = LA_NUM_W + HIGH_W + 1;

  typedef logic signed [HALF_PROD_W-1:0] half_t;
  typedef logic signed [PROD_W-1:0] full_t;

  half_t rr_low_q, rr_high_q, ii_low_q, ii_high_q;
  half_t ri_low_q, ri_high_q, ir_low_q, ir_high_q;

  always_ff @(posedge clk) begin
    if (en) begin
      rr_low_q  <= half_t'(in_column.re) * half_t'($signed({1'b0, in_re[LOW_W-1:0]}));
      rr_high_q <= half_t'(in_column.re) * half_t'($signed(in_re[VALUE_W-1:LOW_W]));
      ii_low_q  <= half_t'(in_column.im) * half_t'($signed({1'b0, in_im[LOW_W-1:0]}));
      ii_high_q <= half_t'(in_column.im) * half_t'($signed(in_im[VALUE_W-1:LOW_W]));
      ri_low_q  <= half_t'(in_column.re) * half_t'($signed({1'b0, in_im[LOW_W-1:0]}));
      ri_high_q <= half_t'(in_column.re) * half_t'($signed(in_im[VALUE_W-1:LOW_W]));
      ir_low_q  <= half_t'(in_column.im) * half_t'($signed({1'b0, in_re[LOW_W-1:0]}));
      ir_high_q <= half_t'(in_column.im) * half_t'($signed(in_re[VALUE_W-1:LOW_W]));
    end
  end

  // conj(n) x = (nr xr + ni xi) + j (nr xi - ni xr)
  assign out_re = ((full_t'(rr_high_q) + full_t'(ii_high_q)) <<< LOW_W) + full_t'(rr_low_q) + full_t'(ii_low_q);
  assign out_im = ((full_t'(ri_high_q) - full_t'(ir_high_q)) <<< LOW_W) + full_t'(ri_low_q) - full_t'(ir_low_q);

endmodule
