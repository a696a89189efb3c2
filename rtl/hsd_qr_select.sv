// Pilot residuals of every order, the best order, and its R and W.
module hsd_qr_select
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
#(
    parameter  int unsigned STEPS = 96,
    parameter  int unsigned CTX   = 8,
    localparam int unsigned CTX_W = $clog2(CTX)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 adv,
    input  logic     [     STEPS-1:0]            step_q,
    input  logic     [     STEPS-1:0][CTX_W-1:0] step_slot_q,    // slot of the group at each step
    input  logic     [       CTX-1:0][      2:0] meta_layers,
    input  logic     [       CTX-1:0][      3:0] meta_qm,
    input  logic     [       CTX-1:0][      3:0] meta_sh,
    input  logic     [       CTX-1:0]            meta_mr,
    input  ant_vec_t [MAX_LAYERS-1:0]            in_h,           // until step 15
    // Rows as the tree's nodes finish them
    input  mr_row_t                              root_row,
    input  r_cplx_t  [           2:0]            root_row_r,
    input  mr_row_t                              l1_row,
    input  r_cplx_t  [           1:0]            l1_row_r,
    input  mr_row_t  [           1:0]            l2_row,
    input  r_cplx_t  [           1:0]            l2_row_r,
    input  mr_row_t  [           1:0]            l3_row,
    input  thr_t     [           1:0]            l3_thr,
    output order_t                               mr_best_order,  // final from MR_CHAIN_STEP
    output order_t                               mr_order,
    output logic     [MAX_LAYERS-1:0]            mr_zdiag,
    output r_mat_t                               mr_r,
    output w_mat_t                               mr_w
);

  localparam int unsigned SIBS = 2;
  localparam int unsigned IDX_W = MR_IDX_W;
  localparam int unsigned ROOT_DELAY = MR_BABAI_STEP - (MR_START + MR_ROW_STEP);
  localparam int unsigned L1_DELAY = MR_BABAI_STEP - (MR_START + MR_LEVEL_STEPS + MR_ROW_STEP);
  localparam int unsigned L2_DELAY = MR_BABAI_STEP - (MR_START + 2 * MR_LEVEL_STEPS + MR_ROW_STEP);
  localparam int unsigned COMPARE_STEP = MR_BABAI_STEP + MR_BABAI_STAGES - 1;

  // SLOT RECORDS
  // Slot numbers arrive at the ports, so the records are padded to every
  // slot number with zeros, and a slot past the last context reads the Hn
  // of slot 0 rather than x. QR never sends such a slot.
  localparam int unsigned SLOT_N = 2 ** CTX_W;

  logic [SLOT_N-1:0][2:0] slot_layers;
  logic [SLOT_N-1:0][3:0] slot_qm;
  logic [SLOT_N-1:0][3:0] slot_sh;
  logic [SLOT_N-1:0] slot_mr;
  logic [CTX_W-1:0] hn_slot;

  assign slot_layers = (SLOT_N * 3)'(meta_layers);
  assign slot_qm = (SLOT_N * 4)'(meta_qm);
  assign slot_sh = (SLOT_N * 4)'(meta_sh);
  assign slot_mr = SLOT_N'(meta_mr);
  assign hn_slot = (32'(step_slot_q[MR_CHAIN_STEP-1]) < CTX) ? step_slot_q[MR_CHAIN_STEP-1] : '0;

  // GROUP COLUMNS
  // Hn waits by slot for the W rows of the best order.
  hn_part_t [MAX_LAYERS-1:0][NUM_ANT-1:0] hn_re_q[CTX];
  hn_part_t [MAX_LAYERS-1:0][NUM_ANT-1:0] hn_im_q[CTX];
  hn_cplx_t [MAX_LAYERS-1:0][NUM_ANT-1:0] chain_hn_q;  // the group's Hn by level, a step ahead

  always_ff @(posedge clk) begin
    if (adv && step_q[1]) begin
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          hn_re_q[step_slot_q[1]][l][a] <= HN_W'(in_h[l][a].re) <<< slot_sh[step_slot_q[1]];
          hn_im_q[step_slot_q[1]][l][a] <= HN_W'(in_h[l][a].im) <<< slot_sh[step_slot_q[1]];
        end
      end
    end
  end

  // ROWS FOR THE RESIDUALS
  // Every level's rows wait in a delay line until the orders below them
  // reach the residuals. A root's row comes out of its line for the first
  // of its three children and is held for the other two.
  typedef struct packed {
    mr_row_t row;
    r_cplx_t [2:0] r;
  } root_entry_t;

  typedef struct packed {
    mr_row_t row;
    r_cplx_t [1:0] r;
  } l1_entry_t;

  typedef struct packed {
    mr_row_t row;
    r_cplx_t r;
  } l2_entry_t;

  root_entry_t root_line;
  root_entry_t root_hold_q;
  l1_entry_t l1_line;
  l2_entry_t [SIBS-1:0] l2_in;
  l2_entry_t [SIBS-1:0] l2_line;

  hsd_qr_delay #(
      .WIDTH($bits(root_entry_t)),
      .DELAY(ROOT_DELAY)
  ) u_root_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .adv     (adv),
      .in_data ({root_row, root_row_r}),
      .out_data(root_line)
  );

  hsd_qr_delay #(
      .WIDTH($bits(l1_entry_t)),
      .DELAY(L1_DELAY)
  ) u_l1_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .adv     (adv),
      .in_data ({l1_row, l1_row_r}),
      .out_data(l1_line)
  );

  always_comb begin
    for (int unsigned j = 0; j < SIBS; j++) begin
      l2_in[j].row = l2_row[j];
      l2_in[j].r   = l2_row_r[j];
    end
  end

  hsd_qr_delay #(
      .WIDTH($bits(l2_in)),
      .DELAY(L2_DELAY)
  ) u_l2_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .adv     (adv),
      .in_data (l2_in),
      .out_data(l2_line)
  );

  // RESIDUALS OF EACH ORDER
  logic feed_on;
  logic [IDX_W-1:0] feed_n;
  logic [1:0] feed_p0;
  logic [1:0] feed_r1;
  logic [CTX_W-1:0] feed_slot;
  logic [2:0] feed_layers;
  logic [MAX_LAYERS-1:0] feed_levels;
  logic [3:0][1:0] feed_cols;
  logic [1:0][1:0] feed_rest;
  root_entry_t feed_root_entry;
  mr_row_t feed_root;
  r_cplx_t [3:0] feed_root_r;  // a fourth entry, always zero, for every slot number
  mr_row_t feed_l1;
  r_cplx_t [1:0] feed_l1_r;
  amp_t feed_amp_max;
  logic [SIBS-1:0] cand_valid;
  logic [SCORE_W-1:0] cand_score[SIBS];
  mr_rec_t [SIBS-1:0] feed_rec;
  mr_rec_t [SIBS-1:0] cand_rec;

  assign feed_on = |step_q[MR_BABAI_STEP+:MR_NODES];
  assign feed_n = node_at(step_q[MR_BABAI_STEP+:MR_NODES]);
  assign feed_p0 = 2'(feed_n / 3);
  assign feed_r1 = 2'(feed_n % 3);
  assign feed_slot = step_slot_q[MR_BABAI_STEP+32'(feed_n)];
  assign feed_layers = slot_layers[feed_slot];
  assign feed_cols = others(feed_p0);
  assign feed_rest = rest(feed_r1);
  assign feed_root_entry = (feed_r1 == 2'd0) ? root_line : root_hold_q;
  assign feed_root = feed_root_entry.row;
  assign feed_root_r = {r_cplx_t'(0), feed_root_entry.r};
  assign feed_l1 = l1_line.row;
  assign feed_l1_r = l1_line.r;

  always_ff @(posedge clk) begin
    if (adv && feed_on && feed_r1 == 2'd0) begin
      root_hold_q <= root_line;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      feed_levels[k] = 3'(k) < feed_layers;
    end
    case (slot_qm[feed_slot])
      4'd2: feed_amp_max = amp_t'(1);
      4'd4: feed_amp_max = amp_t'(3);
      4'd6: feed_amp_max = amp_t'(7);
      default: feed_amp_max = amp_t'(15);
    endcase
  end

  for (genvar j = 0; j < SIBS; j++) begin : g_babai
    mr_row_t level[MAX_LAYERS];
    logic order_valid;
    mr_rec_t rec;
    u_cplx_t [MAX_LAYERS-1:0] u;

    assign level[0] = feed_root;
    assign level[1] = feed_l1;
    assign level[2] = l2_line[j].row;
    assign level[3] = l3_row[j];
    assign order_valid = feed_on && slot_mr[feed_slot] && order_ok(
        feed_layers, feed_p0, feed_r1, 1'(j)
    );

    always_comb begin
      rec = '0;
      rec.order[0] = feed_p0;
      rec.order[1] = feed_levels[1] ? feed_cols[feed_r1] : '0;
      rec.order[2] = feed_levels[2] ? feed_cols[feed_rest[j]] : '0;
      rec.order[3] = feed_levels[3] ? feed_cols[feed_rest[1-j]] : '0;
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        u[k] = level[k].u;
        if (feed_levels[k]) begin
          rec.zd[k]    = level[k].zd;
          rec.rdiag[k] = level[k].rdiag;
          rec.recip[k] = level[k].recip;
          rec.shift[k] = level[k].shift;
        end
      end
      rec.r[upper_id(0, 1)] = feed_levels[1] ? feed_root_r[feed_r1] : '0;
      rec.r[upper_id(0, 2)] = feed_levels[2] ? feed_root_r[feed_rest[j]] : '0;
      rec.r[upper_id(0, 3)] = feed_levels[3] ? feed_root_r[feed_rest[1-j]] : '0;
      rec.r[upper_id(1, 2)] = feed_levels[2] ? feed_l1_r[j] : '0;
      rec.r[upper_id(1, 3)] = feed_levels[3] ? feed_l1_r[1-j] : '0;
      rec.r[upper_id(2, 3)] = feed_levels[3] ? l2_line[j].r : '0;
    end

    assign feed_rec[j] = rec;

    hsd_qr_babai u_babai (
        .clk       (clk),
        .rst_n     (rst_n),
        .adv       (adv),
        .in_valid  (order_valid),
        .in_levels (feed_levels),
        .in_amp_max(feed_amp_max),
        .in_u      (u),
        .in_thr_top(l3_thr[j]),
        .in_r      (rec.r),
        .in_rdiag  (rec.rdiag),
        .out_valid (cand_valid[j]),
        .out_score (cand_score[j])
    );
  end

  // The records of both orders wait for their scores in a delay line.
  hsd_qr_delay #(
      .WIDTH($bits(feed_rec)),
      .DELAY(MR_BABAI_STAGES - 1)
  ) u_rec_line (
      .clk     (clk),
      .rst_n   (rst_n),
      .adv     (adv),
      .in_data (feed_rec),
      .out_data(cand_rec)
  );

  // BEST ORDER
  // Orders arrive in index order, two a step, so ties go to the earlier.
  logic first_pair;
  logic pick_sib;
  logic best_valid_q;
  logic [SCORE_W-1:0] best_score_q;
  mr_rec_t best_rec_q;
  logic take;

  assign first_pair = step_q[COMPARE_STEP];
  assign pick_sib = !cand_valid[0] || (cand_valid[1] && cand_score[1] < cand_score[0]);
  assign take = (|cand_valid) && (first_pair || !best_valid_q
      || cand_score[pick_sib] < best_score_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid_q <= 1'b0;
    end else if (adv && (|step_q[COMPARE_STEP+:MR_NODES])) begin
      best_valid_q <= take || (!first_pair && best_valid_q);
    end
  end

  always_ff @(posedge clk) begin
    if (adv && take) begin
      best_score_q <= cand_score[pick_sib];
      best_rec_q   <= cand_rec[pick_sib];
    end
  end

  assign mr_best_order = best_rec_q.order;

  // W ROWS OF THE BEST ORDER
  logic [CTX_W-1:0] chain_slot;
  logic [MAX_LAYERS-1:0] chain_levels;
  logic [MAX_LAYERS-1:0][ROOT_W-1:0] out_rdiag;
  r_cplx_t [PAIRS-1:0] out_r;

  assign chain_slot = step_slot_q[MR_CHAIN_STEP];

  always_comb begin
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      chain_levels[k] = 3'(k) < slot_layers[chain_slot];
    end
  end

  // The columns are put in level order in the step of the last compare,
  // by the order that it leaves as the best, so that no order select
  // sits in front of the chain's first products.
  order_t chain_order;

  assign chain_order = take ? cand_rec[pick_sib].order : best_rec_q.order;

  always_ff @(posedge clk) begin
    if (adv && step_q[MR_CHAIN_STEP-1]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          chain_hn_q[k][a].re <= hn_re_q[hn_slot][chain_order[k]][a];
          chain_hn_q[k][a].im <= hn_im_q[hn_slot][chain_order[k]][a];
        end
      end
    end
  end

  hsd_qr_wchain u_wchain (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .start    (step_q[MR_CHAIN_STEP] && slot_mr[chain_slot]),
      .in_rec   (best_rec_q),
      .in_levels(chain_levels),
      .in_hn    (chain_hn_q),
      .out_order(mr_order),
      .out_zd   (mr_zdiag),
      .out_rdiag(out_rdiag),
      .out_r    (out_r),
      .out_w    (mr_w)
  );

  // RESULT
  always_comb begin
    mr_r = '0;
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      mr_r[k][k].re = r_part_t'(out_rdiag[k]);
      for (int unsigned j = k + 1; j < MAX_LAYERS; j++) begin
        mr_r[k][j] = out_r[upper_id(k, j)];
      end
    end
  end

endmodule
