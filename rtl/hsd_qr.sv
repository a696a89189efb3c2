// Fixed-point QR of one channel group with layer ordering.
module hsd_qr
  import hsd_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    ingest_qr_valid,
    output logic    qr_ingest_ready,
    input  qr_in_t  ingest_qr_group,
    output logic    qr_rstore_valid,
    input  logic    rstore_qr_ready,
    output rentry_t qr_rstore_entry,
    output logic    qr_rotate_valid,
    input  logic    rotate_qr_ready,
    output qr_out_t qr_rotate_group
);

  // SIZES
  localparam int unsigned ACC_W = 42;  // Schur complement parts
  localparam int unsigned SQ_W = 2 * IN_W;  // raw Gram product
  localparam int unsigned DN_W = 36;  // normalized diagonal
  localparam int unsigned ROOT_W = DN_W / 2;
  localparam int unsigned RECIP_W = ROOT_W + 1;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SCALED_W = 39;  // N or V clamped and shifted by the root shift
  localparam int unsigned LOW_W = 19;  // lower part of a scaled value
  localparam int unsigned WIDE_W = 60;
  localparam int unsigned PROD_W = 2 * R_W;
  localparam int unsigned PAIRS = 6;  // off-diagonal Gram entries
  localparam int unsigned GRAM_MULTS = 32;
  localparam int unsigned UPD_MULTS = 4;  // complex products per step
  localparam int unsigned WIDE_MULTS = 8;
  localparam int unsigned SPACING = 16;  // cycles between accepted groups
  localparam int unsigned GAP_W = $clog2(SPACING);
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(SPACING - 1);
  localparam int unsigned SCALE_EXP = 35;  // b + 17 with R normalized to 18 bits
  localparam int unsigned DIAG_EST_STAGES = 9;  // reciprocal estimate ready
  localparam int unsigned DIAG_STAGES = 11;  // reciprocal correction ready
  localparam int unsigned ZERO_MIN = ZERO_DIAG_MIN;

  // SCHEDULE
  localparam int unsigned GRAM_STEPS = 2;  // input to the first diagonal
  localparam int unsigned LEAD_STEPS = 2;  // Schur diagonal update ahead of each later row
  localparam int unsigned CORE_STEPS = 13;  // selection to the next row's start

  function automatic int unsigned row_lead(int unsigned k);
    return (k == 0) ? 0 : LEAD_STEPS;
  endfunction

  function automatic int unsigned row_base(int unsigned k);
    int unsigned base;
    base = GRAM_STEPS;
    for (int unsigned i = 0; i < k; i++) begin
      base += row_lead(i) + CORE_STEPS;
    end
    return base;
  endfunction

  localparam int unsigned STEP_OUT = row_base(MAX_LAYERS) + 1;
  localparam int unsigned STEPS = STEP_OUT + 1;

  // Results wait in rings until the output step. Groups write a ring at
  // least 16 steps apart, so the slots must cover the metadata written in
  // step 1 until STEP_OUT.
  localparam int unsigned CTX = (STEP_OUT - 1) / SPACING + 1;
  localparam int unsigned CTX_W = $clog2(CTX);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  // HELPERS
  // Pairs (0,1) (0,2) (0,3) (1,2) (1,3) (2,3) of the upper triangle
  function automatic logic [1:0] pair_row(int unsigned id);
    return (id < 3) ? 2'd0 : (id < 5) ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [1:0] pair_col(int unsigned id);
    return (id == 0) ? 2'd1 : (id == 1 || id == 3) ? 2'd2 : 2'd3;
  endfunction

  function automatic logic [CTX_W-1:0] next_slot(logic [CTX_W-1:0] slot);
    return (slot == CTX_W'(CTX - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [IN_W-1:0] magnitude(in_part_t value);
    return value[IN_W-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  function automatic logic [SHIFT_W-1:0] norm_shift(acc_t value);
    logic [SHIFT_W-1:0] shift;
    shift = '0;
    for (int unsigned i = 0; i < DN_W / 2; i++) begin
      if (value[2*i+:2] != 2'b00) begin
        shift = SHIFT_W'(DN_W / 2 - 1 - i);
      end
    end
    return shift;
  endfunction

  function automatic logic [DN_W-1:0] norm_value(acc_t value);
    return DN_W'($unsigned(value)) << (2 * norm_shift(value));
  endfunction

  function automatic scaled_t clamp_shift(acc_t value, logic [SHIFT_W-1:0] shift);
    logic signed [ACC_W+11:0] wide;
    wide = (ACC_W + 12)'(value) <<< shift;
    if (wide > (ACC_W + 12)'((64'sd1 <<< (SCALED_W - 1)) - 1)) begin
      return scaled_t'((64'sd1 <<< (SCALED_W - 1)) - 1);
    end else if (wide < -(ACC_W + 12)'(64'sd1 <<< (SCALED_W - 1))) begin
      return scaled_t'(-(64'sd1 <<< (SCALED_W - 1)));
    end
    return scaled_t'(wide);
  endfunction

  // The reciprocal estimate can be one off, so the scaled operand itself
  // is added or taken away to finish the product with the exact M.
  function automatic r_part_t scale_round(logic signed [PROD_W-1:0] high, logic [2*LOW_W-1:0] low,
                                          scaled_t operand, logic up, logic down);
    logic signed [WIDE_W-1:0] sum;
    logic signed [WIDE_W-1:0] fix;
    logic signed [WIDE_W-SCALE_EXP-1:0] rounded;
    fix = up ? WIDE_W'(operand) : down ? -WIDE_W'(operand) : WIDE_W'(0);
    sum = (WIDE_W'(high) <<< LOW_W) + $signed({{(WIDE_W - 2 * LOW_W) {1'b0}}, low}) + fix +
        (WIDE_W'(1) <<< (SCALE_EXP - 1));
    rounded = (WIDE_W - SCALE_EXP)'(sum >>> SCALE_EXP);
    if (rounded > (WIDE_W - SCALE_EXP)'((1 <<< (R_W - 1)) - 1)) begin
      return r_part_t'((1 <<< (R_W - 1)) - 1);
    end else if (rounded < -(WIDE_W - SCALE_EXP)'(1 <<< (R_W - 1))) begin
      return r_part_t'(-(1 <<< (R_W - 1)));
    end
    return r_part_t'(rounded);
  endfunction

  // FLOW CONTROL
  // Every register of a step is written by one group at a time and read
  // within 16 steps, so the fixed spacing keeps groups apart.
  logic [STEPS-1:0] step_q;
  logic [GAP_W-1:0] gap_q;
  logic run_q;
  logic rstore_pend_q;
  logic rotate_pend_q;
  logic stall;
  logic adv;
  logic accept;
  logic out_load;

  assign stall = step_q[STEP_OUT] && (rstore_pend_q || rotate_pend_q);
  assign adv = !stall;
  assign qr_ingest_ready = run_q && adv && (gap_q == GAP_LAST);
  assign accept = ingest_qr_valid && qr_ingest_ready;
  assign out_load = adv && step_q[STEP_OUT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      step_q <= '0;
      gap_q  <= '1;
    end else begin
      run_q <= 1'b1;
      if (adv) begin
        step_q <= {step_q[STEPS-2:0], accept};
      end
      if (accept) begin
        gap_q <= '0;
      end else if (adv && gap_q != GAP_LAST) begin
        gap_q <= gap_q + 1'b1;
      end
    end
  end

  // INPUT
  qr_in_t in_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      in_q.grp        <= ingest_qr_group.grp;
      in_q.layers     <= ingest_qr_group.layers;
      in_q.order_mode <= ingest_qr_group.order_mode;
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        if (l < ingest_qr_group.layers) begin
          in_q.h[l] <= ingest_qr_group.h[l];
        end else begin
          in_q.h[l] <= '0;
        end
      end
    end
  end

  // GROUP EXPONENT
  logic [IN_W-1:0] mag_or;
  logic [3:0] sh;
  logic [3:0] sh_q;

  always_comb begin
    mag_or = '0;
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        mag_or |= magnitude(in_q.h[l][a].re) | magnitude(in_q.h[l][a].im);
      end
    end
    sh = '0;
    for (int unsigned b = 0; b < IN_W; b++) begin
      if (mag_or[b]) begin
        sh = 4'(IN_W - 1 - b);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && step_q[0]) begin
      sh_q <= sh;
    end
  end

  // GRAM PRODUCTS
  // One bank of multipliers takes the diagonal in step 0 and two
  // off-diagonal pairs in each of steps 1 to 3.
  in_part_t gram_x[GRAM_MULTS];
  in_part_t gram_y[GRAM_MULTS];
  logic signed [SQ_W-1:0] gram_prod_q[GRAM_MULTS];
  logic [1:0] gram_pair_group;

  always_comb begin
    gram_pair_group = step_q[1] ? 2'd0 : step_q[2] ? 2'd1 : 2'd2;
    for (int unsigned m = 0; m < GRAM_MULTS; m++) begin
      gram_x[m] = '0;
      gram_y[m] = '0;
    end
    if (step_q[0]) begin
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          gram_x[(l*NUM_ANT+a)*2]   = in_q.h[l][a].re;
          gram_y[(l*NUM_ANT+a)*2]   = in_q.h[l][a].re;
          gram_x[(l*NUM_ANT+a)*2+1] = in_q.h[l][a].im;
          gram_y[(l*NUM_ANT+a)*2+1] = in_q.h[l][a].im;
        end
      end
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          gram_x[(slot*NUM_ANT+a)*4]   = in_q.h[pair_row(2*gram_pair_group+slot)][a].re;
          gram_y[(slot*NUM_ANT+a)*4]   = in_q.h[pair_col(2*gram_pair_group+slot)][a].re;
          gram_x[(slot*NUM_ANT+a)*4+1] = in_q.h[pair_row(2*gram_pair_group+slot)][a].im;
          gram_y[(slot*NUM_ANT+a)*4+1] = in_q.h[pair_col(2*gram_pair_group+slot)][a].im;
          gram_x[(slot*NUM_ANT+a)*4+2] = in_q.h[pair_row(2*gram_pair_group+slot)][a].re;
          gram_y[(slot*NUM_ANT+a)*4+2] = in_q.h[pair_col(2*gram_pair_group+slot)][a].im;
          gram_x[(slot*NUM_ANT+a)*4+3] = in_q.h[pair_row(2*gram_pair_group+slot)][a].im;
          gram_y[(slot*NUM_ANT+a)*4+3] = in_q.h[pair_col(2*gram_pair_group+slot)][a].re;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && (|step_q[3:0])) begin
      for (int unsigned m = 0; m < GRAM_MULTS; m++) begin
        gram_prod_q[m] <= gram_x[m] * gram_y[m];
      end
    end
  end

  // GRAM SUMS
  acc_t gram_s_q[MAX_LAYERS];
  acc_t gram_a_re_q[PAIRS];
  acc_t gram_a_im_q[PAIRS];
  acc_t gram_v_re_q[MAX_LAYERS][NUM_ANT];
  acc_t gram_v_im_q[MAX_LAYERS][NUM_ANT];
  acc_t diag_sum[MAX_LAYERS];
  acc_t pair_re[2];
  acc_t pair_im[2];
  logic [1:0] sum_pair_group;

  always_comb begin
    sum_pair_group = step_q[2] ? 2'd0 : step_q[3] ? 2'd1 : 2'd2;
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      diag_sum[l] = '0;
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        diag_sum[l] += ACC_W'(gram_prod_q[(l*NUM_ANT+a)*2]) + ACC_W'(gram_prod_q[(l*NUM_ANT+a)*2+1]);
      end
    end
    for (int unsigned slot = 0; slot < 2; slot++) begin
      pair_re[slot] = '0;
      pair_im[slot] = '0;
      for (int unsigned a = 0; a < NUM_ANT; a++) begin
        pair_re[slot] += ACC_W'(gram_prod_q[(slot*NUM_ANT+a)*4])
            + ACC_W'(gram_prod_q[(slot*NUM_ANT+a)*4+1]);
        pair_im[slot] += ACC_W'(gram_prod_q[(slot*NUM_ANT+a)*4+2])
            - ACC_W'(gram_prod_q[(slot*NUM_ANT+a)*4+3]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && step_q[1]) begin
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        gram_s_q[l] <= diag_sum[l] <<< (2 * sh_q);
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          gram_v_re_q[l][a] <= (ACC_W'(in_q.h[l][a].re) <<< sh_q) <<< W_FRAC;
          gram_v_im_q[l][a] <= -((ACC_W'(in_q.h[l][a].im) <<< sh_q) <<< W_FRAC);
        end
      end
    end
    if (adv && (|step_q[4:2])) begin
      for (int unsigned id = 0; id < PAIRS; id++) begin
        if (2'(id / 2) == sum_pair_group) begin
          gram_a_re_q[id] <= pair_re[id%2] <<< (2 * sh_q);
          gram_a_im_q[id] <= pair_im[id%2] <<< (2 * sh_q);
        end
      end
    end
  end

  // GROUP CONTEXT
  logic [CTX_W-1:0] meta_slot_q;
  logic [CTX_W-1:0] out_slot_q;
  logic [GRP_W-1:0] meta_grp_q[CTX];
  logic [2:0] meta_layers_q[CTX];
  logic [3:0] meta_sh_q[CTX];

  always_ff @(posedge clk) begin
    if (adv && step_q[1]) begin
      meta_grp_q[meta_slot_q]    <= in_q.grp;
      meta_layers_q[meta_slot_q] <= in_q.layers;
      meta_sh_q[meta_slot_q]     <= sh_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_slot_q <= '0;
      out_slot_q  <= '0;
    end else begin
      if (adv && step_q[1]) begin
        meta_slot_q <= next_slot(meta_slot_q);
      end
      if (out_load) begin
        out_slot_q <= next_slot(out_slot_q);
      end
    end
  end

  // ROW INPUTS
  // Unit k reads the Schur complement left by unit k-1 (or the Gram
  // matrix) and that unit's R and W rows, not yet subtracted.
  acc_t bank_s[MAX_LAYERS][MAX_LAYERS];
  acc_t bank_a_re[MAX_LAYERS][PAIRS];
  acc_t bank_a_im[MAX_LAYERS][PAIRS];
  acc_t bank_v_re[MAX_LAYERS][MAX_LAYERS][NUM_ANT];
  acc_t bank_v_im[MAX_LAYERS][MAX_LAYERS][NUM_ANT];
  r_cplx_t [MAX_LAYERS-1:0] bank_rprev[MAX_LAYERS];
  w_cplx_t [NUM_ANT-1:0] bank_wprev[MAX_LAYERS];
  logic [MAX_LAYERS-1:0] bank_chosen[MAX_LAYERS];
  logic [2:0] bank_layers[MAX_LAYERS];
  logic [1:0] bank_mode[MAX_LAYERS];

  assign bank_s[0] = gram_s_q;
  assign bank_a_re[0] = gram_a_re_q;
  assign bank_a_im[0] = gram_a_im_q;
  assign bank_v_re[0] = gram_v_re_q;
  assign bank_v_im[0] = gram_v_im_q;
  assign bank_rprev[0] = '0;
  assign bank_wprev[0] = '0;
  assign bank_chosen[0] = '0;
  assign bank_layers[0] = in_q.layers;
  assign bank_mode[0] = in_q.order_mode;

  // ROW RESULTS AT THE OUTPUT SLOT
  r_cplx_t [MAX_LAYERS-1:0] ctx_row[MAX_LAYERS];
  w_cplx_t [NUM_ANT-1:0] ctx_w[MAX_LAYERS];
  logic [1:0] ctx_order[MAX_LAYERS];
  logic ctx_zd[MAX_LAYERS];
  logic [ROOT_W-1:0] ctx_rdiag[MAX_LAYERS];

  // CHOLESKY ROWS
  for (genvar k = 0; k < MAX_LAYERS; k++) begin : g_row
    localparam int unsigned Base = row_base(k);
    localparam int unsigned StepSel = Base + row_lead(k);
    localparam int unsigned StepMux = StepSel + 1;
    localparam int unsigned StepWideR = StepMux + DIAG_EST_STAGES;
    localparam int unsigned StepScale = StepWideR - 1;
    localparam int unsigned StepWideW = StepWideR + 1;
    localparam int unsigned StepRowR = StepMux + DIAG_STAGES;
    localparam int unsigned StepRowW = StepRowR + 1;

    acc_t s_cur[MAX_LAYERS];
    acc_t a_re_cur[PAIRS];
    acc_t a_im_cur[PAIRS];
    acc_t v_re_cur[MAX_LAYERS][NUM_ANT];
    acc_t v_im_cur[MAX_LAYERS][NUM_ANT];

    if (k == 0) begin : g_direct
      assign s_cur    = bank_s[k];
      assign a_re_cur = bank_a_re[k];
      assign a_im_cur = bank_a_im[k];
      assign v_re_cur = bank_v_re[k];
      assign v_im_cur = bank_v_im[k];
    end else begin : g_update
      // SCHUR DIAGONAL
      logic signed [PROD_W-1:0] sq_re_q[MAX_LAYERS];
      logic signed [PROD_W-1:0] sq_im_q[MAX_LAYERS];
      acc_t s_upd_q[MAX_LAYERS];

      always_ff @(posedge clk) begin
        if (adv && step_q[Base]) begin
          for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
            sq_re_q[c] <= PROD_W'(bank_rprev[k][c].re * bank_rprev[k][c].re);
            sq_im_q[c] <= PROD_W'(bank_rprev[k][c].im * bank_rprev[k][c].im);
          end
        end
        if (adv && step_q[Base+1]) begin
          for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
            s_upd_q[c] <= bank_s[k][c] - ACC_W'(sq_re_q[c]) - ACC_W'(sq_im_q[c]);
          end
        end
      end

      // OFF-DIAGONAL AND W UPDATE
      // Four complex products per step: the six pairs in steps 1 and 2,
      // then one layer's four antennas in each of steps 3 to 6. The
      // operands are registered a step ahead to keep the step decode off the
      // multipliers, which costs no latency because the updates are first
      // read at the scaling step.
      r_cplx_t upd_x[UPD_MULTS];
      r_cplx_t upd_y[UPD_MULTS];
      r_cplx_t upd_x_q[UPD_MULTS];
      r_cplx_t upd_y_q[UPD_MULTS];
      logic signed [PROD_W-1:0] upd_rr_q[UPD_MULTS];
      logic signed [PROD_W-1:0] upd_ii_q[UPD_MULTS];
      logic signed [PROD_W-1:0] upd_ri_q[UPD_MULTS];
      logic signed [PROD_W-1:0] upd_ir_q[UPD_MULTS];
      acc_t a_upd_re_q[PAIRS];
      acc_t a_upd_im_q[PAIRS];
      acc_t v_upd_re_q[MAX_LAYERS][NUM_ANT];
      acc_t v_upd_im_q[MAX_LAYERS][NUM_ANT];

      always_comb begin
        for (int unsigned m = 0; m < UPD_MULTS; m++) begin
          upd_x[m] = '0;
          upd_y[m] = '0;
        end
        if (step_q[Base]) begin
          for (int unsigned m = 0; m < UPD_MULTS; m++) begin
            upd_x[m] = bank_rprev[k][pair_row(m)];
            upd_y[m] = bank_rprev[k][pair_col(m)];
          end
        end else if (step_q[Base+1]) begin
          for (int unsigned m = 0; m < PAIRS - UPD_MULTS; m++) begin
            upd_x[m] = bank_rprev[k][pair_row(UPD_MULTS+m)];
            upd_y[m] = bank_rprev[k][pair_col(UPD_MULTS+m)];
          end
        end else begin
          for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
            if (step_q[Base+2+c]) begin
              for (int unsigned a = 0; a < NUM_ANT; a++) begin
                upd_x[a] = bank_rprev[k][c];
                upd_y[a] = bank_wprev[k][a];
              end
            end
          end
        end
      end

      always_ff @(posedge clk) begin
        if (adv && (|step_q[Base+5:Base])) begin
          upd_x_q <= upd_x;
          upd_y_q <= upd_y;
        end
        if (adv && (|step_q[Base+6:Base+1])) begin
          for (int unsigned m = 0; m < UPD_MULTS; m++) begin
            upd_rr_q[m] <= upd_x_q[m].re * upd_y_q[m].re;
            upd_ii_q[m] <= upd_x_q[m].im * upd_y_q[m].im;
            upd_ri_q[m] <= upd_x_q[m].re * upd_y_q[m].im;
            upd_ir_q[m] <= upd_x_q[m].im * upd_y_q[m].re;
          end
        end
        if (adv && step_q[Base+2]) begin
          for (int unsigned m = 0; m < UPD_MULTS; m++) begin
            a_upd_re_q[m] <= bank_a_re[k][m] - ACC_W'(upd_rr_q[m]) - ACC_W'(upd_ii_q[m]);
            a_upd_im_q[m] <= bank_a_im[k][m] - ACC_W'(upd_ri_q[m]) + ACC_W'(upd_ir_q[m]);
          end
        end
        if (adv && step_q[Base+3]) begin
          for (int unsigned m = 0; m < PAIRS - UPD_MULTS; m++) begin
            a_upd_re_q[UPD_MULTS+m] <= bank_a_re[k][UPD_MULTS+m] - ACC_W'(upd_rr_q[m])
                - ACC_W'(upd_ii_q[m]);
            a_upd_im_q[UPD_MULTS+m] <= bank_a_im[k][UPD_MULTS+m] - ACC_W'(upd_ri_q[m])
                + ACC_W'(upd_ir_q[m]);
          end
        end
        for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
          if (adv && step_q[Base+4+c]) begin
            for (int unsigned a = 0; a < NUM_ANT; a++) begin
              v_upd_re_q[c][a] <= bank_v_re[k][c][a] - ACC_W'(upd_rr_q[a]) - ACC_W'(upd_ii_q[a]);
              v_upd_im_q[c][a] <= bank_v_im[k][c][a] - ACC_W'(upd_ri_q[a]) + ACC_W'(upd_ir_q[a]);
            end
          end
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
      active = 3'(unsigned'(k)) < bank_layers[k];
      for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
        cand[c] = (3'(c) < bank_layers[k]) && !bank_chosen[k][c];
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
      pick = 2'(k);
      if (bank_mode[k] == 2'd1) begin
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
    scaled_t ns_w_q[2*NUM_ANT];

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

    always_ff @(posedge clk) begin
      if (adv && step_q[StepScale]) begin
        for (int unsigned c = 0; c < MAX_LAYERS; c++) begin
          ns_r_q[2*c]   <= clamp_shift(n_re[c], shift_q);
          ns_r_q[2*c+1] <= clamp_shift(n_im[c], shift_q);
        end
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          ns_w_q[2*a]   <= clamp_shift(v_re_cur[pick_q][a], shift_q);
          ns_w_q[2*a+1] <= clamp_shift(v_im_cur[pick_q][a], shift_q);
        end
      end
    end

    // WIDE PRODUCTS
    // The R row goes first because the next row waits for it.
    scaled_t wide_in[WIDE_MULTS];
    logic signed [PROD_W-1:0] wide_high[WIDE_MULTS];
    logic [2*LOW_W-1:0] wide_low[WIDE_MULTS];
    logic signed [PROD_W-1:0] r_high_q[WIDE_MULTS];
    logic [2*LOW_W-1:0] r_low_q[WIDE_MULTS];
    logic signed [PROD_W-1:0] w_high_q[WIDE_MULTS];
    logic [2*LOW_W-1:0] w_low_q[WIDE_MULTS];

    always_comb begin
      for (int unsigned lane = 0; lane < WIDE_MULTS; lane++) begin
        wide_in[lane] = step_q[StepWideR] ? ns_r_q[lane] : ns_w_q[lane];
        wide_high[lane] =
            PROD_W'($signed(wide_in[lane][SCALED_W-1:LOW_W]) * $signed({1'b0, recip_est}));
        wide_low[lane] = (2 * LOW_W)'($unsigned(wide_in[lane][LOW_W-1:0])) *
            (2 * LOW_W)'(recip_est);
      end
    end

    always_ff @(posedge clk) begin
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
          wrow[a].re = scale_round(w_high_q[2*a], w_low_q[2*a], ns_w_q[2*a], recip_up, recip_down);
          wrow[a].im =
              scale_round(w_high_q[2*a+1], w_low_q[2*a+1], ns_w_q[2*a+1], recip_up, recip_down);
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

    assign ctx_row[k]   = ring_row_q[out_slot_q];
    assign ctx_w[k]     = ring_w_q[out_slot_q];
    assign ctx_order[k] = ring_order_q[out_slot_q];
    assign ctx_zd[k]    = ring_zd_q[out_slot_q];
    assign ctx_rdiag[k] = ring_rdiag_q[out_slot_q];

    // HANDOFF TO THE NEXT ROW
    if (k < MAX_LAYERS - 1) begin : g_next
      acc_t s_next_q[MAX_LAYERS];
      acc_t a_re_next_q[PAIRS];
      acc_t a_im_next_q[PAIRS];
      acc_t v_re_next_q[MAX_LAYERS][NUM_ANT];
      acc_t v_im_next_q[MAX_LAYERS][NUM_ANT];
      logic [MAX_LAYERS-1:0] chosen_q;
      logic [2:0] layers_q;
      logic [1:0] mode_q;
      logic [MAX_LAYERS-1:0] chosen_next_q;
      logic [2:0] layers_next_q;
      logic [1:0] mode_next_q;
      r_cplx_t [MAX_LAYERS-1:0] rrow_q;
      w_cplx_t [NUM_ANT-1:0] wrow_q;

      always_ff @(posedge clk) begin
        if (adv && step_q[StepSel]) begin
          chosen_q <= bank_chosen[k] | (active ? MAX_LAYERS'(1) << pick : '0);
          layers_q <= bank_layers[k];
          mode_q   <= bank_mode[k];
        end
        if (adv && step_q[StepRowW]) begin
          wrow_q <= wrow;
        end
        if (adv && step_q[StepRowR]) begin
          rrow_q        <= rrow;
          s_next_q      <= s_cur;
          a_re_next_q   <= a_re_cur;
          a_im_next_q   <= a_im_cur;
          v_re_next_q   <= v_re_cur;
          v_im_next_q   <= v_im_cur;
          chosen_next_q <= chosen_q;
          layers_next_q <= layers_q;
          mode_next_q   <= mode_q;
        end
      end

      assign bank_s[k+1]      = s_next_q;
      assign bank_a_re[k+1]   = a_re_next_q;
      assign bank_a_im[k+1]   = a_im_next_q;
      assign bank_v_re[k+1]   = v_re_next_q;
      assign bank_v_im[k+1]   = v_im_next_q;
      assign bank_rprev[k+1]  = rrow_q;
      assign bank_wprev[k+1]  = wrow_q;
      assign bank_chosen[k+1] = chosen_next_q;
      assign bank_layers[k+1] = layers_next_q;
      assign bank_mode[k+1]   = mode_next_q;
    end
  end

  // OUTPUT
  qr_out_t out_next;
  qr_out_t out_q;

  always_comb begin
    out_next = '0;
    out_next.rent.grp = meta_grp_q[out_slot_q];
    out_next.rent.layers = meta_layers_q[out_slot_q];
    out_next.rent.sh = meta_sh_q[out_slot_q];
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      out_next.rent.order[k]   = ctx_order[k];
      out_next.rent.zdiag[k]   = ctx_zd[k];
      out_next.rent.r[k][k].re = r_part_t'(ctx_rdiag[k]);
      for (int unsigned j = k + 1; j < MAX_LAYERS; j++) begin
        if (3'(j) < meta_layers_q[out_slot_q]) begin
          out_next.rent.r[k][j] = ctx_row[k][ctx_order[j]];
        end
      end
      out_next.w[k] = ctx_w[k];
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q <= out_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rstore_pend_q <= 1'b0;
      rotate_pend_q <= 1'b0;
    end else if (out_load) begin
      rstore_pend_q <= 1'b1;
      rotate_pend_q <= 1'b1;
    end else begin
      if (rstore_qr_ready) begin
        rstore_pend_q <= 1'b0;
      end
      if (rotate_qr_ready) begin
        rotate_pend_q <= 1'b0;
      end
    end
  end

  assign qr_rstore_valid = rstore_pend_q;
  assign qr_rstore_entry = out_q.rent;
  assign qr_rotate_valid = rotate_pend_q;
  assign qr_rotate_group = out_q;

endmodule
