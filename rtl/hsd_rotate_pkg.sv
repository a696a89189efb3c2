// Widths and label arithmetic shared by rotation's cost and leaf logic.
package hsd_rotate_pkg;

  import hsd_pkg::*;

  // WIDTHS
  localparam int unsigned LEVEL_BITS = 8;  // bits of one symbol at 256-QAM
  localparam int unsigned DIM_BITS = LEVEL_BITS / 2;
  localparam int unsigned DIM_COST_W = COST_W + 2;  // cost of one dimension
  localparam int unsigned SYM_COST_W = COST_W + 3;  // cost of one symbol
  localparam int unsigned NV_MANT_W = 12;
  localparam int unsigned COST_SHIFT_W = 6;
  localparam int unsigned NUM_AMPS = 16;  // odd amplitudes -15 to 15
  localparam int unsigned AMP_POS_W = $clog2(NUM_AMPS);

  typedef logic signed [LLR_W-1:0] apr_t;
  typedef apr_t [LEVEL_BITS-1:0] level_apr_t;
  typedef cost_t [LEVEL_BITS-1:0] level_cost_t;

  // Cost arithmetic of one RE, common to every bit
  typedef struct packed {
    logic [NV_MANT_W-1:0] mant;  // nv_m, 0 taken as 1
    logic [COST_SHIFT_W-1:0] shift;  // nv_e + 2 sh + 4 - FA
  } cost_scale_t;

  // FUNCTIONS
  // Functions with branches set a result and return it once, because the
  // coverage tool counts no arm that ends in a return.

  // NR Gray bits of one amplitude, bit d of the dimension (b0 or b1 for d = 0) at position d
  function automatic logic [DIM_BITS-1:0] amp_bits(input logic [3:0] qm, input amp_t amp);
    logic [AMP_W-1:0] mag;
    logic [DIM_BITS-1:0] bits;
    mag = amp[AMP_W-1] ? -amp : amp;
    bits = '0;
    bits[0] = amp[AMP_W-1];
    case (qm)
      4'd2: ;
      4'd4: bits[1] = mag == 5'd3;
      4'd6: begin
        bits[1] = mag >= 5'd5;
        bits[2] = mag == 5'd1 || mag == 5'd7;
      end
      default: begin
        bits[1] = mag >= 5'd9;
        bits[2] = mag == 5'd1 || mag == 5'd3 || mag == 5'd13 || mag == 5'd15;
        bits[3] = mag == 5'd1 || mag == 5'd7 || mag == 5'd9 || mag == 5'd15;
      end
    endcase
    return bits;
  endfunction

  // Cost of one dimension's amplitude; part 0 is in-phase, 1 quadrature.
  // Bits past the modulation carry zero cost, so they need no mask.
  function automatic logic [DIM_COST_W-1:0] dim_cost(
      input logic [3:0] qm, input amp_t amp, input int unsigned part, input level_cost_t cost,
      input logic [LEVEL_BITS-1:0] prefer);
    logic [  DIM_BITS-1:0] bits;
    logic [DIM_COST_W-1:0] sum;
    bits = amp_bits(qm, amp);
    sum  = '0;
    for (int unsigned d = 0; d < DIM_BITS; d++) begin
      if (bits[d] != prefer[2*d+part]) begin
        sum = sum + DIM_COST_W'(cost[2*d+part]);
      end
    end
    return sum;
  endfunction

endpackage
