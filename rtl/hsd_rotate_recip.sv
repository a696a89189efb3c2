// Reciprocal of the noise-variance mantissa by a pipelined restoring recurrence.
module hsd_rotate_recip
  import hsd_pkg::*;
#(
    localparam int unsigned MANT_W = 12,
    parameter int unsigned STEPS_PER_STAGE = 3,
    localparam int unsigned STEP_STAGES = INVN_W / STEPS_PER_STAGE,
    localparam int unsigned LATENCY = STEP_STAGES + 1
) (
    input  logic               clk,
    input  logic [LATENCY-1:0] en,    // one per register stage
    input  logic [ MANT_W-1:0] mant,
    output logic [ INVN_W-1:0] invn
);

  localparam int unsigned REM_W = MANT_W + 1;
  localparam int unsigned BL_W = $clog2(MANT_W + 1);

  logic [MANT_W-1:0] mant_nonzero;
  logic [BL_W-1:0] mant_bits;
  logic [MANT_W-1:0] divisor_q[LATENCY-1];
  logic [REM_W-1:0] rem_q[LATENCY-1];
  logic [INVN_W-1:0] quot_q[LATENCY];

  // NORMALIZATION
  // INVN = 2^(16 + bn) // nv_m equals 2^28 // d with d = nv_m shifted up to
  // 12 significant bits. The recurrence starts with the dividend bits above
  // quotient bit 17, which are 2^28 >> 17 = 2^11.
  assign mant_nonzero = (mant == '0) ? MANT_W'(1) : mant;

  always_comb begin
    mant_bits = '0;
    for (int unsigned b = 0; b < MANT_W; b++) begin
      if (mant_nonzero[b]) begin
        mant_bits = BL_W'(b + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en[0]) begin
      divisor_q[0] <= mant_nonzero << (BL_W'(MANT_W) - mant_bits);
      rem_q[0] <= REM_W'(1) << (MANT_W - 1);
      quot_q[0] <= '0;
    end
  end

  // QUOTIENT STEPS
  for (genvar s = 1; s < LATENCY; s++) begin : g_stage
    logic [ REM_W-1:0] rem_step [STEPS_PER_STAGE+1];
    logic [INVN_W-1:0] quot_step[STEPS_PER_STAGE+1];

    always_comb begin
      rem_step[0]  = rem_q[s-1];
      quot_step[0] = quot_q[s-1];
      for (int unsigned i = 0; i < STEPS_PER_STAGE; i++) begin
        if (rem_step[i] >= REM_W'(divisor_q[s-1])) begin
          rem_step[i+1]  = (rem_step[i] - REM_W'(divisor_q[s-1])) << 1;
          quot_step[i+1] = {quot_step[i][INVN_W-2:0], 1'b1};
        end else begin
          rem_step[i+1]  = rem_step[i] << 1;
          quot_step[i+1] = {quot_step[i][INVN_W-2:0], 1'b0};
        end
      end
    end

    always_ff @(posedge clk) begin
      if (en[s]) begin
        quot_q[s] <= quot_step[STEPS_PER_STAGE];
      end
    end

    if (s < LATENCY - 1) begin : g_rem
      always_ff @(posedge clk) begin
        if (en[s]) begin
          divisor_q[s] <= divisor_q[s-1];
          rem_q[s] <= rem_step[STEPS_PER_STAGE];
        end
      end
    end
  end

  assign invn = quot_q[LATENCY-1];

endmodule
