// Fixed-point QR of one channel group with layer ordering.
module hsd_qr
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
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
    output qr_out_t qr_rotate_group,
    input  logic    la_qr_free,
    output logic    qr_la_take,
    output logic    qr_la_grp_valid,
    output la_grp_t qr_la_grp,
    output logic    qr_la_ord_valid,
    output la_ord_t qr_la_ord
);

  // SCHEDULE AND GROUP CONTEXT
  logic adv;
  logic [QR_STEPS-1:0] step_q;
  logic [QR_STEPS-1:0][QR_CTX_W-1:0] step_slot_q;
  logic [QR_CTX_W-1:0] out_slot_q;
  logic [QR_CTX-1:0][2:0] meta_layers_q;
  logic [QR_CTX-1:0][3:0] meta_qm_q;
  logic [QR_CTX-1:0][3:0] meta_sh_q;
  logic [QR_CTX-1:0] meta_mr_q;
  ant_vec_t [MAX_LAYERS-1:0] in_h_q;
  zsum_cplx_t [MAX_LAYERS-1:0] pilot_z_q;  // conj(H) yp

  // ROW INPUTS
  // Row k reads the Schur complement left by row k-1 (or the Gram matrix)
  // and that row's R and W rows, not yet subtracted. The last row's hand-off
  // goes to an entry that nothing reads.
  /* verilator lint_off UNUSEDSIGNAL */
  acc_t [MAX_LAYERS:0][MAX_LAYERS-1:0] bank_s;
  acc_t [MAX_LAYERS:0][PAIRS-1:0] bank_a_re;
  acc_t [MAX_LAYERS:0][PAIRS-1:0] bank_a_im;
  acc_t [MAX_LAYERS:0][MAX_LAYERS-1:0][NUM_ANT-1:0] bank_v_re;
  acc_t [MAX_LAYERS:0][MAX_LAYERS-1:0][NUM_ANT-1:0] bank_v_im;
  r_cplx_t [MAX_LAYERS:0][MAX_LAYERS-1:0] bank_rprev;
  w_cplx_t [MAX_LAYERS:0][NUM_ANT-1:0] bank_wprev;
  logic [MAX_LAYERS:0][MAX_LAYERS-1:0] bank_chosen;
  logic [MAX_LAYERS:0][2:0] bank_layers;
  logic [MAX_LAYERS:0][1:0] bank_mode;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bank_rprev[0]  = '0;
  assign bank_wprev[0]  = '0;
  assign bank_chosen[0] = '0;

  // ROW RESULTS AT THE OUTPUT SLOT
  r_cplx_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] ctx_row;
  w_cplx_t [MAX_LAYERS-1:0][NUM_ANT-1:0] ctx_w;
  logic [MAX_LAYERS-1:0][1:0] ctx_order;
  logic [MAX_LAYERS-1:0] ctx_zd;
  logic [MAX_LAYERS-1:0][ROOT_W-1:0] ctx_rdiag;

  // Row 3's pick is not read, because the sorted order takes the layer left.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MAX_LAYERS-1:0][1:0] sel_pick;
  /* verilator lint_on UNUSEDSIGNAL */

  // MINIMUM-RESIDUAL ORDER
  order_t mr_best_order;
  order_t mr_order;
  logic [MAX_LAYERS-1:0] mr_zdiag;
  r_mat_t mr_r;
  w_mat_t mr_w;

  mr_row_t root_row;
  r_cplx_t [2:0] root_row_r;
  mr_row_t l1_row;
  r_cplx_t [1:0] l1_row_r;
  mr_row_t [1:0] l2_row;
  r_cplx_t [1:0] l2_row_r;
  mr_row_t [1:0] l3_row;
  thr_t [1:0] l3_thr;

  // CONTROL
  hsd_qr_ctrl u_ctrl (
      .clk            (clk),
      .rst_n          (rst_n),
      .ingest_qr_valid(ingest_qr_valid),
      .qr_ingest_ready(qr_ingest_ready),
      .ingest_qr_group(ingest_qr_group),
      .qr_rstore_valid(qr_rstore_valid),
      .rstore_qr_ready(rstore_qr_ready),
      .qr_rstore_entry(qr_rstore_entry),
      .qr_rotate_valid(qr_rotate_valid),
      .rotate_qr_ready(rotate_qr_ready),
      .qr_rotate_group(qr_rotate_group),
      .la_qr_free     (la_qr_free),
      .qr_la_take     (qr_la_take),
      .qr_la_grp_valid(qr_la_grp_valid),
      .qr_la_grp      (qr_la_grp),
      .qr_la_ord_valid(qr_la_ord_valid),
      .qr_la_ord      (qr_la_ord),
      .adv            (adv),
      .step_q         (step_q),
      .step_slot_q    (step_slot_q),
      .out_slot_q     (out_slot_q),
      .meta_layers_q  (meta_layers_q),
      .meta_qm_q      (meta_qm_q),
      .meta_sh_q      (meta_sh_q),
      .meta_mr_q      (meta_mr_q),
      .in_h_q         (in_h_q),
      .in_layers_q    (bank_layers[0]),
      .in_mode_q      (bank_mode[0]),
      .gram_s_q       (bank_s[0]),
      .gram_a_re_q    (bank_a_re[0]),
      .gram_a_im_q    (bank_a_im[0]),
      .gram_v_re_q    (bank_v_re[0]),
      .gram_v_im_q    (bank_v_im[0]),
      .pilot_z_q      (pilot_z_q),
      .sel_pick       (sel_pick[2:0]),
      .ctx_row        (ctx_row),
      .ctx_w          (ctx_w),
      .ctx_order      (ctx_order),
      .ctx_zd         (ctx_zd),
      .ctx_rdiag      (ctx_rdiag),
      .mr_best_order  (mr_best_order),
      .mr_order       (mr_order),
      .mr_zdiag       (mr_zdiag),
      .mr_r           (mr_r),
      .mr_w           (mr_w)
  );

  // CHOLESKY ROWS
  for (genvar k = 0; k < MAX_LAYERS; k++) begin : g_row
    hsd_qr_row #(
        .ROW  (k),
        .BASE (row_base(k)),
        .LEAD (row_lead(k)),
        .STEPS(QR_STEPS),
        .CTX  (QR_CTX)
    ) u_row (
        .clk        (clk),
        .rst_n      (rst_n),
        .adv        (adv),
        .step_q     (step_q),
        .bank_s     (bank_s[k]),
        .bank_a_re  (bank_a_re[k]),
        .bank_a_im  (bank_a_im[k]),
        .bank_v_re  (bank_v_re[k]),
        .bank_v_im  (bank_v_im[k]),
        .bank_rprev (bank_rprev[k]),
        .bank_wprev (bank_wprev[k]),
        .bank_chosen(bank_chosen[k]),
        .bank_layers(bank_layers[k]),
        .bank_mode  (bank_mode[k]),
        .next_s     (bank_s[k+1]),
        .next_a_re  (bank_a_re[k+1]),
        .next_a_im  (bank_a_im[k+1]),
        .next_v_re  (bank_v_re[k+1]),
        .next_v_im  (bank_v_im[k+1]),
        .next_rprev (bank_rprev[k+1]),
        .next_wprev (bank_wprev[k+1]),
        .next_chosen(bank_chosen[k+1]),
        .next_layers(bank_layers[k+1]),
        .next_mode  (bank_mode[k+1]),
        .sel_pick   (sel_pick[k]),
        .out_slot   (out_slot_q),
        .ctx_row    (ctx_row[k]),
        .ctx_w      (ctx_w[k]),
        .ctx_order  (ctx_order[k]),
        .ctx_zd     (ctx_zd[k]),
        .ctx_rdiag  (ctx_rdiag[k])
    );
  end

  // ORDER TREE AND SELECTION
  hsd_qr_tree #(
      .STEPS(QR_STEPS),
      .CTX  (QR_CTX)
  ) u_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .adv        (adv),
      .step_q     (step_q),
      .step_slot_q(step_slot_q),
      .meta_layers(meta_layers_q),
      .meta_sh    (meta_sh_q),
      .meta_mr    (meta_mr_q),
      .gram_s     (bank_s[0]),
      .gram_a_re  (bank_a_re[0]),
      .gram_a_im  (bank_a_im[0]),
      .pilot_z    (pilot_z_q),
      .root_row   (root_row),
      .root_row_r (root_row_r),
      .l1_row     (l1_row),
      .l1_row_r   (l1_row_r),
      .l2_row     (l2_row),
      .l2_row_r   (l2_row_r),
      .l3_row     (l3_row),
      .l3_thr     (l3_thr)
  );

  hsd_qr_select #(
      .STEPS(QR_STEPS),
      .CTX  (QR_CTX)
  ) u_select (
      .clk          (clk),
      .rst_n        (rst_n),
      .adv          (adv),
      .step_q       (step_q),
      .step_slot_q  (step_slot_q),
      .meta_layers  (meta_layers_q),
      .meta_qm      (meta_qm_q),
      .meta_sh      (meta_sh_q),
      .meta_mr      (meta_mr_q),
      .in_h         (in_h_q),
      .root_row     (root_row),
      .root_row_r   (root_row_r),
      .l1_row       (l1_row),
      .l1_row_r     (l1_row_r),
      .l2_row       (l2_row),
      .l2_row_r     (l2_row_r),
      .l3_row       (l3_row),
      .l3_thr       (l3_thr),
      .mr_best_order(mr_best_order),
      .mr_order     (mr_order),
      .mr_zdiag     (mr_zdiag),
      .mr_r         (mr_r),
      .mr_w         (mr_w)
  );

endmodule
