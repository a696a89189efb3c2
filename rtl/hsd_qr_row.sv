// One Cholesky row of R and W for natural or sorted order, with its pivot choice.
module hsd_qr_row
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
#(
    parameter int unsigned ROW = 0,
    parameter int unsigned BASE = 2,  // first step of this row
    parameter int unsigned LEAD = 0,  // Schur diagonal update ahead of the selection
    parameter int unsigned STEPS = 64,
    parameter int unsigned CTX = 4,
    localparam int unsigned CTX_W = $clog2(CTX)
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  adv,
    input  logic    [     STEPS-1:0]              step_q,
    // Schur complement and the rows above, not yet subtracted
    input  acc_t    [MAX_LAYERS-1:0]              bank_s,
    input  acc_t    [     PAIRS-1:0]              bank_a_re,
    input  acc_t    [     PAIRS-1:0]              bank_a_im,
    input  acc_t    [MAX_LAYERS-1:0][NUM_ANT-1:0] bank_v_re,
    input  acc_t    [MAX_LAYERS-1:0][NUM_ANT-1:0] bank_v_im,
    /* verilator lint_off UNUSEDSIGNAL */
    // Row 0 has no row above it.
    input  r_cplx_t [MAX_LAYERS-1:0]              bank_rprev,
    input  w_cplx_t [   NUM_ANT-1:0]              bank_wprev,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic    [MAX_LAYERS-1:0]              bank_chosen,
    input  logic    [           2:0]              bank_layers,
    input  logic    [           1:0]              bank_mode,
    // Hand-off to the next row
    output acc_t    [MAX_LAYERS-1:0]              next_s,
    output acc_t    [     PAIRS-1:0]              next_a_re,
    output acc_t    [     PAIRS-1:0]              next_a_im,
    output acc_t    [MAX_LAYERS-1:0][NUM_ANT-1:0] next_v_re,
    output acc_t    [MAX_LAYERS-1:0][NUM_ANT-1:0] next_v_im,
    output r_cplx_t [MAX_LAYERS-1:0]              next_rprev,
    output w_cplx_t [   NUM_ANT-1:0]              next_wprev,
    output logic    [MAX_LAYERS-1:0]              next_chosen,
    output logic    [           2:0]              next_layers,
    output logic    [           1:0]              next_mode,
    output logic    [           1:0]              sel_pick,     // from the step after the selection
    // Results of the group at the output slot
    input  logic    [     CTX_W-1:0]              out_slot,
    output r_cplx_t [MAX_LAYERS-1:0]              ctx_row,
    output w_cplx_t [   NUM_ANT-1:0]              ctx_w,
    output logic    [           1:0]              ctx_order,
    output logic                                  ctx_zd,
    output logic    [    ROOT_W-1:0]              ctx_rdiag
);

  localparam int unsigned DIAG_EST_STAGES = 9;  // reciprocal estimate ready
  localparam int unsigned DIAG_STAGES = 11;  // reciprocal correction ready
  localparam int unsigned UPD_MULTS = 4;  // complex products per step
  localparam int unsigned WIDE_MULTS = 8;

  localparam int unsigned StepSel = BASE + LEAD;
  localparam int unsigned StepMux = StepSel + 1;
  localparam int unsigned StepEst = StepMux + DIAG_EST_STAGES;
  localparam int unsigned StepScale = StepEst - 1;
  localparam int unsigned StepWideR = StepEst + 1;
  localparam int unsigned StepWideW = StepWideR + 1;
  localparam int unsigned StepRowR = StepMux + DIAG_STAGES;
  localparam int unsigned StepRowW = StepRowR + 1;

  function automatic logic [CTX_W-1:0] next_slot(logic [CTX_W-1:0] slot);
    return (slot == CTX_W'(CTX - 1)) ? '0 : slot + 1'b1;
  endfunction

  acc_t [MAX_LAYERS-1:0] s_cur;
  acc_t [PAIRS-1:0] a_re_cur;
  acc_t [PAIRS-1:0] a_im_cur;
  acc_t [MAX_LAYERS-1:0][NUM_ANT-1:0] v_re_cur;
  acc_t [MAX_LAYERS-1:0][NUM_ANT-1:0] v_im_cur;

  if (ROW == 0) begin : g_direct
    assign s_cur    = bank_s;
    assign a_re_cur = bank_a_re;
    assign a_im_cur = bank_a_im;
    assign v_re_cur = bank_v_re;
    assign v_im_cur = bank_v_im;
  end else begin : g_update
    // SCHUR DIAGONAL
    logic signed [PROD_W-1:0] sq_re_q[MAX_LAYERS];
    logic signed [PROD_W-1:0] sq_im_q[MAX_LAYERS];
    acc_t [MAX_LAYERS-1:0] s_upd_q;

    always_ff @(posedge clk) begin
      if (adv && step_q[BASE]) begin
        for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
          sq_re_q[c] <= PROD_W'(bank_rprev[c].re * bank_rprev[c].re);
          sq_im_q[c] <= PROD_W'(bank_rprev[c].im * bank_rprev[c].im);
        end
      end
      if (adv && step_q[BASE+1]) begin
        for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
          s_upd_q[c] <= bank_s[c] - ACC_W'(sq_re_q[c]) - ACC_W'(sq_im_q[c]);
        end
      end
    end

    // OFF-DIAGONAL AND W UPDATE
    // Four complex products per step: the six pairs in steps 1 and 2,
    // then one layer's four antennas in each of steps 3 to 6. The
    // operands are registered a step ahead to keep the step decode off the
    // multipliers. The products are taken off in two halves, the low half
    // with its carry in the step after the products and the high half a
    // step later, because one carry chain of 42 bits leaves too little of
    // the period. Neither costs latency, because the updates are first read
    // at the scaling step.
    localparam int unsigned LOW_BITS = ACC_W / 2;
    localparam int unsigned HIGH_BITS = ACC_W - LOW_BITS;
    localparam int unsigned PHIGH_W = PROD_W - LOW_BITS;

    typedef logic signed [LOW_BITS+1:0] low_t;  // low half and its carry
    typedef logic signed [PHIGH_W-1:0] phigh_t;
    typedef logic signed [HIGH_BITS-1:0] high_t;

    // bank - p - q, or bank - p + q, over the low bits
    function automatic low_t low_diff(logic [LOW_BITS-1:0] bank, logic [LOW_BITS-1:0] p,
                                      logic [LOW_BITS-1:0] q, logic q_add);
      return q_add ? low_t'({2'b00, bank}) - low_t'({2'b00, p}) + low_t'({2'b00, q})
          : low_t'({2'b00, bank}) - low_t'({2'b00, p}) - low_t'({2'b00, q});
    endfunction

    function automatic high_t high_diff(high_t bank, phigh_t p, phigh_t q, logic q_add,
                                        logic signed [1:0] carry);
      return q_add ? bank - high_t'(p) + high_t'(q) + high_t'(carry)
          : bank - high_t'(p) - high_t'(q) + high_t'(carry);
    endfunction

    r_cplx_t upd_x[UPD_MULTS];
    r_cplx_t upd_y[UPD_MULTS];
    r_cplx_t upd_x_q[UPD_MULTS];
    r_cplx_t upd_y_q[UPD_MULTS];
    logic signed [PROD_W-1:0] upd_rr_q[UPD_MULTS];
    logic signed [PROD_W-1:0] upd_ii_q[UPD_MULTS];
    logic signed [PROD_W-1:0] upd_ri_q[UPD_MULTS];
    logic signed [PROD_W-1:0] upd_ir_q[UPD_MULTS];
    phigh_t upd_rr_high_q[UPD_MULTS];
    phigh_t upd_ii_high_q[UPD_MULTS];
    phigh_t upd_ri_high_q[UPD_MULTS];
    phigh_t upd_ir_high_q[UPD_MULTS];
    logic signed [1:0] carry_re_q[UPD_MULTS];
    logic signed [1:0] carry_im_q[UPD_MULTS];
    acc_cplx_t low_bank[UPD_MULTS];  // the entry each lane updates, by half
    acc_cplx_t high_bank[UPD_MULTS];
    low_t low_re[UPD_MULTS];
    low_t low_im[UPD_MULTS];
    high_t high_re[UPD_MULTS];
    high_t high_im[UPD_MULTS];
    acc_t [PAIRS-1:0] a_upd_re_q;
    acc_t [PAIRS-1:0] a_upd_im_q;
    acc_t [MAX_LAYERS-1:0][NUM_ANT-1:0] v_upd_re_q;
    acc_t [MAX_LAYERS-1:0][NUM_ANT-1:0] v_upd_im_q;

    always_comb begin
      for (int unsigned m = 0; m < UPD_MULTS; m++) begin
        upd_x[m] = '0;
        upd_y[m] = '0;
      end
      if (step_q[BASE]) begin
        for (int unsigned m = 0; m < UPD_MULTS; m++) begin
          upd_x[m] = bank_rprev[pair_row(m)];
          upd_y[m] = bank_rprev[pair_col(m)];
        end
      end else if (step_q[BASE+1]) begin
        for (int unsigned m = 0; m < PAIRS - UPD_MULTS; m++) begin
          upd_x[m] = bank_rprev[pair_row(UPD_MULTS+m)];
          upd_y[m] = bank_rprev[pair_col(UPD_MULTS+m)];
        end
      end else begin
        for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
          if (step_q[BASE+2+c]) begin
            for (int unsigned a = 0; a < NUM_ANT; a++) begin
              upd_x[a] = bank_rprev[c];
              upd_y[a] = bank_wprev[a];
            end
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (adv && (|step_q[BASE+5:BASE])) begin
        upd_x_q <= upd_x;
        upd_y_q <= upd_y;
      end
      if (adv && (|step_q[BASE+6:BASE+1])) begin
        for (int unsigned m = 0; m < UPD_MULTS; m++) begin
          upd_rr_q[m] <= upd_x_q[m].re * upd_y_q[m].re;
          upd_ii_q[m] <= upd_x_q[m].im * upd_y_q[m].im;
          upd_ri_q[m] <= upd_x_q[m].re * upd_y_q[m].im;
          upd_ir_q[m] <= upd_x_q[m].im * upd_y_q[m].re;
        end
      end
      if (adv && (|step_q[BASE+7:BASE+2])) begin
        for (int unsigned m = 0; m < UPD_MULTS; m++) begin
          upd_rr_high_q[m] <= upd_rr_q[m][PROD_W-1:LOW_BITS];
          upd_ii_high_q[m] <= upd_ii_q[m][PROD_W-1:LOW_BITS];
          upd_ri_high_q[m] <= upd_ri_q[m][PROD_W-1:LOW_BITS];
          upd_ir_high_q[m] <= upd_ir_q[m][PROD_W-1:LOW_BITS];
          carry_re_q[m] <= low_re[m][LOW_BITS+1:LOW_BITS];
          carry_im_q[m] <= low_im[m][LOW_BITS+1:LOW_BITS];
        end
      end
      // Pairs 0 to 3, pairs 4 and 5, then the W columns, low halves first
      if (adv && step_q[BASE+2]) begin
        for (int unsigned m = 0; m < UPD_MULTS; m++) begin
          a_upd_re_q[m][LOW_BITS-1:0] <= low_re[m][LOW_BITS-1:0];
          a_upd_im_q[m][LOW_BITS-1:0] <= low_im[m][LOW_BITS-1:0];
        end
      end
      if (adv && step_q[BASE+3]) begin
        for (int unsigned m = 0; m < UPD_MULTS; m++) begin
          a_upd_re_q[m][ACC_W-1:LOW_BITS] <= high_re[m];
          a_upd_im_q[m][ACC_W-1:LOW_BITS] <= high_im[m];
        end
        for (int unsigned m = 0; m < PAIRS - UPD_MULTS; m++) begin
          a_upd_re_q[UPD_MULTS+m][LOW_BITS-1:0] <= low_re[m][LOW_BITS-1:0];
          a_upd_im_q[UPD_MULTS+m][LOW_BITS-1:0] <= low_im[m][LOW_BITS-1:0];
        end
      end
      if (adv && step_q[BASE+4]) begin
        for (int unsigned m = 0; m < PAIRS - UPD_MULTS; m++) begin
          a_upd_re_q[UPD_MULTS+m][ACC_W-1:LOW_BITS] <= high_re[m];
          a_upd_im_q[UPD_MULTS+m][ACC_W-1:LOW_BITS] <= high_im[m];
        end
      end
      for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
        if (adv && step_q[BASE+4+c]) begin
          for (int unsigned a = 0; a < NUM_ANT; a++) begin
            v_upd_re_q[c][a][LOW_BITS-1:0] <= low_re[a][LOW_BITS-1:0];
            v_upd_im_q[c][a][LOW_BITS-1:0] <= low_im[a][LOW_BITS-1:0];
          end
        end
        if (adv && step_q[BASE+5+c]) begin
          for (int unsigned a = 0; a < NUM_ANT; a++) begin
            v_upd_re_q[c][a][ACC_W-1:LOW_BITS] <= high_re[a];
            v_upd_im_q[c][a][ACC_W-1:LOW_BITS] <= high_im[a];
          end
        end
      end
    end

    always_comb begin
      for (int unsigned m = 0; m < UPD_MULTS; m++) begin
        low_bank[m]  = '0;
        high_bank[m] = '0;
        if (step_q[BASE+2]) begin
          low_bank[m] = {bank_a_im[m], bank_a_re[m]};
        end
        if (step_q[BASE+3]) begin
          high_bank[m] = {bank_a_im[m], bank_a_re[m]};
        end
        if (m < PAIRS - UPD_MULTS) begin
          if (step_q[BASE+3]) begin
            low_bank[m] = {bank_a_im[UPD_MULTS+m], bank_a_re[UPD_MULTS+m]};
          end
          if (step_q[BASE+4]) begin
            high_bank[m] = {bank_a_im[UPD_MULTS+m], bank_a_re[UPD_MULTS+m]};
          end
        end
        for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
          if (step_q[BASE+4+c]) begin
            low_bank[m] = {bank_v_im[c][m], bank_v_re[c][m]};
          end
          if (step_q[BASE+5+c]) begin
            high_bank[m] = {bank_v_im[c][m], bank_v_re[c][m]};
          end
        end
        low_re[m] = low_diff(low_bank[m].re[LOW_BITS-1:0], upd_rr_q[m][LOW_BITS-1:0],
                             upd_ii_q[m][LOW_BITS-1:0], 1'b0);
        low_im[m] = low_diff(low_bank[m].im[LOW_BITS-1:0], upd_ri_q[m][LOW_BITS-1:0],
                             upd_ir_q[m][LOW_BITS-1:0], 1'b1);
        high_re[m] = high_diff(high_bank[m].re[ACC_W-1:LOW_BITS], upd_rr_high_q[m],
                               upd_ii_high_q[m], 1'b0, carry_re_q[m]);
        high_im[m] = high_diff(high_bank[m].im[ACC_W-1:LOW_BITS], upd_ri_high_q[m],
                               upd_ir_high_q[m], 1'b1, carry_im_q[m]);
      end
    end

    assign s_cur    = s_upd_q;
    assign a_re_cur = a_upd_re_q;
    assign a_im_cur = a_upd_im_q;
    assign v_re_cur = v_upd_re_q;
    assign v_im_cur = v_upd_im_q;
  end

  // PIVOT SELECTION
  logic active;
  logic [MAX_LAYERS-1:0] cand;
  logic [MAX_LAYERS-1:0] win;
  logic [1:0] pick;
  logic [1:0] pick_q;
  logic active_q;
  logic [DN_W-1:0] dn_c_q[MAX_LAYERS];
  logic [SHIFT_W-1:0] shift_c_q[MAX_LAYERS];
  logic [MAX_LAYERS-1:0] zero_c_q;

  always_comb begin
    active = 3'(unsigned'(ROW)) < bank_layers;
    for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
      cand[c] = (3'(c) < bank_layers) && !bank_chosen[c];
    end
    for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
      win[c] = cand[c];
      for (int unsigned other = 0; other < MAX_LAYERS; other++) begin
        if (other != c && cand[other]) begin
          if (c < other) begin
            win[c] &= s_cur[c] <= s_cur[other];
          end else begin
            win[c] &= s_cur[c] < s_cur[other];
          end
        end
      end
    end
    pick = 2'(ROW);
    if (bank_mode == ORDER_SORTED) begin
      pick = '0;
      for (int unsigned c = MAX_LAYERS; c > 0; c--) begin
        if (win[c-1]) begin
          pick = 2'(c - 1);
        end
      end
    end
    if (!active) begin
      pick = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (adv && step_q[StepSel]) begin
      pick_q   <= pick;
      active_q <= active;
      for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
        dn_c_q[c]    <= norm_value(s_cur[c]);
        shift_c_q[c] <= norm_shift(s_cur[c]);
        zero_c_q[c]  <= s_cur[c] < $signed(ACC_W'(ZERO_MIN));
      end
    end
  end

  assign sel_pick = pick_q;

  // DIAGONAL ROOT AND RECIPROCAL
  logic [SHIFT_W-1:0] shift_q;
  logic zd_q;
  logic [ROOT_W-1:0] rdiag;
  logic [RECIP_W-1:0] recip_est;
  logic recip_up;
  logic recip_down;

  always_ff @(posedge clk) begin
    if (adv && step_q[StepMux]) begin
      shift_q <= shift_c_q[pick_q];
      zd_q    <= active_q && zero_c_q[pick_q];
    end
  end

  hsd_qr_diag #(
      .DN_W   (DN_W),
      .SHIFT_W(SHIFT_W)
  ) u_diag (
      .clk       (clk),
      .rst_n     (rst_n),
      .adv       (adv),
      .in_valid  (step_q[StepMux]),
      .dn        (dn_c_q[pick_q]),
      .shift     (shift_c_q[pick_q]),
      .rdiag     (rdiag),
      .recip_est (recip_est),
      .recip_up  (recip_up),
      .recip_down(recip_down)
  );

  // SCALING OPERANDS
  // N and V are shifted by the root's normalization so that every row
  // uses the fixed shift of 35, and clamped where the result saturates.
  acc_t n_re[MAX_LAYERS];
  acc_t n_im[MAX_LAYERS];
  scaled_t ns_r_q[2*MAX_LAYERS];
  scaled_t wide_q[WIDE_MULTS];  // operands of the products, those of R, then those of W

  always_comb begin
    for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
      n_re[c] = '0;
      n_im[c] = '0;
      for (int unsigned id = 0; id < PAIRS; id++) begin
        if (pair_row(id) == pick_q && pair_col(id) == 2'(c)) begin
          n_re[c] = a_re_cur[id];
          n_im[c] = a_im_cur[id];
        end else if (pair_row(id) == 2'(c) && pair_col(id) == pick_q) begin
          n_re[c] = a_re_cur[id];
          n_im[c] = -a_im_cur[id];
        end
      end
    end
  end

  // The W operands take the product register once the R products are
  // formed, which keeps a select off the multipliers. They hold for the
  // W row's rounding, and V is not written again before then.
  always_ff @(posedge clk) begin
    if (adv && step_q[StepScale]) begin
      for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
        ns_r_q[2*c]   <= clamp_shift(n_re[c], shift_q);
        ns_r_q[2*c+1] <= clamp_shift(n_im[c], shift_q);
        wide_q[2*c]   <= clamp_shift(n_re[c], shift_q);
        wide_q[2*c+1] <= clamp_shift(n_im[c], shift_q);
      end
    end
    if (adv && step_q[StepWideR]) begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        wide_q[2*a]   <= clamp_shift(v_re_cur[pick_q][a], shift_q);
        wide_q[2*a+1] <= clamp_shift(v_im_cur[pick_q][a], shift_q);
      end
    end
  end

  // WIDE PRODUCTS
  // The R row goes first because the next row waits for it. The estimate
  // is registered before the products, which keeps its fan-out to the 16
  // multipliers out of their step and leaves the rows where they were.
  logic [RECIP_W-1:0] recip_q;
  logic [RECIP_W-1:0] recip_low_q;  // the estimate again, for the low products
  logic signed [PROD_W-1:0] wide_high[WIDE_MULTS];
  logic [2*LOW_W-1:0] wide_low[WIDE_MULTS];
  logic signed [PROD_W-1:0] r_high_q[WIDE_MULTS];
  logic [2*LOW_W-1:0] r_low_q[WIDE_MULTS];
  logic signed [PROD_W-1:0] w_high_q[WIDE_MULTS];
  logic [2*LOW_W-1:0] w_low_q[WIDE_MULTS];

  always_comb begin
    for (int unsigned lane = 0; lane < WIDE_MULTS; lane++) begin
      wide_high[lane] = PROD_W'($signed(wide_q[lane][SCALED_W-1:LOW_W]) * $signed({1'b0, recip_q}));
      wide_low[lane] = (2 * LOW_W)'($unsigned(wide_q[lane][LOW_W-1:0])) * (2 * LOW_W)'(recip_low_q);
    end
  end

  // The copy for the low products is loaded in every step, which keeps it a
  // register of its own. The estimate holds until the next group's, so both
  // copies agree while the products are formed.
  always_ff @(posedge clk) begin
    if (adv) begin
      recip_low_q <= recip_est;
    end
    if (adv && step_q[StepEst]) begin
      recip_q <= recip_est;
    end
    if (adv && step_q[StepWideR]) begin
      r_high_q <= wide_high;
      r_low_q  <= wide_low;
    end
    if (adv && step_q[StepWideW]) begin
      w_high_q <= wide_high;
      w_low_q  <= wide_low;
    end
  end

  // ROWS
  logic keep;
  r_cplx_t [MAX_LAYERS-1:0] rrow;
  w_cplx_t [NUM_ANT-1:0] wrow;
  logic [CTX_W-1:0] slot_q;

  assign keep = active_q && !zd_q;

  always_comb begin
    rrow = '0;
    wrow = '0;
    if (keep) begin
      for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
        rrow[c].re = scale_round(r_high_q[2*c], r_low_q[2*c], ns_r_q[2*c], recip_up, recip_down);
        rrow[c].im =
            scale_round(r_high_q[2*c+1], r_low_q[2*c+1], ns_r_q[2*c+1], recip_up, recip_down);
      end
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        wrow[a].re = scale_round(w_high_q[2*a], w_low_q[2*a], wide_q[2*a], recip_up, recip_down);
        wrow[a].im =
            scale_round(w_high_q[2*a+1], w_low_q[2*a+1], wide_q[2*a+1], recip_up, recip_down);
      end
    end
  end

  // Row results wait in a ring until the group reaches the output.
  r_cplx_t [MAX_LAYERS-1:0] ring_row_q[CTX];
  w_cplx_t [NUM_ANT-1:0] ring_w_q[CTX];
  logic [1:0] ring_order_q[CTX];
  logic ring_zd_q[CTX];
  logic [ROOT_W-1:0] ring_rdiag_q[CTX];

  always_ff @(posedge clk) begin
    if (adv && step_q[StepRowR]) begin
      ring_row_q[slot_q]   <= rrow;
      ring_order_q[slot_q] <= pick_q;
      ring_zd_q[slot_q]    <= zd_q;
      ring_rdiag_q[slot_q] <= keep ? rdiag : '0;
    end
    if (adv && step_q[StepRowW]) begin
      ring_w_q[slot_q] <= wrow;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
    end else if (adv && step_q[StepRowW]) begin
      slot_q <= next_slot(slot_q);
    end
  end

  // The output slot arrives at a port, so a slot past the last context
  // reads slot 0 rather than x. QR never sends such a slot.
  logic [CTX_W-1:0] ring_slot;

  assign ring_slot = (32'(out_slot) < CTX) ? out_slot : '0;

  assign ctx_row   = ring_row_q[ring_slot];
  assign ctx_w     = ring_w_q[ring_slot];
  assign ctx_order = ring_order_q[ring_slot];
  assign ctx_zd    = ring_zd_q[ring_slot];
  assign ctx_rdiag = ring_rdiag_q[ring_slot];

  // HANDOFF TO THE NEXT ROW
  logic [MAX_LAYERS-1:0] chosen_q;
  logic [2:0] layers_q;
  logic [1:0] mode_q;

  always_ff @(posedge clk) begin
    if (adv && step_q[StepSel]) begin
      chosen_q <= bank_chosen | (active ? MAX_LAYERS'(1) << pick : '0);
      layers_q <= bank_layers;
      mode_q   <= bank_mode;
    end
    if (adv && step_q[StepRowW]) begin
      next_wprev <= wrow;
    end
    if (adv && step_q[StepRowR]) begin
      next_rprev  <= rrow;
      next_chosen <= chosen_q;
      next_layers <= layers_q;
      next_mode   <= mode_q;
    end
  end

  if (ROW == 0) begin : g_handoff_copy
    // The next group writes the Gram sums again before row 1 has read them all.
    always_ff @(posedge clk) begin
      if (adv && step_q[StepRowR]) begin
        next_s    <= s_cur;
        next_a_re <= a_re_cur;
        next_a_im <= a_im_cur;
        next_v_re <= v_re_cur;
        next_v_im <= v_im_cur;
      end
    end
  end else begin : g_handoff_direct
    // The next row starts 15 steps after this one and reads each half of
    // every entry at least a step before this row writes it again for the
    // next group, 16 steps on, so it reads the updates in place.
    assign next_s    = s_cur;
    assign next_a_re = a_re_cur;
    assign next_a_im = a_im_cur;
    assign next_v_re = v_re_cur;
    assign next_v_im = v_im_cur;
  end

endmodule
