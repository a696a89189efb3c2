// Mean and variance of one PAM dimension from its bit moments, one dimension a cycle.
module hsd_lookahead_dim
  import hsd_lookahead_pkg::*;
(
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  logic     [            2:0] in_half,   // bits of the dimension, 1 to 4
    input  la_tau_t  [LA_DIM_BITS-1:0] in_tau,    // bit 0 first
    input  la_rho_t  [LA_DIM_BITS-1:0] in_rho,
    output la_mean_t                   out_mean,
    output la_var_t                    out_var
);

  localparam int unsigned PROD_W = LA_TAU_W + LA_MU_W + 1;
  localparam int unsigned SQ_PROD_W = 2 * LA_MU_W;
  localparam int unsigned RHO_PROD_W = LA_RHO_W + LA_SQ_W;
  localparam int unsigned SUM_W = RHO_PROD_W + 2;
  localparam logic [LA_MU_W-1:0] ONE = LA_MU_W'(1) << LA_MOMENT_FRAC;

  typedef logic [LA_MU_W-1:0] mu_t;
  typedef logic [LA_SQ_W-1:0] sq_t;

  logic [LA_DIM_LATENCY-1:1] valid_q;

  la_tau_t [LA_DIM_BITS-1:0] tau_top;
  la_rho_t [LA_DIM_BITS-1:0] rho_top;

  la_tau_t [LA_DIM_BITS-1:0] tau_q[1:3];
  la_rho_t [LA_DIM_BITS-1:0] rho_q[1:4];
  logic [2:0] half_q[1:3];
  mu_t mu1_q[1:3];
  mu_t mu2_q[2:3];
  mu_t mu3_q3;
  sq_t sq1_q[2:3];
  sq_t sq2_q3;
  la_mean_t mean_q[4:6];
  sq_t [LA_DIM_BITS-1:1] sq_q4;
  logic [LA_DIM_BITS-1:0][RHO_PROD_W-1:0] rho_prod_q5;
  mu_t mu_last;
  la_tau_t tau_last;

  // VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LA_DIM_LATENCY-2:1], in_valid};
    end
  end

  // TOP ALIGNMENT
  // Entry j is bit h-1-j, so the recurrence starts at entry 0 for every
  // modulation and entries past the dimension's bits are zero.
  always_comb begin
    tau_top = '0;
    rho_top = '0;
    for (int unsigned j = 0; j < LA_DIM_BITS; j++) begin
      if (j < int'(in_half)) begin
        tau_top[j] = in_tau[int'(in_half)-1-j];
        rho_top[j] = in_rho[int'(in_half)-1-j];
      end
    end
  end

  // STAGE 1, TOP MULTIPLIER
  always_ff @(posedge clk) begin
    if (in_valid) begin
      mu1_q[1]  <= mu_t'(ONE << 1) - mu_t'(tau_top[0]);
      tau_q[1]  <= tau_top;
      rho_q[1]  <= rho_top;
      half_q[1] <= in_half;
    end
  end

  // STAGES 2 AND 3, RECURRENCE AND SQUARES
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      mu2_q[2] <= mu_t'(ONE << 2) - mu_t'(round_frac(
          PROD_W'(tau_q[1][1]) * PROD_W'($signed({1'b0, mu1_q[1]}))
      ));
      sq1_q[2] <= square_frac(mu1_q[1]);
      mu1_q[2] <= mu1_q[1];
      tau_q[2] <= tau_q[1];
      rho_q[2] <= rho_q[1];
      half_q[2] <= half_q[1];
    end
    if (valid_q[2]) begin
      mu3_q3 <= mu_t'(ONE << 3) - mu_t'(round_frac(
          PROD_W'(tau_q[2][2]) * PROD_W'($signed({1'b0, mu2_q[2]}))
      ));
      sq2_q3 <= square_frac(mu2_q[2]);
      sq1_q[3] <= sq1_q[2];
      mu1_q[3] <= mu1_q[2];
      mu2_q[3] <= mu2_q[2];
      tau_q[3] <= tau_q[2];
      rho_q[3] <= rho_q[2];
      half_q[3] <= half_q[2];
    end
  end

  // STAGE 4, MEAN
  // The mean is the top bit's moment times the multiplier below it; with
  // one bit that is 2^16 and the mean is the moment itself.
  always_comb begin
    case (half_q[3])
      3'd1: begin
        mu_last  = ONE;
        tau_last = tau_q[3][0];
      end
      3'd2: begin
        mu_last  = mu1_q[3];
        tau_last = tau_q[3][1];
      end
      3'd3: begin
        mu_last  = mu2_q[3];
        tau_last = tau_q[3][2];
      end
      default: begin
        mu_last  = mu3_q3;
        tau_last = tau_q[3][3];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mean_q[4] <= la_mean_t'(round_frac(PROD_W'(tau_last) * PROD_W'($signed({1'b0, mu_last}))));
      sq_q4 <= {square_frac(mu3_q3), sq2_q3, sq1_q[3]};
      rho_q[4] <= rho_q[3];
    end
  end

  // STAGES 5 AND 6, VARIANCE
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      rho_prod_q5[0] <= RHO_PROD_W'(rho_q[4][0]) << LA_MOMENT_FRAC;
      for (int unsigned j = 1; j < LA_DIM_BITS; j++) begin
        rho_prod_q5[j] <= RHO_PROD_W'(rho_q[4][j]) * RHO_PROD_W'(sq_q4[j]);
      end
      mean_q[5] <= mean_q[4];
    end
    if (valid_q[5]) begin
      out_var <= la_var_t'((SUM_W'(rho_prod_q5[0]) + SUM_W'(rho_prod_q5[1]) + SUM_W'(rho_prod_q5[2])
          + SUM_W'(rho_prod_q5[3]) + SUM_W'(1 << (LA_MOMENT_FRAC - 1))) >> LA_MOMENT_FRAC);
      mean_q[6] <= mean_q[5];
    end
  end

  assign out_mean = mean_q[6];

  // (p + 2^15) >> 16, floor
  function automatic logic signed [PROD_W-1:0] round_frac(input logic signed [PROD_W-1:0] product);
    return (product + PROD_W'(1 << (LA_MOMENT_FRAC - 1))) >>> LA_MOMENT_FRAC;
  endfunction

  function automatic sq_t square_frac(input mu_t mu);
    logic [SQ_PROD_W-1:0] square;
    square = SQ_PROD_W'(mu) * SQ_PROD_W'(mu);
    return sq_t'((square + SQ_PROD_W'(1 << (LA_MOMENT_FRAC - 1))) >> LA_MOMENT_FRAC);
  endfunction

endmodule
