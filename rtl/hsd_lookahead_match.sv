// Matched filter z_l 2^sh of one RE in chain units, two antennas a cycle.
module hsd_lookahead_match
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,   // first of two cycles with stable inputs
    input  ant_vec_t [MAX_LAYERS-1:0] in_h,
    input  ant_vec_t                  in_y,
    input  logic     [           3:0] in_sh,
    output logic                      out_valid,
    output la_z_t    [MAX_LAYERS-1:0] out_z
);

  localparam int unsigned HALF_ANT = NUM_ANT / 2;
  localparam int unsigned PROD_W = 2 * IN_W + 1;
  localparam int unsigned PAIR_W = PROD_W + 1;
  // Z = rnd(zr, 12 - 2 sh) is taken as rnd(zr 2^18, 30 - 2 sh), whose
  // shift is never negative.
  localparam int unsigned RAISE = 2 * 15 - LA_CHAIN_SHIFT;
  localparam int unsigned RAISED_W = LA_MATCH_W + RAISE + 1;

  typedef logic signed [PAIR_W-1:0] pair_part_t;
  typedef logic signed [RAISED_W-1:0] raised_t;

  logic second_q;
  logic sum_q;
  pair_part_t [MAX_LAYERS-1:0][1:0] pair;
  pair_part_t [MAX_LAYERS-1:0][1:0] first_q;
  pair_part_t [MAX_LAYERS-1:0][1:0] second_pair_q;
  logic [3:0] sh_q;
  in_cplx_t [HALF_ANT-1:0] y_half;
  in_cplx_t [MAX_LAYERS-1:0][HALF_ANT-1:0] h_half;

  // PHASES
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= 1'b0;
      sum_q <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      second_q <= in_valid;
      sum_q <= second_q;
      out_valid <= sum_q;
    end
  end

  // PRODUCTS
  // Antennas 0 and 1 in the first cycle, 2 and 3 in the second, on the same
  // multipliers.
  for (genvar i = 0; i < HALF_ANT; i++) begin : g_half
    assign y_half[i] = second_q ? in_y[HALF_ANT+i] : in_y[i];
    for (genvar l = 0; l < MAX_LAYERS; l++) begin : g_layer
      assign h_half[l][i] = second_q ? in_h[l][HALF_ANT+i] : in_h[l][i];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      pair[l] = '0;
      for (int unsigned i = 0; i < HALF_ANT; i++) begin
        pair[l][0] += PAIR_W'(PROD_W'(h_half[l][i].re) * PROD_W'(y_half[i].re)
            + PROD_W'(h_half[l][i].im) * PROD_W'(y_half[i].im));
        pair[l][1] += PAIR_W'(PROD_W'(h_half[l][i].re) * PROD_W'(y_half[i].im)
            - PROD_W'(h_half[l][i].im) * PROD_W'(y_half[i].re));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_q <= pair;
    end
    if (second_q) begin
      second_pair_q <= pair;
      sh_q <= in_sh;
    end
  end

  // SUM AND EXPONENT
  // H comes normalized, so |H| < 2^(16 - sh) and Z stays within 2^36
  // although the shift alone could take it far past.
  always_ff @(posedge clk) begin
    if (sum_q) begin
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        out_z[l].re <= chain_units(raised_t'(first_q[l][0]) + raised_t'(second_pair_q[l][0]), sh_q);
        out_z[l].im <= chain_units(raised_t'(first_q[l][1]) + raised_t'(second_pair_q[l][1]), sh_q);
      end
    end
  end

  function automatic la_z_part_t chain_units(input raised_t matched, input logic [3:0] sh);
    logic [4:0] shift;
    raised_t raised;
    shift  = 5'(RAISE + LA_CHAIN_SHIFT) - {sh, 1'b0};
    raised = matched <<< RAISE;
    if (shift == '0) begin
      return la_z_part_t'(raised);
    end
    return la_z_part_t'((raised + (raised_t'(1) <<< (shift - 1'b1))) >>> shift);
  endfunction

endmodule
