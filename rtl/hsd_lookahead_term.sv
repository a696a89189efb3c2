// One elimination term rnd(sat(rnd(conj(n) x, b - 2)) r, 19), three register stages.
module hsd_lookahead_term
  import hsd_lookahead_pkg::*;
#(
    parameter  int unsigned VALUE_W = 26,
    parameter  int unsigned TERM_W  = 28,                    // saturation after the first rounding
    parameter  int unsigned OUT_W   = 26,                    // low bits of the result
    localparam int unsigned BITS_W  = $clog2(LA_DIAG_W + 1)
) (
    input  logic                         clk,
    input  logic                         product_en,
    input  logic                         round_en,    // a cycle after product_en
    input  logic                         scale_en,    // a cycle after round_en
    input  la_num_t                      in_column,
    input  logic signed [   VALUE_W-1:0] in_re,
    input  logic signed [   VALUE_W-1:0] in_im,
    input  logic        [    BITS_W-1:0] in_bits,     // b, with round_en
    input  logic        [LA_RECIP_W-1:0] in_recip,    // r, with scale_en
    output logic signed [     OUT_W-1:0] out_re,      // a cycle after scale_en
    output logic signed [     OUT_W-1:0] out_im
);

  // Every result fits its width at the end of the row, so the term is kept
  // modulo OUT_W and the row's sums wrap back into range.
  localparam int unsigned PROD_W = LA_NUM_W + VALUE_W + 2;
  localparam int unsigned SCALED_W = TERM_W + LA_RECIP_W + 1;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  localparam prod_t TERM_MAX = (prod_t'(1) <<< (TERM_W - 1)) - 1;
  localparam prod_t TERM_MIN = -(prod_t'(1) <<< (TERM_W - 1));

  prod_t product_re;
  prod_t product_im;
  term_t [1:0] term_q;
  scaled_t [1:0] scaled_q;

  // EXACT PRODUCT
  hsd_lookahead_conj #(
      .VALUE_W(VALUE_W)
  ) u_conj (
      .clk      (clk),
      .en       (product_en),
      .in_column(in_column),
      .in_re    (in_re),
      .in_im    (in_im),
      .out_re   (product_re),
      .out_im   (product_im)
  );

  // FIRST ROUNDING AND SCALE
  always_ff @(posedge clk) begin
    if (round_en) begin
      term_q[0] <= round_sat(product_re, in_bits);
      term_q[1] <= round_sat(product_im, in_bits);
    end
    if (scale_en) begin
      scaled_q[0] <= scaled_t'(term_q[0]) * scaled_t'($signed({1'b0, in_recip}));
      scaled_q[1] <= scaled_t'(term_q[1]) * scaled_t'($signed({1'b0, in_recip}));
    end
  end

  assign out_re = OUT_W'((scaled_q[0] + (scaled_t'(1) <<< (LA_SCALE_SHIFT - 1))) >>> LA_SCALE_SHIFT);
  assign out_im = OUT_W'((scaled_q[1] + (scaled_t'(1) <<< (LA_SCALE_SHIFT - 1))) >>> LA_SCALE_SHIFT);

  // sat_w(rnd(p, b - 2)), where b is at least 9 for a pivot at its floor
  function automatic term_t round_sat(input prod_t product, input logic [BITS_W-1:0] pivot_bits);
    prod_t rounded;
    logic [BITS_W-1:0] shift;
    shift   = pivot_bits - BITS_W'(LA_TERM_LEAD);
    rounded = (product + (prod_t'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > TERM_MAX) begin
      return term_t'(TERM_MAX);
    end else if (rounded < TERM_MIN) begin
      return term_t'(TERM_MIN);
    end
    return term_t'(rounded);
  endfunction

endmodule
