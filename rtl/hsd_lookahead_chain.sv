// Look-ahead chain of one soft RE: LDL^H rows in its group's order, then the descent of levels L-1 to 1.
module hsd_lookahead_chain
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
  import hsd_lookahead_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        frame_chain_valid,
    input  logic                                        frame_chain_token,
    input  la_bundle_t                                  frame_chain_bundle,
    input  g_cplx_t    [MAX_LAYERS-1:0][MAX_LAYERS-1:0] frame_chain_g,
    input  order_t                                      frame_chain_order,
    output logic                                        chain_frame_valid,
    output la_path_t                                    chain_frame_path
);

  // Row k starts in cycle st_row(k) and hands the rows above their Schur
  // terms six cycles later. Level k of the descent forms its linear term in
  // cycle st_level(k), chooses in the three after it, and its symbol is
  // there in the fourth.
  localparam int unsigned ROW_CYCLES = 6;
  localparam int unsigned LEVEL_CYCLES = 4;
  localparam int unsigned ST_ROW0 = 1;
  localparam int unsigned ST_LEVEL_TOP = ST_ROW0 + (MAX_LAYERS - 1) * ROW_CYCLES;
  localparam int unsigned ST_OUT = ST_LEVEL_TOP + (MAX_LAYERS - 1) * LEVEL_CYCLES;
  localparam int unsigned BYTE_W = $clog2(MAX_BITS);
  localparam int unsigned TERM_W = LA_NUM_W + AMP_W + 1;

  function automatic int unsigned st_row(input int unsigned k);
    return ST_ROW0 + k * ROW_CYCLES;
  endfunction

  function automatic int unsigned st_level(input int unsigned k);
    return ST_LEVEL_TOP + (MAX_LAYERS - 1 - k) * LEVEL_CYCLES;
  endfunction

  function automatic int unsigned st_symbol(input int unsigned k);
    return st_level(k) + LEVEL_CYCLES;
  endfunction

  typedef logic [LA_ALPHA_W-1:0] alpha_t;
  typedef logic signed [TERM_W-1:0] term_t;

  // Costs and preferred bits of one level, by bit q of its symbol
  typedef struct packed {
    level_cost_t cost;
    logic [LEVEL_BITS-1:0] prefer;
    logic [3:0] qm;
  } level_apr_t;

  // What a level of the descent takes from its row
  typedef struct packed {
    alpha_t alpha;
    la_red_t red;
    la_num_t [MAX_LAYERS-1:0] num;  // N[k][j], j > k
  } level_row_t;

  logic [ST_OUT:1] valid_q;
  logic [2:0] layers_q[1:ST_OUT];
  logic token_q[1:ST_OUT];

  la_num_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] ap;
  alpha_t [MAX_LAYERS-1:1] diag;  // Ap[k][k], of the levels above the leaf
  level_apr_t [MAX_LAYERS-1:1] level_apr;

  la_num_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] ap_q1;
  alpha_t [MAX_LAYERS-1:1] diag_q1;
  logic [MAX_LAYERS-2:0][LA_DIAG_W-1:0] loaded_q1;  // of the rows with a pivot
  la_red_t [MAX_LAYERS-1:0] rhs_q1;
  la_red_t [MAX_LAYERS-2:0] prior_q1;
  level_apr_t [MAX_LAYERS-1:1] level_apr_q1;
  logic [SEQ_W-1:0] seq_q1;
  logic [SEQ_W-1:0] seq_out;

  // Schur state entering each row: T_m, N[m][j] and V_m of the rows not done
  la_schur_t [MAX_LAYERS-1:0] taken[MAX_LAYERS];
  la_num_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] work[MAX_LAYERS];
  la_red_t [MAX_LAYERS-1:0] red[MAX_LAYERS];

  sym_t [MAX_LAYERS-1:1] fresh;  // each level's symbol in the cycle it is chosen

  // VALID AND IDENTITY
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[ST_OUT-1:1], frame_chain_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (frame_chain_valid) begin
      layers_q[1] <= frame_chain_bundle.layers;
      token_q[1]  <= frame_chain_token;
    end
    for (int unsigned n = 2; n <= ST_OUT; n++) begin
      if (valid_q[n-1]) begin
        layers_q[n] <= layers_q[n-1];
        token_q[n]  <= token_q[n-1];
      end
    end
  end

  // SELECTION INTO LEVEL ORDER
  // Ap[i][j] = G[pi[i]][pi[j]], and below the diagonal G is the conjugate
  // of the upper triangle that the record holds.
  always_comb begin
    for (int unsigned i = 0; i < MAX_LAYERS; i++) begin
      for (int unsigned j = 0; j < MAX_LAYERS; j++) begin
        ap[i][j] = gram_entry(frame_chain_g, frame_chain_order[i], frame_chain_order[j]);
      end
    end
    for (int unsigned k = 1; k < MAX_LAYERS; k++) begin
      diag[k] = alpha_t'(chain_units(frame_chain_g[frame_chain_order[k]][frame_chain_order[k]].re));
    end
  end

  for (genvar k = 1; k < MAX_LAYERS; k++) begin : g_level_apr
    logic [BYTE_W-1:0] first_bit;

    assign first_bit = BYTE_W'(frame_chain_order[k]) * BYTE_W'(frame_chain_bundle.qm);

    always_comb begin
      level_apr[k] = '0;
      level_apr[k].qm = frame_chain_bundle.qm;
      for (int unsigned q = 0; q < LEVEL_BITS; q++) begin
        if (q < int'(frame_chain_bundle.qm)) begin
          level_apr[k].cost[q]   = frame_chain_bundle.cost[first_bit+BYTE_W'(q)];
          level_apr[k].prefer[q] = frame_chain_bundle.prefer[first_bit+BYTE_W'(q)];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (frame_chain_valid) begin
      ap_q1 <= ap;
      diag_q1 <= diag;
      level_apr_q1 <= level_apr;
      seq_q1 <= frame_chain_bundle.seq;
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        rhs_q1[k].re <= LA_RED_W'(frame_chain_bundle.z[frame_chain_order[k]].re);
        rhs_q1[k].im <= LA_RED_W'(frame_chain_bundle.z[frame_chain_order[k]].im);
      end
      for (int unsigned k = 0; k < MAX_LAYERS - 1; k++) begin
        loaded_q1[k]   <= frame_chain_bundle.diag[frame_chain_order[k]];
        prior_q1[k].re <= LA_RED_W'(frame_chain_bundle.prior[frame_chain_order[k]].re);
        prior_q1[k].im <= LA_RED_W'(frame_chain_bundle.prior[frame_chain_order[k]].im);
      end
    end
  end

  hsd_lookahead_delay #(
      .WIDTH(SEQ_W),
      .DELAY(ST_OUT - 1)
  ) u_seq_delay (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_q[1]),
      .in_data (seq_q1),
      .out_data(seq_out)
  );

  // LDL^H ROWS
  assign taken[0] = '0;
  assign work[0]  = ap_q1;
  assign red[0]   = rhs_q1;

  for (genvar k = 0; k < MAX_LAYERS - 1; k++) begin : g_row
    typedef struct packed {
      logic [LA_DIAG_W-1:0] loaded;
      la_red_t prior;
    } pivot_in_t;

    pivot_in_t pivot_in;

    if (k == 0) begin : g_first
      assign pivot_in = {loaded_q1[0], prior_q1[0]};
    end else begin : g_later
      hsd_lookahead_delay #(
          .WIDTH($bits(pivot_in_t)),
          .DELAY(st_row(k) - ST_ROW0)
      ) u_pivot_delay (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(valid_q[ST_ROW0]),
          .in_data ({loaded_q1[k], prior_q1[k]}),
          .out_data(pivot_in)
      );
    end

    hsd_lookahead_row #(
        .ROW(k)
    ) u_row (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[st_row(k)]),
        .in_loaded(pivot_in.loaded),
        .in_prior (pivot_in.prior),
        .in_taken (taken[k]),
        .in_work  (work[k]),
        .in_red   (red[k]),
        .out_taken(taken[k+1]),
        .out_work (work[k+1]),
        .out_red  (red[k+1])
    );
  end

  // DESCENT
  // Level k reads its row's terms when row k starts, and the level's own
  // prior is left out of alpha.
  for (genvar k = 1; k < MAX_LAYERS; k++) begin : g_level
    alpha_t diag_k;
    level_row_t row_now;
    // The columns at and left of the level are zero and never read.
    /* verilator lint_off UNUSEDSIGNAL */
    level_row_t row_later;
    /* verilator lint_on UNUSEDSIGNAL */
    level_apr_t apr_later;
    alpha_t alpha_q;
    la_beta_t beta_q;
    la_beta_t beta;
    amp_t amp_i;
    amp_t amp_q;

    hsd_lookahead_delay #(
        .WIDTH($bits(alpha_t)),
        .DELAY(st_row(k) - ST_ROW0)
    ) u_diag_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[ST_ROW0]),
        .in_data (diag_q1[k]),
        .out_data(diag_k)
    );

    always_comb begin
      row_now.alpha = (la_schur_t'($signed({1'b0, diag_k})) > taken[k][k]) ?
          alpha_t'(la_schur_t'($signed({1'b0, diag_k})) - taken[k][k]) : '0;
      row_now.red = red[k][k];
      row_now.num = work[k][k];
    end

    if (st_level(k) == st_row(k)) begin : g_direct
      assign row_later = row_now;
    end else begin : g_wait
      hsd_lookahead_delay #(
          .WIDTH($bits(level_row_t)),
          .DELAY(st_level(k) - st_row(k))
      ) u_row_delay (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_valid(valid_q[st_row(k)]),
          .in_data (row_now),
          .out_data(row_later)
      );
    end

    hsd_lookahead_delay #(
        .WIDTH($bits(level_apr_t)),
        .DELAY(st_level(k) + 1 - ST_ROW0)
    ) u_apr_delay (
        .clk     (clk),
        .rst_n   (rst_n),
        .in_valid(valid_q[ST_ROW0]),
        .in_data (level_apr_q1[k]),
        .out_data(apr_later)
    );

    // beta_k = V_k - sum over j > k of N[k][j] s_j, where s_(k+1) is
    // chosen in this very cycle
    if (k == MAX_LAYERS - 1) begin : g_root
      assign beta = '{re: LA_BETA_W'(row_later.red.re), im: LA_BETA_W'(row_later.red.im)};
    end else begin : g_below
      sym_t  [MAX_LAYERS-1:1] above;
      term_t [MAX_LAYERS-1:1] term_re;
      term_t [MAX_LAYERS-1:1] term_im;

      assign above = g_symbols[st_level(k)].current;

      always_comb begin
        for (int unsigned j = 1; j < MAX_LAYERS; j++) begin
          term_re[j] = '0;
          term_im[j] = '0;
          if (j > k) begin
            term_re[j] = term_t'(row_later.num[j].re) * term_t'(above[j].i)
                - term_t'(row_later.num[j].im) * term_t'(above[j].q);
            term_im[j] = term_t'(row_later.num[j].re) * term_t'(above[j].q)
                + term_t'(row_later.num[j].im) * term_t'(above[j].i);
          end
        end
        beta.re = LA_BETA_W'(row_later.red.re)
            - (LA_BETA_W'(term_re[1]) + LA_BETA_W'(term_re[2]) + LA_BETA_W'(term_re[3]));
        beta.im = LA_BETA_W'(row_later.red.im)
            - (LA_BETA_W'(term_im[1]) + LA_BETA_W'(term_im[2]) + LA_BETA_W'(term_im[3]));
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[st_level(k)]) begin
        alpha_q <= row_later.alpha;
        beta_q  <= beta;
      end
    end

    hsd_lookahead_choose #(
        .PART(0)
    ) u_choose_i (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[st_level(k)+1]),
        .in_alpha (alpha_q),
        .in_beta  (beta_q.re),
        .in_qm    (apr_later.qm),
        .in_cost  (apr_later.cost),
        .in_prefer(apr_later.prefer),
        .out_amp  (amp_i)
    );

    hsd_lookahead_choose #(
        .PART(1)
    ) u_choose_q (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid_q[st_level(k)+1]),
        .in_alpha (alpha_q),
        .in_beta  (beta_q.im),
        .in_qm    (apr_later.qm),
        .in_cost  (apr_later.cost),
        .in_prefer(apr_later.prefer),
        .out_amp  (amp_q)
    );

    // Levels at and above L take zero
    assign fresh[k] = (k < int'(layers_q[st_symbol(k)])) ? '{q: amp_q, i: amp_i} : '0;
  end

  // SYMBOLS HELD TO THE OUTPUT
  // Stage n holds the symbols chosen before cycle n and shows the one
  // chosen in cycle n as it comes.
  for (genvar n = st_symbol(MAX_LAYERS - 1); n <= ST_OUT; n++) begin : g_symbols
    sym_t [MAX_LAYERS-1:1] current;

    if (n > st_symbol(MAX_LAYERS - 1)) begin : g_next
      // Levels not chosen yet hold nothing here.
      /* verilator lint_off UNUSEDSIGNAL */
      sym_t [MAX_LAYERS-1:1] held_q;
      /* verilator lint_on UNUSEDSIGNAL */

      always_ff @(posedge clk) begin
        if (valid_q[n-1]) begin
          held_q <= g_symbols[n-1].current;
        end
      end
    end

    for (genvar k = 1; k < MAX_LAYERS; k++) begin : g_level
      if (n == st_symbol(k)) begin : g_fresh
        assign current[k] = fresh[k];
      end else if (n > st_symbol(k)) begin : g_held
        assign current[k] = g_next.held_q[k];
      end else begin : g_none
        assign current[k] = '0;
      end
    end
  end

  // OUTPUT
  assign chain_frame_valid = valid_q[ST_OUT];
  assign chain_frame_path.seq = seq_out;
  assign chain_frame_path.path = token_q[ST_OUT] ? '0 : g_symbols[ST_OUT].current;

  function automatic la_num_t gram_entry(input g_cplx_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] g,
                                         input logic [1:0] row, input logic [1:0] column);
    la_num_t entry;
    if (row <= column) begin
      entry.re = LA_NUM_W'(chain_units(g[row][column].re));
      entry.im = LA_NUM_W'(chain_units(g[row][column].im));
    end else begin
      entry.re = LA_NUM_W'(chain_units(g[column][row].re));
      entry.im = -LA_NUM_W'(chain_units(g[column][row].im));
    end
    return entry;
  endfunction

  // rnd(G, 12); the conjugate of the lower triangle is taken after it
  function automatic logic signed [LA_GC_W-1:0] chain_units(input g_part_t part);
    return LA_GC_W'((part + g_part_t'(1 << (LA_CHAIN_SHIFT - 1))) >>> LA_CHAIN_SHIFT);
  endfunction

endmodule
