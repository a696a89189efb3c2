// Lists of a level below the pending node: center, zigzag order and squared offsets.
module hsd_engine_level
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
#(
    localparam int unsigned TERMS = MAX_LAYERS - 1
) (
    input logic clk,
    input logic rst_n,

    // Stage 1: row of R and the symbols above the level
    input logic                  engine_level_valid_s1,
    input logic     [       3:0] engine_level_qm_s1,
    input yh_cplx_t              engine_level_yh_s1,
    input r_cplx_t  [ TERMS-1:0] engine_level_term_r_s1,
    input amp_t     [ TERMS-1:0] engine_level_term_t_s1,
    input amp_t     [ TERMS-1:0] engine_level_term_u_s1,
    input logic     [DIAG_W-1:0] engine_level_diag_s1,

    // Stage 3: register file entry, and the a priori costs of the level
    output level_entry_t                  level_engine_entry_s3,
    input  cost_t        [LEVEL_BITS-1:0] engine_level_cost_s3,
    input  logic         [LEVEL_BITS-1:0] engine_level_prefer_s3,

    // Stage 4: the first two zigzag positions of each dimension
    output index_t [1:0] level_engine_zi_s4,
    output index_t [1:0] level_engine_zq_s4,
    output dist_t  [1:0] level_engine_az_s4,
    output dist_t  [1:0] level_engine_bz_s4,
    output scost_t       level_engine_cost_s4  // cost of the slice
);

  // STAGE 1: center and odd multiples of r
  e_cplx_t center_s1;
  logic [ODD_MULTS-1:0][MULT_W-1:0] odd_s1;

  always_comb begin
    logic signed [31:0] sum_re, sum_im;
    sum_re = 32'(engine_level_yh_s1.re);
    sum_im = 32'(engine_level_yh_s1.im);
    for (int j = 0; j < int'(TERMS); j++) begin
      sum_re = sum_re - 32'(engine_level_term_r_s1[j].re) * 32'(engine_level_term_t_s1[j])
          + 32'(engine_level_term_r_s1[j].im) * 32'(engine_level_term_u_s1[j]);
      sum_im = sum_im - 32'(engine_level_term_r_s1[j].re) * 32'(engine_level_term_u_s1[j])
          - 32'(engine_level_term_r_s1[j].im) * 32'(engine_level_term_t_s1[j]);
    end
    center_s1.re = e_part_t'(sum_re);
    center_s1.im = e_part_t'(sum_im);
  end

  logic [MULT_W:0] one_neg_s1;
  logic [ODD_MULTS-1:0][MULT_W:0] odd_neg_s1;

  always_comb begin
    one_neg_s1 = -(MULT_W + 1)'(engine_level_diag_s1);
    for (int m = 0; m < int'(ODD_MULTS); m++) begin
      odd_s1[m] = MULT_W'(engine_level_diag_s1) * MULT_W'(2 * m + 3);
      odd_neg_s1[m] = -(MULT_W + 1)'(odd_s1[m]);
    end
  end

  logic valid_s2;
  logic [3:0] qm_s2;
  e_cplx_t center_s2;
  logic [DIAG_W-1:0] diag_s2;
  logic [ODD_MULTS-1:0][MULT_W-1:0] odd_s2;
  logic [MULT_W:0] one_neg_s2;
  logic [ODD_MULTS-1:0][MULT_W:0] odd_neg_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= engine_level_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_level_valid_s1) begin
      qm_s2 <= engine_level_qm_s1;
      center_s2 <= center_s1;
      diag_s2 <= engine_level_diag_s1;
      odd_s2 <= odd_s1;
      one_neg_s2 <= one_neg_s1;
      odd_neg_s2 <= odd_neg_s1;
    end
  end

  // STAGE 2: zigzag order of both dimensions
  // Multiples 0 to 15 of r, built from r and its odd multiples
  function automatic logic [SIDE_MAX-1:0][MULT_W:0] multiples(
      input logic [MULT_W:0] one, input logic [ODD_MULTS-1:0][MULT_W:0] odd);
    logic [SIDE_MAX-1:0][MULT_W:0] mult;
    mult[0] = '0;
    mult[1] = one;
    for (int m = 0; m < int'(ODD_MULTS); m++) begin
      mult[2*m+3] = odd[m];
    end
    mult[2]  = one << 1;
    mult[4]  = one << 2;
    mult[6]  = odd[0] << 1;
    mult[8]  = one << 3;
    mult[10] = odd[1] << 1;
    mult[12] = odd[0] << 2;
    mult[14] = odd[2] << 1;
    return mult;
  endfunction

  logic [ SIDE_MAX-1:0][MULT_W-1:0] mult_s2;
  logic [ SIDE_MAX-1:0][  MULT_W:0] mult_neg_s2;  // the same negated, for the sign tests
  logic [ODD_MULTS-1:0][  MULT_W:0] odd_wide_s2;
  // The top bit of the unsigned multiples is always zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SIDE_MAX-1:0][  MULT_W:0] mult_wide_s2;
  /* verilator lint_on UNUSEDSIGNAL */
  narrow_t [SIDE_MAX-1:0] diff_i_s2, diff_q_s2;
  index_t [SIDE_MAX-1:0] zig_i_s2, zig_q_s2;

  always_comb begin
    for (int m = 0; m < int'(ODD_MULTS); m++) begin
      odd_wide_s2[m] = (MULT_W + 1)'(odd_s2[m]);
    end
    mult_wide_s2 = multiples((MULT_W + 1)'(diag_s2), odd_wide_s2);
    mult_neg_s2  = multiples(one_neg_s2, odd_neg_s2);
    for (int k = 0; k < int'(SIDE_MAX); k++) begin
      mult_s2[k] = mult_wide_s2[k][MULT_W-1:0];
    end
  end

  hsd_engine_dim u_dim_i (
      .x       (center_s2.re),
      .mult    (mult_s2),
      .mult_neg(mult_neg_s2),
      .qm      (qm_s2),
      .dim_diff(diff_i_s2),
      .dim_zig (zig_i_s2)
  );

  hsd_engine_dim u_dim_q (
      .x       (center_s2.im),
      .mult    (mult_s2),
      .mult_neg(mult_neg_s2),
      .qm      (qm_s2),
      .dim_diff(diff_q_s2),
      .dim_zig (zig_q_s2)
  );

  logic [3:0] qm_s3;
  narrow_t [SIDE_MAX-1:0] diff_i_s3, diff_q_s3;
  index_t [SIDE_MAX-1:0] zig_i_s3, zig_q_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      qm_s3 <= qm_s2;
      diff_i_s3 <= diff_i_s2;
      diff_q_s3 <= diff_q_s2;
      zig_i_s3 <= zig_i_s2;
      zig_q_s3 <= zig_q_s2;
    end
  end

  // STAGE 3: squared offsets and the nearest flipped labels
  dist_t [SIDE_MAX-1:0] az_s3, bz_s3;
  index_t [LEVEL_BITS-1:0] flip_s3;

  for (genvar p = 0; p < SIDE_MAX; p++) begin : g_square
    hsd_engine_square u_square_i (
        .offset(diff_i_s3[p]),
        .metric(az_s3[p])
    );

    hsd_engine_square u_square_q (
        .offset(diff_q_s3[p]),
        .metric(bz_s3[p])
    );
  end

  // The first later zigzag position whose label bit differs from the slice's
  always_comb begin
    int top;
    top = side_top(qm_s3);
    for (int q = 0; q < int'(LEVEL_BITS); q++) begin
      index_t [SIDE_MAX-1:0] zig;
      logic own;
      zig = (q % 2 == 0) ? zig_i_s3 : zig_q_s3;
      own = dim_bit(qm_s3, zig[0], q / 2);
      flip_s3[q] = '0;
      for (int p = int'(SIDE_MAX) - 1; p >= 1; p--) begin
        if (p <= top && dim_bit(qm_s3, zig[p], q / 2) != own) begin
          flip_s3[q] = index_t'(p);
        end
      end
    end
  end

  // The cost tables are added when the entry is written
  always_comb begin
    level_engine_entry_s3.cq_low = '0;
    level_engine_entry_s3.cq = '0;
    level_engine_entry_s3.ci = '0;
    level_engine_entry_s3.az = az_s3;
    level_engine_entry_s3.bz = bz_s3;
    level_engine_entry_s3.zi = zig_i_s3;
    level_engine_entry_s3.zq = zig_q_s3;
    level_engine_entry_s3.flip = flip_s3;
  end

  logic valid_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      level_engine_zi_s4 <= zig_i_s3[1:0];
      level_engine_zq_s4 <= zig_q_s3[1:0];
      level_engine_az_s4 <= az_s3[1:0];
      level_engine_bz_s4 <= bz_s3[1:0];
      level_engine_cost_s4 <= scost_t'(amp_cost(
          qm_s3, zig_i_s3[0], engine_level_cost_s3, engine_level_prefer_s3, 0
      )) + scost_t'(amp_cost(
          qm_s3, zig_q_s3[0], engine_level_cost_s3, engine_level_prefer_s3, 1
      ));
    end
  end

endmodule
