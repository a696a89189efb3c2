// Slice of one center numerator against the odd-amplitude thresholds.
module hsd_rotate_slice
  import hsd_pkg::*;
#(
    localparam int unsigned THR_HALF = 7,  // positive thresholds 2r to 14r
    localparam int unsigned THR_W = R_W + 4
) (
    input  e_part_t                           num,
    input  logic    [THR_HALF-1:0][THR_W-1:0] thr,      // thr[m] = r (2m + 2)
    input  amp_t                              amp_max,
    output amp_t                              amp
);

  localparam int unsigned NUM_THR = 2 * THR_HALF + 1;
  localparam int unsigned CMP_W = E_W + 1;
  localparam int unsigned COUNT_W = $clog2(NUM_THR + 1);

  logic [NUM_THR-1:0] above;
  logic [COUNT_W-1:0] count;
  logic signed [AMP_W:0] level;

  // THRESHOLD COMPARES
  // Bit m of above is set when num exceeds r (2m - 14). With r >= 0 the bits
  // form a thermometer, so a count gives the nearest odd amplitude of the
  // largest constellation, and a clamp gives that of the smaller ones.
  always_comb begin
    for (int unsigned m = 0; m < THR_HALF; m++) begin
      above[THR_HALF-1-m] = CMP_W'(num) > -CMP_W'($signed(thr[m]));
      above[THR_HALF+1+m] = CMP_W'(num) > CMP_W'($signed(thr[m]));
    end
    above[THR_HALF] = num > 0;
  end

  always_comb begin
    count = '0;
    for (int unsigned m = 0; m < NUM_THR; m++) begin
      count = count + COUNT_W'(above[m]);
    end
  end

  // CLAMP
  assign level = $signed((AMP_W + 1)'(2 * count) - (AMP_W + 1)'(NUM_THR));

  always_comb begin
    if (level > (AMP_W + 1)'(amp_max)) begin
      amp = amp_max;
    end else if (level < -(AMP_W + 1)'(amp_max)) begin
      amp = -amp_max;
    end else begin
      amp = AMP_W'(level);
    end
  end

endmodule
