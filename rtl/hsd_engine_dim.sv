// Slice, threshold signs and amplitude offsets of one dimension of a level.
module hsd_engine_dim
  import hsd_pkg::*;
#(
    localparam int unsigned SIDE_MAX = 16,
    localparam int unsigned MULT_W = 24,
    localparam int unsigned DIFF_W = E_W + 1,
    localparam int unsigned SPAN = 2 * SIDE_MAX - 1,
    localparam int unsigned AMP_INDEX_W = 4
) (
    input  e_part_t                               x,
    input  logic    [   SIDE_MAX-1:0][MULT_W-1:0] mult,          // r times 0 to 15
    input  logic    [            3:0]             qm,
    output logic    [   SIDE_MAX-1:0][DIFF_W-1:0] dim_amp_diff,  // x - r t by amplitude index
    output logic    [       SPAN-1:0]             dim_above,     // x > r m, m = -15 .. 15
    output logic    [AMP_INDEX_W-1:0]             dim_slice
);

  logic [SPAN-1:0][DIFF_W-1:0] diff;
  logic [AMP_INDEX_W:0] count;
  int unsigned top;

  // OFFSETS
  always_comb begin
    for (int m = 0; m < int'(SPAN); m++) begin
      if (m < int'(SIDE_MAX) - 1) begin
        diff[m] = DIFF_W'(x) + DIFF_W'(mult[SIDE_MAX-1-m]);
      end else begin
        diff[m] = DIFF_W'(x) - DIFF_W'(mult[m-(SIDE_MAX-1)]);
      end
      dim_above[m] = !diff[m][DIFF_W-1] && (diff[m] != '0);
    end
  end

  // SLICE
  always_comb begin
    case (qm)
      4'd2: top = 1;
      4'd4: top = 3;
      4'd6: top = 7;
      default: top = 15;
    endcase
    count = '0;
    for (int m = -14; m <= 14; m += 2) begin
      if (m >= -int'(top) + 1 && m <= int'(top) - 1 && dim_above[m+int'(SIDE_MAX)-1]) begin
        count = count + 1'b1;
      end
    end
    dim_slice = count[AMP_INDEX_W-1:0];
  end

  // AMPLITUDE ORDER
  always_comb begin
    dim_amp_diff = '0;
    case (qm)
      4'd2: for (int a = 0; a < 2; a++) dim_amp_diff[a] = diff[2*a+14];
      4'd4: for (int a = 0; a < 4; a++) dim_amp_diff[a] = diff[2*a+12];
      4'd6: for (int a = 0; a < 8; a++) dim_amp_diff[a] = diff[2*a+8];
      default: for (int a = 0; a < 16; a++) dim_amp_diff[a] = diff[2*a];
    endcase
  end

endmodule
