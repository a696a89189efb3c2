// One row of the LDL^H elimination and its terms in the rows above.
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

  // A term is E(x) = rnd(sat(rnd(conj(N[k][m]) x, b - 2)) r, 19), which
  // stands for conj(N[k][m]) x / d_k. Row k's own values are read in the
  // cycle of in_valid and the cycle after, and the rows above k in the
  // cycle after. The terms of row k + 1 run first and are out four cycles
  // after in_valid, in time for the next row's pivot. The terms of the rows
  // further up run a cycle later on the same multipliers and are out a
  // cycle later, which the next row reads them in.
  localparam int unsigned DEPTH = 5;
  localparam int unsigned ST_NEAR = 3;  // terms of row k + 1 leave
  localparam int unsigned ST_FAR = 4;  // terms of the rows above leave
  localparam int unsigned NUM_UNITS = MAX_LAYERS - 1 - ROW;
  localparam int unsigned RHS_UNITS = (MAX_LAYERS - 2 - ROW > 1) ? MAX_LAYERS - 2 - ROW : 1;
  localparam int unsigned BITS_W = $clog2(LA_DIAG_W + 1);
  localparam int unsigned PIVOT_W = LA_DIAG_W + 2;

  typedef logic signed [PIVOT_W-1:0] pivot_t;

  // Term n of the rows above k + 1, numbered by row m and then column j,
  // coded as m MAX_LAYERS + j; j = m is the term of T_m. -1 if none.
  function automatic int far_term(input int unsigned n);
    int unsigned count;
    count = 0;
    for (int unsigned m = ROW + 2; m < MAX_LAYERS; m++) begin
      for (int unsigned j = m; j < MAX_LAYERS; j++) begin
        if (count == n) begin
          return m * MAX_LAYERS + j;
        end
        count++;
      end
    end
    return -1;
  endfunction

  function automatic int unsigned far_index(input int unsigned m, input int unsigned j);
    for (int unsigned n = 0; n < NUM_UNITS; n++) begin
      if (far_term(n) == int'(m * MAX_LAYERS + j)) begin
        return n;
      end
    end
    return 0;
  endfunction

  logic [DEPTH-1:1] valid_q;
  logic second;
  pivot_t excess;
  logic [LA_DIAG_W-1:0] pivot;
  logic [LA_RECIP_W-1:0] recip;
  logic [BITS_W-1:0] bits;
  la_red_t solved;

  la_schur_t [MAX_LAYERS-1:0] taken_q[2:DEPTH-1];
  la_num_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] work_q[2:DEPTH-1];
  la_red_t [MAX_LAYERS-1:0] red_q[2:DEPTH-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:1], in_valid};
    end
  end

  assign second = valid_q[1];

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
    if (valid_q[1]) begin
      taken_q[2] <= in_taken;
      work_q[2]  <= in_work;
      red_q[2]   <= in_red;
    end
    for (int unsigned n = 3; n < DEPTH; n++) begin
      if (valid_q[n-1]) begin
        taken_q[n] <= taken_q[n-1];
        work_q[n]  <= work_q[n-1];
        red_q[n]   <= red_q[n-1];
      end
    end
  end

  // TERMS OF T AND N
  // Unit u forms the term of N[k+1][k+1+u] first (of T_(k+1) for u = 0) and
  // then far term u, if there is one.
  for (genvar u = 0; u < NUM_UNITS; u++) begin : g_unit
    localparam int unsigned NEAR_ROW = ROW + 1;
    localparam int unsigned NEAR_COLUMN = ROW + 1 + u;
    localparam int FAR = far_term(u);
    localparam int unsigned FAR_ROW = (FAR < 0) ? NEAR_ROW : FAR / MAX_LAYERS;
    localparam int unsigned FAR_COLUMN = (FAR < 0) ? NEAR_COLUMN : FAR % MAX_LAYERS;

    la_num_t   column;
    la_num_t   value;
    la_schur_t result_re;
    la_schur_t result_im;

    assign column = (second && FAR >= 0) ? in_work[ROW][FAR_ROW] : in_work[ROW][NEAR_ROW];
    assign value  = (second && FAR >= 0) ? in_work[ROW][FAR_COLUMN] : in_work[ROW][NEAR_COLUMN];

    hsd_lookahead_term #(
        .VALUE_W(LA_NUM_W),
        .TERM_W (LA_TERM_W),
        .OUT_W  (LA_NUM_W)
    ) u_term (
        .clk       (clk),
        .product_en(in_valid || (second && FAR >= 0)),
        .round_en  (valid_q[1] || valid_q[2]),
        .scale_en  (valid_q[2] || valid_q[3]),
        .in_column (column),
        .in_re     (value.re),
        .in_im     (value.im),
        .in_bits   (bits),
        .in_recip  (recip),
        .out_re    (result_re),
        .out_im    (result_im)
    );

    // A term of T keeps its sum in the real part, and the imaginary part
    // stays unread, as does a far result that a row has no use for.
    /* verilator lint_off UNUSEDSIGNAL */
    la_num_t near_q;
    la_num_t far_q;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (valid_q[ST_NEAR]) begin
        if (NEAR_COLUMN == NEAR_ROW) begin
          near_q.re <= taken_q[ST_NEAR][NEAR_ROW] + result_re;
          near_q.im <= '0;
        end else begin
          near_q.re <= work_q[ST_NEAR][NEAR_ROW][NEAR_COLUMN].re - result_re;
          near_q.im <= work_q[ST_NEAR][NEAR_ROW][NEAR_COLUMN].im - result_im;
        end
      end
      if (valid_q[ST_FAR] && FAR >= 0) begin
        if (FAR_COLUMN == FAR_ROW) begin
          far_q.re <= taken_q[ST_FAR][FAR_ROW] + result_re;
          far_q.im <= '0;
        end else begin
          far_q.re <= work_q[ST_FAR][FAR_ROW][FAR_COLUMN].re - result_re;
          far_q.im <= work_q[ST_FAR][FAR_ROW][FAR_COLUMN].im - result_im;
        end
      end
    end
  end

  // TERMS OF V
  // Unit w forms the term of V_(k+1) first (w = 0 only) and then that of
  // V_(k+2+w), if that row exists.
  for (genvar w = 0; w < RHS_UNITS; w++) begin : g_rhs_unit
    localparam int unsigned NEAR_ROW = ROW + 1;
    localparam int unsigned FAR_ROW = ROW + 2 + w;
    localparam bit HAS_NEAR = (w == 0);
    localparam bit HAS_FAR = (FAR_ROW < MAX_LAYERS);
    localparam int unsigned FAR_INDEX = HAS_FAR ? FAR_ROW : NEAR_ROW;

    la_num_t column;
    logic signed [LA_RED_W-1:0] result_re;
    logic signed [LA_RED_W-1:0] result_im;

    assign column = (second && HAS_FAR) ? in_work[ROW][FAR_INDEX] : in_work[ROW][NEAR_ROW];

    hsd_lookahead_term #(
        .VALUE_W(LA_RED_W),
        .TERM_W (LA_RHS_TERM_W),
        .OUT_W  (LA_RED_W)
    ) u_term (
        .clk       (clk),
        .product_en((in_valid && HAS_NEAR) || (second && HAS_FAR)),
        .round_en  (valid_q[1] || valid_q[2]),
        .scale_en  (valid_q[2] || valid_q[3]),
        .in_column (column),
        .in_re     (solved.re),
        .in_im     (solved.im),
        .in_bits   (bits),
        .in_recip  (recip),
        .out_re    (result_re),
        .out_im    (result_im)
    );

    // A unit without a near or a far term leaves that register unread.
    /* verilator lint_off UNUSEDSIGNAL */
    la_red_t near_q;
    la_red_t far_q;
    /* verilator lint_on UNUSEDSIGNAL */

    always_ff @(posedge clk) begin
      if (valid_q[ST_NEAR] && HAS_NEAR) begin
        near_q.re <= red_q[ST_NEAR][NEAR_ROW].re - result_re;
        near_q.im <= red_q[ST_NEAR][NEAR_ROW].im - result_im;
      end
      if (valid_q[ST_FAR] && HAS_FAR) begin
        far_q.re <= red_q[ST_FAR][FAR_INDEX].re - result_re;
        far_q.im <= red_q[ST_FAR][FAR_INDEX].im - result_im;
      end
    end
  end

  // OUTPUTS
  // Rows up to k and the entries left of the diagonal leave zeros, which
  // the next row never reads. Row k + 1 takes its values from the near
  // terms and every row above from the far ones.
  for (genvar m = 0; m < MAX_LAYERS; m++) begin : g_out
    if (m <= ROW) begin : g_done
      assign out_taken[m] = '0;
      assign out_red[m]   = '0;
    end else if (m == ROW + 1) begin : g_near
      assign out_taken[m] = g_unit[0].near_q.re;
      assign out_red[m]   = g_rhs_unit[0].near_q;
    end else begin : g_far
      assign out_taken[m] = g_unit[far_index(m, m)].far_q.re;
      assign out_red[m]   = g_rhs_unit[m-ROW-2].far_q;
    end
    for (genvar j = 0; j < MAX_LAYERS; j++) begin : g_column
      if (m <= ROW || j <= m) begin : g_zero
        assign out_work[m][j] = '0;
      end else if (m == ROW + 1) begin : g_near
        assign out_work[m][j] = g_unit[j-ROW-1].near_q;
      end else begin : g_far
        assign out_work[m][j] = g_unit[far_index(m, j)].far_q;
      end
    end
  end

endmodule
