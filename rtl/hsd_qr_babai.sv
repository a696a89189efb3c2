// Babai residuals of the pilot and the score of one order per step.
module hsd_qr_babai
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 adv,
    input  logic                                 in_valid,
    input  logic    [MAX_LAYERS-1:0]             in_levels,   // levels below L
    input  amp_t                                 in_amp_max,
    input  u_cplx_t [MAX_LAYERS-1:0]             in_u,
    input  thr_t                                 in_thr_top,  // thresholds of level 3
    input  r_cplx_t [     PAIRS-1:0]             in_r,        // R[k][j] by pair id
    input  logic    [MAX_LAYERS-1:0][ROOT_W-1:0] in_rdiag,
    output logic                                 out_valid,
    output logic    [   SCORE_W-1:0]             out_score
);

  localparam int unsigned TOP = MAX_LAYERS - 1;
  localparam int unsigned LAST = 10;  // score stage
  localparam int unsigned DSUM_W = D_W + 2;

  // Level k is sliced in stage 2 (3 - k), its increment is ready four stages
  // later, and each slice is taken off the numerators below in the next stage.
  function automatic int unsigned st_slice(int unsigned k);
    return 2 * (TOP - k);
  endfunction

  // f - R t for a lattice point t, as in the first descent
  function automatic e_cplx_t num_sub(e_cplx_t acc, r_cplx_t coef, sym_t sym);
    e_cplx_t result;
    result.re = acc.re - E_W'(coef.re) * E_W'(sym.i) + E_W'(coef.im) * E_W'(sym.q);
    result.im = acc.im - E_W'(coef.re) * E_W'(sym.q) - E_W'(coef.im) * E_W'(sym.i);
    return result;
  endfunction

  function automatic dist_t sat_sum(logic [DSUM_W-1:0] sum);
    return (sum > DSUM_W'(DMAX)) ? DMAX : sum[D_W-1:0];
  endfunction

  // VALID CHAIN
  logic [LAST:1] valid_q;
  logic [LAST:0] en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= '0;
      out_valid <= 1'b0;
    end else if (adv) begin
      valid_q   <= {valid_q[LAST-1:1], in_valid};
      out_valid <= valid_q[LAST];
    end
  end

  assign en = {valid_q, in_valid} & {(LAST + 1) {adv}};

  // ROW ENTRIES AND LEVELS
  // Each stage keeps the entries that a later stage reads, and the record
  // of the order itself waits outside.
  localparam int unsigned R_LAST = st_slice(1) + 1;
  localparam int unsigned RDIAG_LAST = st_slice(0) + 1;

  r_cplx_t [PAIRS-1:0] r_q[1:R_LAST];
  logic [MAX_LAYERS-1:0][ROOT_W-1:0] rdiag_q[1:RDIAG_LAST];
  logic [MAX_LAYERS-1:0] lv_q[1:LAST];
  amp_t amp_q[1:st_slice(0)];

  always_ff @(posedge clk) begin
    if (en[0]) begin
      r_q[1]     <= in_r;
      rdiag_q[1] <= in_rdiag;
      lv_q[1]    <= in_levels;
      amp_q[1]   <= in_amp_max;
    end
    for (int unsigned s = 1; s < R_LAST; s++) begin
      if (en[s]) begin
        r_q[s+1] <= r_q[s];
      end
    end
    for (int unsigned s = 1; s < RDIAG_LAST; s++) begin
      if (en[s]) begin
        rdiag_q[s+1] <= rdiag_q[s];
      end
    end
    for (int unsigned s = 1; s < LAST; s++) begin
      if (en[s]) begin
        lv_q[s+1] <= lv_q[s];
      end
    end
    for (int unsigned s = 1; s < st_slice(0); s++) begin
      if (en[s]) begin
        amp_q[s+1] <= amp_q[s];
      end
    end
  end

  // NUMERATORS
  e_cplx_t [MAX_LAYERS-1:0] num_q[1:st_slice(0)+1];
  sym_t t_q[MAX_LAYERS];
  thr_t thr_q[TOP];

  always_ff @(posedge clk) begin
    if (en[0]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        num_q[1][k].re <= E_W'(in_u[k].re);
        num_q[1][k].im <= E_W'(in_u[k].im);
      end
    end
    for (int unsigned s = 1; s <= st_slice(0); s++) begin
      if (en[s]) begin
        num_q[s+1] <= num_q[s];
        // The level sliced in the stage before leaves the numerators below.
        for (int unsigned top = 1; top < MAX_LAYERS; top++) begin
          if (s == st_slice(top) + 1) begin
            for (int unsigned i = 0; i < top; i++) begin
              num_q[s+1][i] <= num_sub(num_q[s][i], r_q[s][upper_id(i, top)], t_q[top]);
            end
          end
        end
      end
    end
    for (int unsigned k = 0; k < TOP; k++) begin
      if (en[st_slice(k)-1]) begin
        thr_q[k] <= multiples(rdiag_q[st_slice(k)-1][k]);
      end
    end
  end

  // SLICES AND INCREMENTS
  dist_t dist_re[MAX_LAYERS];
  dist_t dist_im[MAX_LAYERS];

  for (genvar k = 0; k < MAX_LAYERS; k++) begin : g_level
    localparam int unsigned St = st_slice(k);
    amp_t amp_i;
    amp_t amp_q_dim;

    if (k == TOP) begin : g_top
      hsd_rotate_slice u_slice_i (
          .num    (E_W'(in_u[k].re)),
          .thr    (in_thr_top),
          .amp_max(in_amp_max),
          .amp    (amp_i)
      );

      hsd_rotate_slice u_slice_q (
          .num    (E_W'(in_u[k].im)),
          .thr    (in_thr_top),
          .amp_max(in_amp_max),
          .amp    (amp_q_dim)
      );
    end else begin : g_below
      hsd_rotate_slice u_slice_i (
          .num    (num_q[St][k].re),
          .thr    (thr_q[k]),
          .amp_max(amp_q[St]),
          .amp    (amp_i)
      );

      hsd_rotate_slice u_slice_q (
          .num    (num_q[St][k].im),
          .thr    (thr_q[k]),
          .amp_max(amp_q[St]),
          .amp    (amp_q_dim)
      );
    end

    // Levels at or above L take amplitude 0, so their columns drop out.
    logic level_on;

    if (k == TOP) begin : g_top_on
      assign level_on = in_levels[k];
    end else begin : g_below_on
      assign level_on = lv_q[St][k];
    end

    always_ff @(posedge clk) begin
      if (en[St]) begin
        t_q[k].i <= level_on ? amp_i : '0;
        t_q[k].q <= level_on ? amp_q_dim : '0;
      end
    end

    hsd_rotate_sqdist u_dist_i (
        .clk    (clk),
        .en     (adv),
        .num    (num_q[St+1][k].re),
        .diag   (r_part_t'(rdiag_q[St+1][k])),
        .amp    (t_q[k].i),
        .sq_dist(dist_re[k])
    );

    hsd_rotate_sqdist u_dist_q (
        .clk    (clk),
        .en     (adv),
        .num    (num_q[St+1][k].im),
        .diag   (r_part_t'(rdiag_q[St+1][k])),
        .amp    (t_q[k].q),
        .sq_dist(dist_im[k])
    );
  end

  // RESIDUALS OF THE ROWS NOT DECIDED YET
  // Once level k is sliced, every row m < k keeps g_m, whose parts are
  // squared as an increment with amplitude 0.
  dist_t res_re[1:TOP][TOP];
  dist_t res_im[1:TOP][TOP];

  for (genvar top = 1; top < MAX_LAYERS; top++) begin : g_rest
    for (genvar m = 0; m < top; m++) begin : g_row
      hsd_rotate_sqdist u_res_i (
          .clk    (clk),
          .en     (adv),
          .num    (num_q[st_slice(top)+2][m].re),
          .diag   ('0),
          .amp    ('0),
          .sq_dist(res_re[top][m])
      );

      hsd_rotate_sqdist u_res_q (
          .clk    (clk),
          .en     (adv),
          .num    (num_q[st_slice(top)+2][m].im),
          .diag   ('0),
          .amp    ('0),
          .sq_dist(res_im[top][m])
      );
    end
  end

  // SCORE
  // Q_k = min(DMAX, Q_k+1 + A_k + B_k), rho_k adds the rows below, and the
  // score adds rho_3 to rho_0 as they come. Q_0 is saturated by choosing
  // between two sums formed a stage ahead, so the last stage adds three terms.
  dist_t inc_re[MAX_LAYERS];
  dist_t inc_im[MAX_LAYERS];
  dist_t q3_q[5:6];
  dist_t q2_q[7:8];
  dist_t q1_q[9:10];
  logic [SCORE_W-1:0] acc_q[6:9];
  logic [SCORE_W-1:0] with_q1_q;  // score so far plus Q_1
  logic [SCORE_W-1:0] with_max_q;  // score so far plus DMAX
  logic [SCORE_W-1:0] rho3;
  logic [SCORE_W-1:0] rho2;
  logic [SCORE_W-1:0] rho1;
  logic [DSUM_W-1:0] q0_sum;

  // Level 0 is below L in every order.
  always_comb begin
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      inc_re[k] = (k == 0 || lv_q[st_slice(k)+4][k]) ? dist_re[k] : '0;
      inc_im[k] = (k == 0 || lv_q[st_slice(k)+4][k]) ? dist_im[k] : '0;
    end
    rho3 = SCORE_W'(q3_q[5]);
    for (int unsigned m = 0; m < 3; m++) begin
      rho3 += SCORE_W'(res_re[3][m]) + SCORE_W'(res_im[3][m]);
    end
    rho2 = SCORE_W'(q2_q[7]);
    for (int unsigned m = 0; m < 2; m++) begin
      rho2 += SCORE_W'(res_re[2][m]) + SCORE_W'(res_im[2][m]);
    end
    rho1 = lv_q[9][1] ? SCORE_W'(q1_q[9]) + SCORE_W'(res_re[1][0]) + SCORE_W'(res_im[1][0]) : '0;
  end

  assign q0_sum = DSUM_W'(q1_q[10]) + DSUM_W'(inc_re[0]) + DSUM_W'(inc_im[0]);

  always_ff @(posedge clk) begin
    if (en[4]) begin
      q3_q[5] <= sat_sum(DSUM_W'(inc_re[3]) + DSUM_W'(inc_im[3]));
    end
    if (en[5]) begin
      q3_q[6]  <= q3_q[5];
      acc_q[6] <= lv_q[5][3] ? rho3 : '0;
    end
    if (en[6]) begin
      q2_q[7]  <= sat_sum(DSUM_W'(q3_q[6]) + DSUM_W'(inc_re[2]) + DSUM_W'(inc_im[2]));
      acc_q[7] <= acc_q[6];
    end
    if (en[7]) begin
      q2_q[8]  <= q2_q[7];
      acc_q[8] <= acc_q[7] + (lv_q[7][2] ? rho2 : '0);
    end
    if (en[8]) begin
      q1_q[9]  <= sat_sum(DSUM_W'(q2_q[8]) + DSUM_W'(inc_re[1]) + DSUM_W'(inc_im[1]));
      acc_q[9] <= acc_q[8];
    end
    if (en[9]) begin
      q1_q[10]   <= q1_q[9];
      with_q1_q  <= acc_q[9] + rho1 + SCORE_W'(q1_q[9]);
      with_max_q <= acc_q[9] + rho1 + SCORE_W'(DMAX);
    end
    if (en[LAST]) begin
      out_score <= (q0_sum > DSUM_W'(DMAX)) ? with_max_q
          : with_q1_q + SCORE_W'(inc_re[0]) + SCORE_W'(inc_im[0]);
    end
  end

endmodule
