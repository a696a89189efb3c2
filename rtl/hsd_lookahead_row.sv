// One row of the LDL^H elimination and its terms in the rows above, four register stages.
module hsd_lookahead_row
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned ROW = 0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       in_valid,
    input  logic      [ LA_DIAG_W-1:0]                 in_loaded,  // Dg_k
    input  la_red_t                                    in_prior,   // Pm_k
    input  la_schur_t [MAX_LAYERS-1:0]                 in_taken,   // T by row
    input  la_num_t   [MAX_LAYERS-1:0][MAX_LAYERS-1:0] in_work,    // N [row][column]
    input  la_red_t   [MAX_LAYERS-1:0]                 in_red,     // V by row
    output la_schur_t [MAX_LAYERS-1:0]                 out_taken,
    output la_num_t   [MAX_LAYERS-1:0][MAX_LAYERS-1:0] out_work,
    output la_red_t   [MAX_LAYERS-1:0]                 out_red
);

  // Row k's own values are read from the inputs in the first cycle; the
  // rows above k ride along and take the row's terms in the last. A term is
  // E(x) = rnd(sat(rnd(conj(N[k][m]) x, b - 2)) r, 19), which stands for
  // conj(N[k][m]) x / d_k.
  localparam int unsigned DEPTH = 4;
  localparam int unsigned BITS_W = $clog2(LA_DIAG_W + 1);
  localparam int unsigned PIVOT_W = LA_DIAG_W + 2;
  localparam int unsigned NUM_PROD_W = 2 * LA_NUM_W + 2;
  localparam int unsigned RED_PROD_W = LA_NUM_W + LA_RED_W + 2;
  localparam int unsigned NUM_SCALED_W = LA_TERM_W + LA_RECIP_W + 1;
  localparam int unsigned RED_SCALED_W = LA_RHS_TERM_W + LA_RECIP_W + 1;

  typedef logic signed [PIVOT_W-1:0] pivot_t;
  typedef logic signed [LA_TERM_W-1:0] term_t;
  typedef logic signed [LA_RHS_TERM_W-1:0] rhs_term_t;
  typedef logic signed [NUM_SCALED_W-1:0] num_scaled_t;
  typedef logic signed [RED_SCALED_W-1:0] red_scaled_t;

  logic [DEPTH-1:1] valid_q;
  pivot_t excess;
  logic [LA_DIAG_W-1:0] pivot;
  logic [LA_RECIP_W-1:0] recip;
  logic [BITS_W-1:0] bits;
  la_red_t solved;

  la_schur_t [MAX_LAYERS-1:0] taken_q[1:DEPTH-1];
  la_num_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] work_q[1:DEPTH-1];
  la_red_t [MAX_LAYERS-1:0] red_q[1:DEPTH-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:1], in_valid};
    end
  end

  // PIVOT
  // The floor is QR's zero-diagonal threshold, so a layer with almost no
  // weight left never divides by a rounding residue.
  assign excess = pivot_t'(in_loaded) - pivot_t'(in_taken[ROW]);
  assign pivot  = (excess < pivot_t'(LA_PIVOT_MIN)) ? LA_DIAG_W'(LA_PIVOT_MIN) : LA_DIAG_W'(excess);

  hsd_lookahead_recip #(
      .VALUE_W(LA_DIAG_W)
  ) u_recip (
      .clk      (clk),
      .in_en    (in_valid),
      .in_value (pivot),
      .mid_en   (valid_q[1]),
      .out_recip(recip),
      .out_bits (bits)
  );

  // W_k = V_k + Pm_k
  assign solved.re = in_red[ROW].re + in_prior.re;
  assign solved.im = in_red[ROW].im + in_prior.im;

  // VALUES RIDING ALONG
  // Every result below fits its width, so the terms are kept modulo that
  // width and the sums wrap back into range.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      taken_q[1] <= in_taken;
      work_q[1]  <= in_work;
      red_q[1]   <= in_red;
    end
    for (int unsigned n = 2; n < DEPTH; n++) begin
      if (valid_q[n-1]) begin
        taken_q[n] <= taken_q[n-1];
        work_q[n]  <= work_q[n-1];
        red_q[n]   <= red_q[n-1];
      end
    end
  end

  // TERMS IN THE ROWS ABOVE
  // Rows up to k leave zeros, which the next row never reads.
  for (genvar m = 0; m <= ROW; m++) begin : g_done
    assign out_taken[m] = '0;
    assign out_red[m]   = '0;
    for (genvar j = 0; j < MAX_LAYERS; j++) begin : g_column
      assign out_work[m][j] = '0;
    end
  end

  for (genvar m = ROW + 1; m < MAX_LAYERS; m++) begin : g_row
    la_schur_t taken_next_q;
    la_red_t red_next_q;

    // T_m takes the real part of E(N[k][m]), whose imaginary part is zero.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [NUM_PROD_W-1:0] taken_re;
    logic signed [NUM_PROD_W-1:0] taken_im;
    /* verilator lint_on UNUSEDSIGNAL */
    term_t taken_term_q;
    num_scaled_t taken_scaled_q;

    logic signed [RED_PROD_W-1:0] solve_re;
    logic signed [RED_PROD_W-1:0] solve_im;
    rhs_term_t [1:0] solve_term_q;
    red_scaled_t [1:0] solve_scaled_q;

    hsd_lookahead_conj #(
        .VALUE_W(LA_NUM_W)
    ) u_taken (
        .clk      (clk),
        .en       (in_valid),
        .in_column(in_work[ROW][m]),
        .in_re    (in_work[ROW][m].re),
        .in_im    (in_work[ROW][m].im),
        .out_re   (taken_re),
        .out_im   (taken_im)
    );

    hsd_lookahead_conj #(
        .VALUE_W(LA_RED_W)
    ) u_solve (
        .clk      (clk),
        .en       (in_valid),
        .in_column(in_work[ROW][m]),
        .in_re    (solved.re),
        .in_im    (solved.im),
        .out_re   (solve_re),
        .out_im   (solve_im)
    );

    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        taken_term_q <= term_t'(round_sat(RED_PROD_W'(taken_re), bits, LA_TERM_W));
        solve_term_q[0] <= rhs_term_t'(round_sat(solve_re, bits, LA_RHS_TERM_W));
        solve_term_q[1] <= rhs_term_t'(round_sat(solve_im, bits, LA_RHS_TERM_W));
      end
      if (valid_q[2]) begin
        taken_scaled_q <= num_scaled_t'(taken_term_q) * num_scaled_t'($signed({1'b0, recip}));
        solve_scaled_q[0] <= red_scaled_t'(solve_term_q[0]) * red_scaled_t'($signed({1'b0, recip}));
        solve_scaled_q[1] <= red_scaled_t'(solve_term_q[1]) * red_scaled_t'($signed({1'b0, recip}));
      end
      if (valid_q[DEPTH-1]) begin
        taken_next_q <= taken_q[DEPTH-1][m] + la_schur_t'(scale_round(
            RED_SCALED_W'(taken_scaled_q)
        ));
        red_next_q.re <= red_q[DEPTH-1][m].re - LA_RED_W'(scale_round(solve_scaled_q[0]));
        red_next_q.im <= red_q[DEPTH-1][m].im - LA_RED_W'(scale_round(solve_scaled_q[1]));
      end
    end

    assign out_taken[m] = taken_next_q;
    assign out_red[m]   = red_next_q;

    for (genvar j = 0; j <= m; j++) begin : g_left
      assign out_work[m][j] = '0;
    end

    for (genvar j = m + 1; j < MAX_LAYERS; j++) begin : g_column
      la_num_t work_next_q;
      logic signed [NUM_PROD_W-1:0] term_re;
      logic signed [NUM_PROD_W-1:0] term_im;
      term_t [1:0] term_q;
      num_scaled_t [1:0] scaled_q;

      hsd_lookahead_conj #(
          .VALUE_W(LA_NUM_W)
      ) u_term (
          .clk      (clk),
          .en       (in_valid),
          .in_column(in_work[ROW][m]),
          .in_re    (in_work[ROW][j].re),
          .in_im    (in_work[ROW][j].im),
          .out_re   (term_re),
          .out_im   (term_im)
      );

      always_ff @(posedge clk) begin
        if (valid_q[1]) begin
          term_q[0] <= term_t'(round_sat(RED_PROD_W'(term_re), bits, LA_TERM_W));
          term_q[1] <= term_t'(round_sat(RED_PROD_W'(term_im), bits, LA_TERM_W));
        end
        if (valid_q[2]) begin
          scaled_q[0] <= num_scaled_t'(term_q[0]) * num_scaled_t'($signed({1'b0, recip}));
          scaled_q[1] <= num_scaled_t'(term_q[1]) * num_scaled_t'($signed({1'b0, recip}));
        end
        if (valid_q[DEPTH-1]) begin
          work_next_q.re <= work_q[DEPTH-1][m][j].re - LA_NUM_W'(scale_round(
              RED_SCALED_W'(scaled_q[0])
          ));
          work_next_q.im <= work_q[DEPTH-1][m][j].im - LA_NUM_W'(scale_round(
              RED_SCALED_W'(scaled_q[1])
          ));
        end
      end

      assign out_work[m][j] = work_next_q;
    end
  end

  // sat_w(rnd(p, b - 2)), where b is at least 9 for a pivot at its floor
  function automatic logic signed [RED_PROD_W-1:0] round_sat(
      input logic signed [RED_PROD_W-1:0] product, input logic [BITS_W-1:0] pivot_bits,
      input int unsigned width);
    logic signed [RED_PROD_W-1:0] rounded;
    logic [BITS_W-1:0] shift;
    shift   = pivot_bits - BITS_W'(LA_TERM_LEAD);
    rounded = (product + (RED_PROD_W'(1) <<< (shift - 1'b1))) >>> shift;
    if (rounded > (RED_PROD_W'(1) <<< (width - 1)) - 1) begin
      return (RED_PROD_W'(1) <<< (width - 1)) - 1;
    end else if (rounded < -(RED_PROD_W'(1) <<< (width - 1))) begin
      return -(RED_PROD_W'(1) <<< (width - 1));
    end
    return rounded;
  endfunction

  // rnd(x, 19), the reciprocal's fraction and the lead of the first rounding
  function automatic logic signed [RED_SCALED_W-1:0] scale_round(input red_scaled_t scaled);
    return (scaled + (RED_SCALED_W'(1) <<< (LA_SCALE_SHIFT - 1))) >>> LA_SCALE_SHIFT;
  endfunction

endmodule
