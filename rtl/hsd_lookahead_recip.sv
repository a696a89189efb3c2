// Normalized reciprocal of a positive integer by an interpolated table, two register stages.
module hsd_lookahead_recip
  import hsd_lookahead_pkg::*;
#(
    parameter  int unsigned VALUE_W = 41,
    localparam int unsigned BITS_W  = $clog2(VALUE_W + 1)
) (
    input  logic                  clk,
    input  logic                  in_en,
    input  logic [   VALUE_W-1:0] in_value,   // at least 1
    input  logic                  mid_en,
    output logic [LA_RECIP_W-1:0] out_recip,  // 2^(18 + b - 1) / value
    output logic [    BITS_W-1:0] out_bits    // b, the bit length of the value
);

  localparam int unsigned FRACTION_W = LA_RECIP_INDEX_W + LA_RECIP_STEP_W;
  localparam int unsigned NORM_W = (VALUE_W > FRACTION_W) ? VALUE_W : FRACTION_W + 1;
  localparam int unsigned SLOPE_W = LA_RECIP_W;
  localparam int unsigned TERM_W = SLOPE_W + LA_RECIP_STEP_W;

  logic [BITS_W-1:0] bits;
  // The leading one and the bits past the interpolation drop out.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NORM_W-1:0] normal;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LA_RECIP_INDEX_W-1:0] index_q;
  logic [LA_RECIP_STEP_W-1:0] step_q;
  logic [LA_RECIP_W-1:0] point;
  logic [LA_RECIP_W-1:0] next_point;
  logic [TERM_W-1:0] term;

  // LEADING ONE
  always_comb begin
    bits = '0;
    for (int unsigned b = 0; b < VALUE_W; b++) begin
      if (in_value[b]) begin
        bits = BITS_W'(b + 1);
      end
    end
  end

  // The bits below the leading one, padded with zeros for a short value
  assign normal = NORM_W'(in_value) << (BITS_W'(NORM_W) - bits);

  always_ff @(posedge clk) begin
    if (in_en) begin
      index_q  <= normal[NORM_W-2-:LA_RECIP_INDEX_W];
      step_q   <= normal[NORM_W-2-LA_RECIP_INDEX_W-:LA_RECIP_STEP_W];
      out_bits <= bits;
    end
  end

  // INTERPOLATION
  hsd_lookahead_recip_rom u_rom (
      .index(index_q),
      .value(point),
      .next (next_point)
  );

  assign term = TERM_W'(point - next_point) * TERM_W'(step_q) + TERM_W'(1 << (LA_RECIP_STEP_W - 1));

  always_ff @(posedge clk) begin
    if (mid_en) begin
      out_recip <= point - LA_RECIP_W'(term >> LA_RECIP_STEP_W);
    end
  end

endmodule
