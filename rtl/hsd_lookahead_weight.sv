// Prior weight of one layer from its variance and the RE's noise variance, four register stages.
module hsd_lookahead_weight
  import hsd_lookahead_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  la_var_t           in_var,     // floored, at least 64
    input  logic       [11:0] in_nv_m,    // two cycles after in_valid, 0 taken as 1
    input  logic       [ 3:0] in_nv_e,    // three cycles after in_valid
    input  logic       [ 3:0] in_sh,      // three cycles after in_valid
    output la_weight_t        out_weight
);

  localparam int unsigned BITS_W = $clog2(LA_VAR_W + 1);
  localparam int unsigned PROD_W = 12 + LA_RECIP_W;
  // The shift runs from 37 up to 26 down, so the product is raised by 37 first.
  localparam int unsigned RAISE = 37;
  localparam int unsigned RAISED_W = PROD_W + RAISE + 1;
  localparam int unsigned SHIFT_W = 7;

  logic [3:1] valid_q;
  logic [LA_RECIP_W-1:0] recip;
  logic [BITS_W-1:0] bits;
  logic [BITS_W-1:0] bits_q3;
  logic [PROD_W-1:0] prod_q3;
  logic [SHIFT_W-1:0] shift;
  logic [RAISED_W-1:0] raised;
  logic [RAISED_W-1:0] rounded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:1], in_valid};
    end
  end

  // RECIPROCAL
  hsd_lookahead_recip #(
      .VALUE_W(LA_VAR_W)
  ) u_recip (
      .clk      (clk),
      .in_en    (in_valid),
      .in_value (in_var),
      .mid_en   (valid_q[1]),
      .out_recip(recip),
      .out_bits (bits)
  );

  // PRODUCT
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      prod_q3 <= PROD_W'((in_nv_m == '0) ? 12'd1 : in_nv_m) * PROD_W'(recip);
      bits_q3 <= bits;
    end
  end

  // SCALE, ROUND AND CAP
  // g = nv_m r 2^-(1 + b - nv_e - 2 sh), rounded half up when the shift is
  // to the right.
  assign shift = SHIFT_W'(RAISE + 1) + SHIFT_W'(bits_q3) - SHIFT_W'(in_nv_e) - SHIFT_W'({in_sh, 1'b0});
  assign raised = RAISED_W'(prod_q3) << RAISE;
  assign rounded = (shift == '0) ? raised : (raised + (RAISED_W'(1) << (shift - 1'b1))) >> shift;

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      out_weight <= (rounded > RAISED_W'(LA_WEIGHT_MAX)) ? LA_WEIGHT_MAX : la_weight_t'(rounded);
    end
  end

endmodule
