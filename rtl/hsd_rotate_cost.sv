// A priori costs and preferred bits of one level, two register stages.
module hsd_rotate_cost
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
(
    input  logic                         clk,
    input  logic                         en,
    input  level_apr_t                   apr,
    input  cost_scale_t                  scale,
    output level_cost_t                  cost,
    output logic        [LEVEL_BITS-1:0] prefer
);

  localparam int unsigned MAG_W = LLR_W - 1;
  localparam int unsigned PROD_W = MAG_W + NV_MANT_W;
  localparam int unsigned ROUND_POS = 19;  // half of the unit below the cost's LSB
  localparam int unsigned SHIFT_LIMIT = COST_W + ROUND_POS + 1;  // saturates any nonzero product
  localparam int unsigned SHIFTED_W = PROD_W + SHIFT_LIMIT - 1;
  localparam int unsigned ROUNDED_W = SHIFTED_W - ROUND_POS + 1;

  logic [LEVEL_BITS-1:0][MAG_W-1:0] magnitude;
  logic [LEVEL_BITS-1:0][PROD_W-1:0] prod_q1;
  logic [LEVEL_BITS-1:0] prefer_q1;
  logic [COST_SHIFT_W-1:0] shift_q1;

  // MAGNITUDE TIMES MANTISSA
  // -128 is read as -127, so the magnitude fits seven bits.
  always_comb begin
    for (int unsigned b = 0; b < LEVEL_BITS; b++) begin
      if (apr[b] == apr_t'(-128)) begin
        magnitude[b] = MAG_W'(127);
      end else if (apr[b] < 0) begin
        magnitude[b] = MAG_W'($unsigned(-apr[b]));
      end else begin
        magnitude[b] = MAG_W'($unsigned(apr[b]));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      for (int unsigned b = 0; b < LEVEL_BITS; b++) begin
        prod_q1[b]   <= PROD_W'(magnitude[b]) * PROD_W'(scale.mant);
        prefer_q1[b] <= apr[b] < 0;
      end
      shift_q1 <= scale.shift;
    end
  end

  // SCALE, ROUND AND SATURATE
  // The shift is the exponent less 16 + FA, raised by 20 so that it is never
  // negative. The result is then taken above bit 20 with a half added at
  // bit 19, which is the specification's rounding.
  for (genvar b = 0; b < LEVEL_BITS; b++) begin : g_bit
    // The bits below the rounding position drop out.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SHIFTED_W-1:0] shifted;
    logic [ROUNDED_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    logic saturate;

    assign shifted = SHIFTED_W'(prod_q1[b]) << shift_q1;
    assign rounded = ROUNDED_W'(shifted[SHIFTED_W-1:ROUND_POS]) + 1'b1;
    assign saturate = (shift_q1 >= COST_SHIFT_W'(SHIFT_LIMIT) && prod_q1[b] != '0)
        || rounded[ROUNDED_W-1:COST_W+1] != '0;

    always_ff @(posedge clk) begin
      if (en) begin
        if (saturate) begin
          cost[b] <= COST_MAX;
        end else begin
          cost[b] <= rounded[COST_W:1];
        end
        prefer[b] <= prefer_q1[b];
      end
    end
  end

endmodule
