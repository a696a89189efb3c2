// Intake, Gram products, group context, output and step schedule of QR.
module hsd_qr_ctrl
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
(
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        ingest_qr_valid,
    output logic                                        qr_ingest_ready,
    input  qr_in_t                                      ingest_qr_group,
    output logic                                        qr_rstore_valid,
    input  logic                                        rstore_qr_ready,
    output rentry_t                                     qr_rstore_entry,
    output logic                                        qr_rotate_valid,
    input  logic                                        rotate_qr_ready,
    output qr_out_t                                     qr_rotate_group,
    input  logic                                        la_qr_free,
    output logic                                        qr_la_take,
    output logic                                        qr_la_grp_valid,
    output la_grp_t                                     qr_la_grp,
    output logic                                        qr_la_ord_valid,
    output la_ord_t                                     qr_la_ord,
    // Step schedule and the slot of the group at each step
    output logic                                        adv,
    output logic       [  QR_STEPS-1:0]                 step_q,
    output logic       [  QR_STEPS-1:0][  QR_CTX_W-1:0] step_slot_q,
    output logic       [  QR_CTX_W-1:0]                 out_slot_q,
    // Group context by slot
    output logic       [    QR_CTX-1:0][           2:0] meta_layers_q,
    output logic       [    QR_CTX-1:0][           3:0] meta_qm_q,
    output logic       [    QR_CTX-1:0][           3:0] meta_sh_q,
    output logic       [    QR_CTX-1:0]                 meta_mr_q,
    // Channel and Gram matrix of the group in flight
    output ant_vec_t   [MAX_LAYERS-1:0]                 in_h_q,
    output logic       [           2:0]                 in_layers_q,
    output logic       [           1:0]                 in_mode_q,
    output acc_t       [MAX_LAYERS-1:0]                 gram_s_q,
    output acc_t       [     PAIRS-1:0]                 gram_a_re_q,
    output acc_t       [     PAIRS-1:0]                 gram_a_im_q,
    output acc_t       [MAX_LAYERS-1:0][   NUM_ANT-1:0] gram_v_re_q,
    output acc_t       [MAX_LAYERS-1:0][   NUM_ANT-1:0] gram_v_im_q,
    output zsum_cplx_t [MAX_LAYERS-1:0]                 pilot_z_q,        // conj(H) yp
    // Picks of rows 0 to 2, from the step after each selection
    input  logic       [           2:0][           1:0] sel_pick,
    // Row results at the output slot
    input  r_cplx_t    [MAX_LAYERS-1:0][MAX_LAYERS-1:0] ctx_row,
    input  w_cplx_t    [MAX_LAYERS-1:0][   NUM_ANT-1:0] ctx_w,
    input  logic       [MAX_LAYERS-1:0][           1:0] ctx_order,
    input  logic       [MAX_LAYERS-1:0]                 ctx_zd,
    input  logic       [MAX_LAYERS-1:0][    ROOT_W-1:0] ctx_rdiag,
    // Minimum-residual order and its R and W
    input  order_t                                      mr_best_order,
    input  order_t                                      mr_order,
    input  logic       [MAX_LAYERS-1:0]                 mr_zdiag,
    input  r_mat_t                                      mr_r,
    input  w_mat_t                                      mr_w
);

  // SIZES
  localparam int unsigned SQ_W = 2 * IN_W;  // raw Gram product
  localparam int unsigned GRAM_MULTS = 32;
  localparam int unsigned GAP_W = $clog2(QR_SPACING);
  localparam logic [GAP_W-1:0] GAP_LAST = GAP_W'(QR_SPACING - 1);
  localparam int unsigned DUE_W = 8;  // output times, counted in advancing cycles
  localparam int unsigned OUT_GAP = 2;  // the output register is free again two cycles after a load

  // SCHEDULE
  localparam int unsigned STEP_OUT = row_base(MAX_LAYERS) + 1;  // natural and sorted order
  localparam int unsigned STEP_PILOT = 4;  // pilot products in steps 4 and 5
  localparam int unsigned STEP_PAIRS = 5;  // Gram pairs scaled by the exponent
  localparam int unsigned STEP_LA_GRP = STEP_PAIRS + 1;  // first step with all of G in flops
  localparam int unsigned STEP_SEL_1 = row_base(1) + row_lead(1) + 1;
  localparam int unsigned STEP_SEL_2 = row_base(2) + row_lead(2) + 1;

  function automatic logic [QR_CTX_W-1:0] next_slot(logic [QR_CTX_W-1:0] slot);
    return (slot == QR_CTX_W'(QR_CTX - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [IN_W-1:0] magnitude(in_part_t value);
    return value[IN_W-1] ? $unsigned(-value) : $unsigned(value);
  endfunction

  // FLOW CONTROL
  // Every register of a step is written by one group at a time and read
  // within 16 steps, so the fixed spacing keeps groups apart. Groups leave
  // in order: one due before an earlier group's output waits for it, two
  // cycles behind, so that a sink that is always ready never stalls QR.
  logic [GAP_W-1:0] gap_q;
  logic run_q;
  logic rstore_pend_q;
  logic rotate_pend_q;
  logic stall_q;  // registered, because it holds every register of QR
  logic stall_next;
  logic accept;
  logic out_load;
  logic out_due_q;
  logic [DUE_W-1:0] time_q;
  logic [DUE_W-1:0] tail_q;  // advancing cycles until the last scheduled output
  logic [DUE_W-1:0] own_delay;
  logic [DUE_W-1:0] delay;
  logic [QR_CTX_W:0] flight_q;  // groups accepted and not yet sent
  logic [QR_CTX_W:0] flight_next;

  logic la_need;
  logic la_wait;
  logic [LA_REC_W-1:0] la_rec_q;  // record of the next take

  // A soft group of two or more layers needs a look-ahead record, and waits
  // for one at the input while the pipeline runs on.
  assign la_need = ingest_qr_group.soft_en && ingest_qr_group.layers >= 3'd2;
  assign la_wait = ingest_qr_valid && la_need && !la_qr_free;

  assign adv = !stall_q;
  assign qr_ingest_ready = run_q && adv && (gap_q == GAP_LAST) && !la_wait;
  assign accept = ingest_qr_valid && qr_ingest_ready;
  assign out_load = adv && out_due_q;
  assign own_delay = (ingest_qr_group.order_mode == ORDER_MIN_RESIDUAL) ? DUE_W'(MR_STEP_OUT + 1)
      : DUE_W'(STEP_OUT + 1);
  assign delay = (tail_q + DUE_W'(OUT_GAP) > own_delay) ? tail_q + DUE_W'(OUT_GAP) : own_delay;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q    <= 1'b0;
      step_q   <= '0;
      gap_q    <= '1;
      time_q   <= '0;
      tail_q   <= '0;
      flight_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (adv) begin
        step_q <= {step_q[QR_STEPS-2:0], accept};
        time_q <= time_q + 1'b1;
        if (accept) begin
          tail_q <= delay - 1'b1;
        end else if (tail_q != '0) begin
          tail_q <= tail_q - 1'b1;
        end
      end
      if (accept) begin
        gap_q <= '0;
      end else if (adv && gap_q != GAP_LAST) begin
        gap_q <= gap_q + 1'b1;
      end
      flight_q <= flight_next;
    end
  end

  // INPUT
  ant_vec_t in_pilot_q;
  logic in_la_q;  // the group holds a look-ahead record
  logic [LA_REC_W-1:0] in_rec_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      in_la_q     <= la_need;
      in_rec_q    <= la_rec_q;
      in_layers_q <= ingest_qr_group.layers;
      in_mode_q   <= ingest_qr_group.order_mode;
      in_pilot_q  <= ingest_qr_group.pilot;
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        if (l < ingest_qr_group.layers) begin
          in_h_q[l] <= ingest_qr_group.h[l];
        end else begin
          in_h_q[l] <= '0;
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
        mag_or |= magnitude(in_h_q[l][a].re) | magnitude(in_h_q[l][a].im);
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

  // GRAM AND PILOT PRODUCTS
  // One bank of multipliers takes the diagonal in step 0, two off-diagonal
  // pairs in each of steps 1 to 3 and two layers' pilot products in each of
  // steps 4 and 5.
  in_part_t gram_x[GRAM_MULTS];
  in_part_t gram_y[GRAM_MULTS];
  logic signed [SQ_W-1:0] gram_prod_q[GRAM_MULTS];
  logic [1:0] gram_pair_group;
  logic pilot_half;

  always_comb begin
    gram_pair_group = step_q[1] ? 2'd0 : step_q[2] ? 2'd1 : 2'd2;
    pilot_half = step_q[STEP_PILOT+1];
    for (int unsigned m = 0; m < GRAM_MULTS; m++) begin
      gram_x[m] = '0;
      gram_y[m] = '0;
    end
    if (step_q[0]) begin
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          gram_x[(l*NUM_ANT+a)*2]   = in_h_q[l][a].re;
          gram_y[(l*NUM_ANT+a)*2]   = in_h_q[l][a].re;
          gram_x[(l*NUM_ANT+a)*2+1] = in_h_q[l][a].im;
          gram_y[(l*NUM_ANT+a)*2+1] = in_h_q[l][a].im;
        end
      end
    end else if (step_q[STEP_PILOT] || step_q[STEP_PILOT+1]) begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          gram_x[(slot*NUM_ANT+a)*4]   = in_h_q[2*pilot_half+slot][a].re;
          gram_y[(slot*NUM_ANT+a)*4]   = in_pilot_q[a].re;
          gram_x[(slot*NUM_ANT+a)*4+1] = in_h_q[2*pilot_half+slot][a].im;
          gram_y[(slot*NUM_ANT+a)*4+1] = in_pilot_q[a].im;
          gram_x[(slot*NUM_ANT+a)*4+2] = in_h_q[2*pilot_half+slot][a].re;
          gram_y[(slot*NUM_ANT+a)*4+2] = in_pilot_q[a].im;
          gram_x[(slot*NUM_ANT+a)*4+3] = in_h_q[2*pilot_half+slot][a].im;
          gram_y[(slot*NUM_ANT+a)*4+3] = in_pilot_q[a].re;
        end
      end
    end else begin
      for (int unsigned slot = 0; slot < 2; slot++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          gram_x[(slot*NUM_ANT+a)*4]   = in_h_q[pair_row(2*gram_pair_group+slot)][a].re;
          gram_y[(slot*NUM_ANT+a)*4]   = in_h_q[pair_col(2*gram_pair_group+slot)][a].re;
          gram_x[(slot*NUM_ANT+a)*4+1] = in_h_q[pair_row(2*gram_pair_group+slot)][a].im;
          gram_y[(slot*NUM_ANT+a)*4+1] = in_h_q[pair_col(2*gram_pair_group+slot)][a].im;
          gram_x[(slot*NUM_ANT+a)*4+2] = in_h_q[pair_row(2*gram_pair_group+slot)][a].re;
          gram_y[(slot*NUM_ANT+a)*4+2] = in_h_q[pair_col(2*gram_pair_group+slot)][a].im;
          gram_x[(slot*NUM_ANT+a)*4+3] = in_h_q[pair_row(2*gram_pair_group+slot)][a].im;
          gram_y[(slot*NUM_ANT+a)*4+3] = in_h_q[pair_col(2*gram_pair_group+slot)][a].re;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv && (|step_q[STEP_PILOT+1:0])) begin
      for (int unsigned m = 0; m < GRAM_MULTS; m++) begin
        gram_prod_q[m] <= gram_x[m] * gram_y[m];
      end
    end
  end

  // GRAM AND PILOT SUMS
  // The pair sums take the exponent a step later, because the first row
  // reads them no earlier than its scaling step.
  zsum_cplx_t [PAIRS-1:0] pair_raw_q;  // pair sums before the exponent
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
          gram_v_re_q[l][a] <= (ACC_W'(in_h_q[l][a].re) <<< sh_q) <<< W_FRAC;
          gram_v_im_q[l][a] <= -((ACC_W'(in_h_q[l][a].im) <<< sh_q) <<< W_FRAC);
        end
      end
    end
    if (adv && (|step_q[4:2])) begin
      for (int unsigned id = 0; id < PAIRS; id++) begin
        if (2'(id / 2) == sum_pair_group) begin
          pair_raw_q[id].re <= ZSUM_W'(pair_re[id%2]);
          pair_raw_q[id].im <= ZSUM_W'(pair_im[id%2]);
        end
      end
    end
    if (adv && step_q[STEP_PAIRS]) begin
      for (int unsigned id = 0; id < PAIRS; id++) begin
        gram_a_re_q[id] <= ACC_W'(pair_raw_q[id].re) <<< (2 * sh_q);
        gram_a_im_q[id] <= ACC_W'(pair_raw_q[id].im) <<< (2 * sh_q);
      end
    end
    for (int unsigned half = 0; half < 2; half++) begin
      if (adv && step_q[STEP_PILOT+1+half]) begin
        for (int unsigned slot = 0; slot < 2; slot++) begin
          pilot_z_q[2*half+slot].re <= ZSUM_W'(pair_re[slot]);
          pilot_z_q[2*half+slot].im <= ZSUM_W'(pair_im[slot]);
        end
      end
    end
  end

  // GROUP CONTEXT
  // The slot of the group at each step follows the step chain.
  logic [QR_CTX_W-1:0] meta_slot_q;
  logic [QR_CTX_W-1:0] out_slot_next;
  logic out_due_next;
  logic [QR_CTX-1:0][GRP_W-1:0] meta_grp_q;
  logic [QR_CTX-1:0][DUE_W-1:0] meta_due_q;
  logic [QR_CTX-1:0][LA_REC_W-1:0] meta_rec_q;
  logic [QR_CTX-1:0] meta_la_sorted_q;
  logic [QR_CTX-1:0] meta_la_mr_q;

  always_ff @(posedge clk) begin
    if (accept) begin
      meta_grp_q[meta_slot_q]       <= ingest_qr_group.grp;
      meta_layers_q[meta_slot_q]    <= ingest_qr_group.layers;
      meta_qm_q[meta_slot_q]        <= ingest_qr_group.qm;
      meta_mr_q[meta_slot_q]        <= ingest_qr_group.order_mode == ORDER_MIN_RESIDUAL;
      meta_due_q[meta_slot_q]       <= time_q + delay;
      meta_rec_q[meta_slot_q]       <= la_rec_q;
      meta_la_sorted_q[meta_slot_q] <= la_need && ingest_qr_group.order_mode == ORDER_SORTED;
      meta_la_mr_q[meta_slot_q]     <= la_need && ingest_qr_group.order_mode == ORDER_MIN_RESIDUAL;
    end
    if (adv && step_q[0]) begin
      meta_sh_q[step_slot_q[0]] <= sh;
    end
    if (adv) begin
      step_slot_q <= {step_slot_q[QR_STEPS-2:0], meta_slot_q};
    end
  end

  // SLOT RECORDS
  // The records are padded to every slot number with zeros, so that a slot
  // counter past the last context reads zeros rather than x. The counters
  // stay below QR_CTX from reset, but an equivalence proof starts from any state.
  localparam int unsigned SLOT_N = 2 ** QR_CTX_W;

  logic [SLOT_N-1:0][GRP_W-1:0] slot_grp;
  logic [SLOT_N-1:0][2:0] slot_layers;
  logic [SLOT_N-1:0][3:0] slot_sh;
  logic [SLOT_N-1:0] slot_mr;
  logic [SLOT_N-1:0][DUE_W-1:0] slot_due;
  logic [SLOT_N-1:0][LA_REC_W-1:0] slot_rec;
  logic [SLOT_N-1:0] slot_la_sorted;
  logic [SLOT_N-1:0] slot_la_mr;

  assign slot_grp = (SLOT_N * GRP_W)'(meta_grp_q);
  assign slot_layers = (SLOT_N * 3)'(meta_layers_q);
  assign slot_sh = (SLOT_N * 4)'(meta_sh_q);
  assign slot_mr = SLOT_N'(meta_mr_q);
  assign slot_due = (SLOT_N * DUE_W)'(meta_due_q);
  assign slot_rec = (SLOT_N * LA_REC_W)'(meta_rec_q);
  assign slot_la_sorted = SLOT_N'(meta_la_sorted_q);
  assign slot_la_mr = SLOT_N'(meta_la_mr_q);

  // A group accepted into the next output slot is due far later than the
  // next cycle, so its own write is not looked through.
  assign out_slot_next = out_load ? next_slot(out_slot_q) : out_slot_q;
  assign flight_next = flight_q + (QR_CTX_W + 1)'(accept) - (QR_CTX_W + 1)'(out_load);
  assign out_due_next = flight_next != '0 && !(accept && meta_slot_q == out_slot_next)
      && slot_due[out_slot_next] == time_q + DUE_W'(adv);
  assign stall_next = out_due_next && (out_load || (rstore_pend_q && !rstore_qr_ready)
      || (rotate_pend_q && !rotate_qr_ready));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_slot_q <= '0;
      out_slot_q  <= '0;
      out_due_q   <= 1'b0;
      stall_q     <= 1'b0;
    end else begin
      if (accept) begin
        meta_slot_q <= next_slot(meta_slot_q);
      end
      if (out_load) begin
        out_slot_q <= next_slot(out_slot_q);
      end
      out_due_q <= out_due_next;
      stall_q   <= stall_next;
    end
  end

  // OUTPUT
  qr_out_t out_next;
  qr_out_t out_q;

  always_comb begin
    out_next = '0;
    out_next.rent.grp = slot_grp[out_slot_q];
    out_next.rent.layers = slot_layers[out_slot_q];
    out_next.rent.sh = slot_sh[out_slot_q];
    if (slot_mr[out_slot_q]) begin
      out_next.rent.order = mr_order;
      out_next.rent.zdiag = mr_zdiag;
      out_next.rent.r = mr_r;
      out_next.w = mr_w;
    end else begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        out_next.rent.order[k]   = ctx_order[k];
        out_next.rent.zdiag[k]   = ctx_zd[k];
        out_next.rent.r[k][k].re = r_part_t'(ctx_rdiag[k]);
        for (int unsigned j = k + 1; j < MAX_LAYERS; j++) begin
          if (3'(j) < slot_layers[out_slot_q]) begin
            out_next.rent.r[k][j] = ctx_row[k][ctx_order[j]];
          end
        end
        out_next.w[k] = ctx_w[k];
      end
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

  // LOOK-AHEAD RECORDS
  assign qr_la_take = accept && la_need;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_rec_q <= '0;
    end else if (qr_la_take) begin
      la_rec_q <= (la_rec_q == LA_REC_W'(LA_RECORDS - 1)) ? '0 : la_rec_q + 1'b1;
    end
  end

  // Channel part
  // Every operand holds the group's value from STEP_LA_GRP until at least
  // step 15, because the next group is accepted 16 steps on.
  assign qr_la_grp_valid = adv && step_q[STEP_LA_GRP] && in_la_q;

  always_comb begin
    qr_la_grp = '0;
    qr_la_grp.rec = in_rec_q;
    qr_la_grp.sh = sh_q;
    qr_la_grp.h = in_h_q;
    for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
      qr_la_grp.g[l][l].re = g_part_t'(gram_s_q[l]);
    end
    for (int unsigned id = 0; id < PAIRS; id++) begin
      qr_la_grp.g[pair_row(id)][pair_col(id)].re = g_part_t'(gram_a_re_q[id]);
      qr_la_grp.g[pair_row(id)][pair_col(id)].im = g_part_t'(gram_a_im_q[id]);
    end
  end

  // Sorted order
  // A row's pick holds for 16 steps after its selection and the next row
  // selects 15 steps later, so the picks are gathered on the way. The last
  // level's pick is the one layer left, so the order is final once row 2
  // has selected.
  logic [1:0][1:0] la_pick_q;  // rows 0 and 1
  order_t la_sorted_order;
  logic [2:0] la_sorted_layers;

  always_ff @(posedge clk) begin
    if (adv && step_q[STEP_SEL_1]) begin
      la_pick_q <= {sel_pick[1], sel_pick[0]};
    end
  end

  always_comb begin
    la_sorted_layers = slot_layers[step_slot_q[STEP_SEL_2]];
    la_sorted_order[0] = la_pick_q[0];
    la_sorted_order[1] = la_pick_q[1];
    la_sorted_order[2] = sel_pick[2];
    la_sorted_order[3] = (la_sorted_layers == 3'(MAX_LAYERS)) ? la_pick_q[0] ^ la_pick_q[1]
        ^ sel_pick[2] : '0;
  end

  // Order writes
  // Each source writes at most once per 16 steps, and at most three meet
  // in one cycle. The minimum-residual write goes at once, and the others
  // wait in their own register for at most two cycles.
  logic la_mr_now;
  logic la_sorted_now;
  logic la_natural_now;
  logic la_sorted_pend_q;
  logic la_natural_pend_q;
  la_ord_t la_mr_ord;
  la_ord_t la_sorted_ord_q;
  la_ord_t la_natural_ord_q;

  assign la_mr_now = adv && step_q[MR_CHAIN_STEP] && slot_la_mr[step_slot_q[MR_CHAIN_STEP]];
  assign la_sorted_now = adv && step_q[STEP_SEL_2] && slot_la_sorted[step_slot_q[STEP_SEL_2]];
  assign la_natural_now = qr_la_take && ingest_qr_group.order_mode != ORDER_SORTED
      && ingest_qr_group.order_mode != ORDER_MIN_RESIDUAL;
  assign la_mr_ord.rec = slot_rec[step_slot_q[MR_CHAIN_STEP]];
  assign la_mr_ord.order = mr_best_order;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_sorted_pend_q  <= 1'b0;
      la_natural_pend_q <= 1'b0;
    end else begin
      if (la_sorted_now) begin
        la_sorted_pend_q <= 1'b1;
      end else if (!la_mr_now) begin
        la_sorted_pend_q <= 1'b0;
      end
      if (la_natural_now) begin
        la_natural_pend_q <= 1'b1;
      end else if (!la_mr_now && !la_sorted_pend_q) begin
        la_natural_pend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (la_sorted_now) begin
      la_sorted_ord_q.rec   <= slot_rec[step_slot_q[STEP_SEL_2]];
      la_sorted_ord_q.order <= la_sorted_order;
    end
    if (la_natural_now) begin
      la_natural_ord_q.rec <= la_rec_q;
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        la_natural_ord_q.order[k] <= (3'(k) < ingest_qr_group.layers) ? 2'(k) : '0;
      end
    end
  end

  assign qr_la_ord_valid = la_mr_now || la_sorted_pend_q || la_natural_pend_q;
  assign qr_la_ord = la_mr_now ? la_mr_ord : la_sorted_pend_q ? la_sorted_ord_q : la_natural_ord_q;

endmodule
