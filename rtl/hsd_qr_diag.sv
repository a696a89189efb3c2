// Exact diagonal root and reciprocal of one Cholesky row, by tables, Newton steps and corrections.
module hsd_qr_diag #(
    parameter  int unsigned DN_W    = 36,
    parameter  int unsigned SHIFT_W = 4,
    localparam int unsigned ROOT_W  = DN_W / 2,
    localparam int unsigned RECIP_W = ROOT_W + 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               adv,
    input  logic               in_valid,
    input  logic [   DN_W-1:0] dn,         // diagonal shifted left by twice the shift
    input  logic [SHIFT_W-1:0] shift,
    output logic [ ROOT_W-1:0] rdiag,      // isqrt of the diagonal, after stage 7
    output logic [RECIP_W-1:0] recip_est,  // reciprocal within one, after stage 9
    output logic               recip_up,   // add one to the estimate, after stage 11
    output logic               recip_down  // take one from the estimate, after stage 11
);

  localparam int unsigned STAGES = 11;
  localparam int unsigned SEED_W = 14;
  localparam int unsigned RSQRT_INDEX_W = 9;
  localparam int unsigned RECIP_INDEX_W = 8;
  localparam int unsigned EST_W = 38;  // root times 2^19
  localparam int unsigned EST_FRAC = 19;
  localparam int unsigned DELTA_W = 26;  // 2^32 minus the squared estimate
  localparam int unsigned HALF_W = 13;  // half of the estimate's 26 product bits
  localparam int unsigned PART_W = HALF_W + DELTA_W + 1;
  localparam int unsigned CORR_SHIFT = 21;
  localparam int unsigned REFINED_W = EST_W + CORR_SHIFT + 3;
  localparam int unsigned GUESS_W = ROOT_W + 1;
  localparam int unsigned RDELTA_W = 25;  // 2^32 minus twice root times seed
  localparam int unsigned TWO_W = 33;  // 2^32 plus that residual
  localparam int unsigned RECIP_FRAC = 28;
  localparam int unsigned PROD_W = ROOT_W + RECIP_W;
  localparam int unsigned NUMER_EXP = 2 * ROOT_W - 1;  // 2^35 over the normalized root
  localparam int unsigned CANDS = 3;  // guess minus one, guess, guess plus one
  localparam logic [SEED_W+TWO_W-1:0] RECIP_ROUND = 1 << (RECIP_FRAC - 1);

  logic [STAGES-2:0] valid_q;
  logic [STAGES-1:0] stage_en;

  // VALID CHAIN
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (adv) begin
      valid_q <= {valid_q[STAGES-3:0], in_valid};
    end
  end

  assign stage_en = {valid_q, in_valid} & {STAGES{adv}};

  // ROOT SEED
  logic        [ SEED_W-1:0] seed;
  logic        [ SEED_W-1:0] seed_q1;
  logic signed [   SEED_W:0] seed_neg_q1;
  logic        [   DN_W-1:0] dn_q1;
  logic        [SHIFT_W-1:0] shift_q1;

  hsd_qr_rsqrt_rom u_rsqrt_rom (
      .index(dn[DN_W-1-:RSQRT_INDEX_W]),
      .value(seed)
  );

  always_ff @(posedge clk) begin
    if (stage_en[0]) begin
      seed_q1     <= seed;
      seed_neg_q1 <= -$signed({1'b0, seed});
      dn_q1       <= dn;
      shift_q1    <= shift;
    end
  end

  // FIRST ESTIMATE
  logic        [  EST_W-1:0] est_q2;
  logic signed [   SEED_W:0] seed_neg_q2;
  logic        [   DN_W-1:0] dn_q2;
  logic        [SHIFT_W-1:0] shift_q2;

  always_ff @(posedge clk) begin
    if (stage_en[1]) begin
      est_q2      <= EST_W'(dn_q1[DN_W-1:12]) * EST_W'(seed_q1);
      seed_neg_q2 <= seed_neg_q1;
      dn_q2       <= dn_q1;
      shift_q2    <= shift_q1;
    end
  end

  // ROOT RESIDUAL
  // Only the low bits of 2^32 - est * seed are kept, because the residual is
  // below 2^24 for every table entry.
  logic signed [DELTA_W-1:0] delta;
  logic signed [DELTA_W-1:0] delta_q3;
  logic [EST_W-1:0] est_q3;
  logic [DN_W-1:0] dn_q3;
  logic [SHIFT_W-1:0] shift_q3;

  assign delta = DELTA_W'($signed({1'b0, est_q2[EST_W-1:18]})) * DELTA_W'(seed_neg_q2);

  always_ff @(posedge clk) begin
    if (stage_en[2]) begin
      delta_q3 <= delta;
      est_q3   <= est_q2;
      dn_q3    <= dn_q2;
      shift_q3 <= shift_q2;
    end
  end

  // ROOT NEWTON STEP
  // The correction product is formed in two halves of the estimate and
  // summed with it in the next stage, which keeps this stage's multiply short.
  logic signed [ PART_W-1:0] corr_high_q4;
  logic signed [ PART_W-1:0] corr_low_q4;
  logic        [  EST_W-1:0] est_q4;
  logic        [   DN_W-1:0] dn_q4;
  logic        [SHIFT_W-1:0] shift_q4;

  always_ff @(posedge clk) begin
    if (stage_en[3]) begin
      corr_high_q4 <= PART_W'($signed({1'b0, est_q3[EST_W-1-:HALF_W]})) * PART_W'(delta_q3);
      corr_low_q4  <= PART_W'($signed({1'b0, est_q3[EST_W-1-HALF_W-:HALF_W]})) * PART_W'(delta_q3);
      est_q4       <= est_q3;
      dn_q4        <= dn_q3;
      shift_q4     <= shift_q3;
    end
  end

  // ROOT GUESS
  // est + floor(corr / 2^21) + 2^18 is formed 2^21 times larger, where the
  // floor is exact because every other term is a multiple of 2^21.
  logic signed [EST_W+1:0] est_wide;
  logic signed [REFINED_W-1:0] refined;
  logic [GUESS_W-1:0] guess_q5;
  logic [DN_W-1:0] dn_q5;
  logic [SHIFT_W-1:0] shift_q5;

  assign est_wide = {2'b00, est_q4};
  assign refined = (REFINED_W'(est_wide) <<< CORR_SHIFT) + (REFINED_W'(corr_high_q4) <<< HALF_W)
      + REFINED_W'(corr_low_q4) + (REFINED_W'(1) <<< (EST_FRAC + CORR_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (stage_en[4]) begin
      guess_q5 <= GUESS_W'($unsigned(refined >>> (EST_FRAC + CORR_SHIFT)));
      dn_q5    <= dn_q4;
      shift_q5 <= shift_q4;
    end
  end

  // ROOT CANDIDATES
  // The reciprocal seeds of all three candidates are looked up before the
  // root is known, so the reciprocal starts one step earlier.
  logic [ROOT_W-1:0] mask;
  logic [ROOT_W-1:0] cand_root[CANDS];
  logic [ROOT_W-1:0] cand_masked[CANDS];
  logic [SEED_W-1:0] cand_seed[CANDS];
  logic [2*GUESS_W-1:0] square_q6;
  logic [GUESS_W-1:0] guess_q6;
  logic [ROOT_W-1:0] cand_root_q6[CANDS];
  logic [ROOT_W-1:0] cand_masked_q6[CANDS];
  logic [SEED_W-1:0] cand_seed_q6[CANDS];
  logic [DN_W-1:0] dn_q6;
  logic [SHIFT_W-1:0] shift_q6;

  assign mask = {ROOT_W{1'b1}} << shift_q5;

  for (genvar c = 0; c < CANDS; c++) begin : g_cand
    assign cand_root[c]   = ROOT_W'(guess_q5 + GUESS_W'(unsigned'(c)) - GUESS_W'(1'b1));
    assign cand_masked[c] = cand_root[c] & mask;

    hsd_qr_recip_rom u_recip_rom (
        .index(cand_masked[c][ROOT_W-2-:RECIP_INDEX_W]),
        .value(cand_seed[c])
    );
  end

  always_ff @(posedge clk) begin
    if (stage_en[5]) begin
      square_q6      <= guess_q5 * guess_q5;
      guess_q6       <= guess_q5;
      cand_root_q6   <= cand_root;
      cand_masked_q6 <= cand_masked;
      cand_seed_q6   <= cand_seed;
      dn_q6          <= dn_q5;
      shift_q6       <= shift_q5;
    end
  end

  // ROOT CORRECTION
  // The guess is within one of the true root over the whole input range,
  // which was checked exhaustively, so one step either way is enough.
  logic signed [2*GUESS_W+1:0] rem;
  logic [1:0] pick;
  logic [ROOT_W-1:0] root_masked_q7;
  logic [SEED_W-1:0] rseed_q7;
  logic signed [SEED_W:0] rseed_neg_q7;

  assign rem = $signed({{(2 * GUESS_W + 2 - DN_W) {1'b0}}, dn_q6}) - $signed({2'b00, square_q6});

  always_comb begin
    if (rem < 0) begin
      pick = 2'd0;
    end else if (rem >= $signed({{(GUESS_W + 1) {1'b0}}, guess_q6, 1'b1})) begin
      pick = 2'd2;
    end else begin
      pick = 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_en[6]) begin
      case (pick)
        2'd0: begin
          rdiag          <= cand_root_q6[0] >> shift_q6;
          root_masked_q7 <= cand_masked_q6[0];
          rseed_q7       <= cand_seed_q6[0];
          rseed_neg_q7   <= -$signed({1'b0, cand_seed_q6[0]});
        end
        2'd2: begin
          rdiag          <= cand_root_q6[2] >> shift_q6;
          root_masked_q7 <= cand_masked_q6[2];
          rseed_q7       <= cand_seed_q6[2];
          rseed_neg_q7   <= -$signed({1'b0, cand_seed_q6[2]});
        end
        default: begin
          rdiag          <= cand_root_q6[1] >> shift_q6;
          root_masked_q7 <= cand_masked_q6[1];
          rseed_q7       <= cand_seed_q6[1];
          rseed_neg_q7   <= -$signed({1'b0, cand_seed_q6[1]});
        end
      endcase
    end
  end

  // RECIPROCAL RESIDUAL
  logic signed [RDELTA_W-1:0] twice_neg;
  logic signed [RDELTA_W-1:0] rdelta_q8;
  logic [SEED_W-1:0] rseed_q8;
  logic [ROOT_W-1:0] root_q8;

  assign twice_neg = (RDELTA_W'($signed({1'b0, root_masked_q7})) * RDELTA_W'(rseed_neg_q7)) <<< 1;

  always_ff @(posedge clk) begin
    if (stage_en[7]) begin
      rdelta_q8 <= twice_neg;
      rseed_q8  <= rseed_q7;
      root_q8   <= root_masked_q7;
    end
  end

  // RECIPROCAL NEWTON STEP
  // 2^32 + rdelta is formed by wiring, because rdelta is below 2^24.
  logic [TWO_W-1:0] two_minus;
  logic [SEED_W+TWO_W-1:0] scaled;
  logic [ROOT_W-1:0] root_q9;

  assign two_minus = {
    ~rdelta_q8[RDELTA_W-1], {(TWO_W - RDELTA_W) {rdelta_q8[RDELTA_W-1]}}, rdelta_q8[RDELTA_W-2:0]
  };
  assign scaled = (SEED_W + TWO_W)'(rseed_q8) * (SEED_W + TWO_W)'(two_minus) + RECIP_ROUND;

  always_ff @(posedge clk) begin
    if (stage_en[8]) begin
      recip_est <= RECIP_W'(scaled >> RECIP_FRAC);
      root_q9   <= root_q8;
    end
  end

  // RECIPROCAL CHECK
  logic [PROD_W-1:0] prod_q10;
  logic [ROOT_W-1:0] root_q10;

  always_ff @(posedge clk) begin
    if (stage_en[9]) begin
      prod_q10 <= PROD_W'(root_q9) * PROD_W'(recip_est);
      root_q10 <= root_q9;
    end
  end

  // RECIPROCAL CORRECTION
  logic signed [PROD_W+1:0] recip_rem;

  assign recip_rem = $signed((PROD_W + 2)'(1) <<< NUMER_EXP) - $signed({2'b00, prod_q10});

  always_ff @(posedge clk) begin
    if (stage_en[10]) begin
      recip_down <= recip_rem < 0;
      recip_up   <= recip_rem >= $signed({{(PROD_W + 2 - ROOT_W) {1'b0}}, root_q10});
    end
  end

endmodule
