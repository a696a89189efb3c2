// One row of the LDL^H factorization and its update of the rows above, six register stages.
module hsd_lookahead_row
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned ROW = 0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic                                       in_valid,
    input  logic      [ LA_DIAG_W-1:0]                 in_loaded,  // Ap[k][k] + g_k
    input  la_red_t                                    in_prior,   // g_k m_k
    input  la_schur_t [MAX_LAYERS-1:0]                 in_taken,   // by row
    input  la_num_t   [MAX_LAYERS-1:0][MAX_LAYERS-1:0] in_work,    // [row][column]
    input  la_red_t   [MAX_LAYERS-1:0]                 in_red,     // by row
    output la_schur_t [MAX_LAYERS-1:0]                 out_taken,
    output la_num_t   [MAX_LAYERS-1:0][MAX_LAYERS-1:0] out_work,
    output la_red_t   [MAX_LAYERS-1:0]                 out_red
);

  // Row k's own values are read from the inputs in the first cycle; the
  // rows above k ride along and take the row's products in the last.
  localparam int unsigned DEPTH = 6;
  localparam int unsigned ST_PRODUCT = 4;
  localparam int unsigned BITS_W = $clog2(LA_DIAG_W + 1);
  localparam int unsigned SCALED_W = LA_NUM_W + LA_RECIP_W + 1;
  localparam int unsigned PIVOT_W = LA_DIAG_W + 2;

  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [PIVOT_W-1:0] pivot_t;

  logic [DEPTH-1:1] valid_q;
  pivot_t excess;
  logic [LA_DIAG_W-1:0] pivot;
  logic [LA_RECIP_W-1:0] recip;
  logic [BITS_W-1:0] bits;
  logic [BITS_W-1:0] bits_q3;
  scaled_t [MAX_LAYERS-1:ROW+1][1:0] scaled_q3;
  la_factor_t [MAX_LAYERS-1:ROW+1] factor_q4;

  la_schur_t [MAX_LAYERS-1:0] taken_q[1:DEPTH-1];
  la_num_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] work_q[1:DEPTH-1];
  la_red_t [MAX_LAYERS-1:0] red_q[1:DEPTH-1];
  la_red_t solved_q[1:DEPTH-2];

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

  // VALUES RIDING ALONG
  // Every result below fits its width, so the products are kept modulo
  // that width and the sums wrap back into range.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      taken_q[1] <= in_taken;
      work_q[1] <= in_work;
      red_q[1] <= in_red;
      solved_q[1].re <= in_red[ROW].re + in_prior.re;
      solved_q[1].im <= in_red[ROW].im + in_prior.im;
    end
    for (int unsigned n = 2; n < DEPTH; n++) begin
      if (valid_q[n-1]) begin
        taken_q[n] <= taken_q[n-1];
        work_q[n]  <= work_q[n-1];
        red_q[n]   <= red_q[n-1];
      end
    end
    for (int unsigned n = 2; n < DEPTH - 1; n++) begin
      if (valid_q[n-1]) begin
        solved_q[n] <= solved_q[n-1];
      end
    end
  end

  // FACTOR
  // U[k][j] = sat_28((N[k][j] r + 2^b) >> (b + 1)) with b the pivot's bit length
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned j = ROW + 1; j < MAX_LAYERS; j++) begin
        scaled_q3[j][0] <= scaled_t'(work_q[2][ROW][j].re) * scaled_t'($signed({1'b0, recip}));
        scaled_q3[j][1] <= scaled_t'(work_q[2][ROW][j].im) * scaled_t'($signed({1'b0, recip}));
      end
      bits_q3 <= bits;
    end
    if (valid_q[3]) begin
      for (int unsigned j = ROW + 1; j < MAX_LAYERS; j++) begin
        factor_q4[j].re <= factor_part(scaled_q3[j][0], bits_q3);
        factor_q4[j].im <= factor_part(scaled_q3[j][1], bits_q3);
      end
    end
  end

  // UPDATE OF THE ROWS ABOVE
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
    logic signed [LA_NUM_W-1:0] taken_re;
    // The imaginary part of a squared magnitude is dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [LA_NUM_W-1:0] taken_im;
    /* verilator lint_on UNUSEDSIGNAL */
    logic signed [LA_RED_W-1:0] solve_re;
    logic signed [LA_RED_W-1:0] solve_im;

    // conj(U[k][m]) N[k][m], whose real part adds to T_m
    hsd_lookahead_conj #(
        .VALUE_W(LA_NUM_W)
    ) u_taken (
        .clk      (clk),
        .en       (valid_q[ST_PRODUCT]),
        .in_factor(factor_q4[m]),
        .in_re    (work_q[ST_PRODUCT][ROW][m].re),
        .in_im    (work_q[ST_PRODUCT][ROW][m].im),
        .out_re   (taken_re),
        .out_im   (taken_im)
    );

    hsd_lookahead_conj #(
        .VALUE_W(LA_RED_W)
    ) u_solve (
        .clk      (clk),
        .en       (valid_q[ST_PRODUCT]),
        .in_factor(factor_q4[m]),
        .in_re    (solved_q[ST_PRODUCT].re),
        .in_im    (solved_q[ST_PRODUCT].im),
        .out_re   (solve_re),
        .out_im   (solve_im)
    );

    always_ff @(posedge clk) begin
      if (valid_q[DEPTH-1]) begin
        taken_next_q  <= taken_q[DEPTH-1][m] + taken_re;
        red_next_q.re <= red_q[DEPTH-1][m].re - solve_re;
        red_next_q.im <= red_q[DEPTH-1][m].im - solve_im;
      end
    end

    assign out_taken[m] = taken_next_q;
    assign out_red[m]   = red_next_q;

    for (genvar j = 0; j <= m; j++) begin : g_left
      assign out_work[m][j] = '0;
    end

    for (genvar j = m + 1; j < MAX_LAYERS; j++) begin : g_column
      la_num_t work_next_q;
      logic signed [LA_NUM_W-1:0] term_re;
      logic signed [LA_NUM_W-1:0] term_im;

      hsd_lookahead_conj #(
          .VALUE_W(LA_NUM_W)
      ) u_term (
          .clk      (clk),
          .en       (valid_q[ST_PRODUCT]),
          .in_factor(factor_q4[m]),
          .in_re    (work_q[ST_PRODUCT][ROW][j].re),
          .in_im    (work_q[ST_PRODUCT][ROW][j].im),
          .out_re   (term_re),
          .out_im   (term_im)
      );

      always_ff @(posedge clk) begin
        if (valid_q[DEPTH-1]) begin
          work_next_q.re <= work_q[DEPTH-1][m][j].re - term_re;
          work_next_q.im <= work_q[DEPTH-1][m][j].im - term_im;
        end
      end

      assign out_work[m][j] = work_next_q;
    end
  end

  function automatic logic signed [LA_FACTOR_W-1:0] factor_part(
      input scaled_t scaled, input logic [BITS_W-1:0] shift_bits);
    scaled_t rounded;
    rounded = (scaled + (scaled_t'(1) <<< shift_bits)) >>> (shift_bits + 1'b1);
    if (rounded > scaled_t'((1 << (LA_FACTOR_W - 1)) - 1)) begin
      return LA_FACTOR_W'((1 << (LA_FACTOR_W - 1)) - 1);
    end else if (rounded < -scaled_t'(1 << (LA_FACTOR_W - 1))) begin
      return LA_FACTOR_W'(-(1 << (LA_FACTOR_W - 1)));
    end
    return LA_FACTOR_W'(rounded);
  endfunction

endmodule
