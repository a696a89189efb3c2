// Prefix tree of the layer orders, one row per node shared by every order that starts with it.
module hsd_qr_tree
  import hsd_pkg::*;
  import hsd_qr_pkg::*;
#(
    parameter  int unsigned STEPS = 96,
    parameter  int unsigned CTX   = 8,
    localparam int unsigned CTX_W = $clog2(CTX)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   adv,
    input  logic       [     STEPS-1:0]            step_q,
    input  logic       [     STEPS-1:0][CTX_W-1:0] step_slot_q,  // slot of the group at each step
    input  logic       [       CTX-1:0][      2:0] meta_layers,
    input  logic       [       CTX-1:0][      3:0] meta_sh,
    input  logic       [       CTX-1:0]            meta_mr,
    input  acc_t       [MAX_LAYERS-1:0]            gram_s,       // steps 2 to 16
    input  acc_t       [     PAIRS-1:0]            gram_a_re,    // steps 6 to 16
    input  acc_t       [     PAIRS-1:0]            gram_a_im,
    input  zsum_cplx_t [MAX_LAYERS-1:0]            pilot_z,      // conj(H) yp, steps 7 to 16
    // Rows as the nodes finish them
    output mr_row_t                                root_row,
    output r_cplx_t    [           2:0]            root_row_r,
    output mr_row_t                                l1_row,
    output r_cplx_t    [           1:0]            l1_row_r,
    output mr_row_t    [           1:0]            l2_row,
    output r_cplx_t    [           1:0]            l2_row_r,
    output mr_row_t    [           1:0]            l3_row,
    output thr_t       [           1:0]            l3_thr
);

  localparam int unsigned ROOTS = MAX_LAYERS;
  localparam int unsigned SIBS = 2;  // sibling lanes of levels 2 and 3
  localparam int unsigned IDX_W = MR_IDX_W;
  localparam int unsigned L1_START = MR_START + MR_LEVEL_STEPS;
  localparam int unsigned L2_START = L1_START + MR_LEVEL_STEPS;
  localparam int unsigned L3_START = L2_START + MR_LEVEL_STEPS;
  localparam int unsigned PAIR_STEP = MR_START + 4;  // Gram pairs ready
  localparam int unsigned PILOT_STEP = MR_START + 5;  // forward substitution numerators ready
  // Steps at which a node's Schur complement is first seen
  localparam int unsigned S_SEEN = MR_UPDATE_STEP + 1;
  localparam int unsigned A_SEEN = MR_A_STEP + 1;
  localparam int unsigned V_SEEN = MR_V_STEP + 1;
  // Taps of the level-1 and level-2 delay lines that a child reads
  localparam int unsigned A_OP_TAP = MR_LEVEL_STEPS + MR_SCALE_STEP - A_SEEN - 1;
  localparam int unsigned V_OP_TAP = MR_LEVEL_STEPS + MR_SCALE_STEP - V_SEEN - 1;
  localparam int unsigned S_IN_TAP = MR_LEVEL_STEPS + MR_UPDATE_STEP - S_SEEN - 1;
  localparam int unsigned V_IN_TAP = MR_LEVEL_STEPS + MR_A_STEP - V_SEEN - 1;

  // Slot arrays of the roots have a fourth entry, always zero, so that every
  // two-bit slot number reads a defined entry.
  typedef struct packed {
    acc_t [3:0] s;
    acc_cplx_t [3:0] a;  // slot pairs (0,1) (0,2) (1,2)
    vu_cplx_t [3:0] v;
  } root_state_t;

  // SLOT RECORDS
  // The records are padded to every slot number with zeros, so that a slot
  // past the last context reads a node that is off rather than x.
  localparam int unsigned SLOT_N = 2 ** CTX_W;

  logic [SLOT_N-1:0] slot_mr;
  logic [SLOT_N-1:0][2:0] slot_layers;
  logic [SLOT_N-1:0][3:0] slot_sh;

  assign slot_mr = SLOT_N'(meta_mr);
  assign slot_layers = (SLOT_N * 3)'(meta_layers);
  assign slot_sh = (SLOT_N * 4)'(meta_sh);

  // HELPERS
  function automatic logic [1:0] slot_pair(logic [1:0] i, logic [1:0] j);
    return (i == 2'd0) ? ((j == 2'd1) ? 2'd0 : 2'd1) : 2'd2;
  endfunction

  function automatic logic [2:0] gram_pair(logic [1:0] i, logic [1:0] j);
    return 3'(int'(i) * (7 - int'(i)) / 2 + int'(j) - int'(i) - 1);
  endfunction

  function automatic acc_cplx_t conj_if(acc_cplx_t value, logic flip);
    acc_cplx_t result;
    result.re = value.re;
    result.im = flip ? -value.im : value.im;
    return result;
  endfunction

  function automatic logic [1:0] root_at(logic [ROOTS-1:0] window);
    logic [1:0] p;
    p = '0;
    for (int unsigned i = 0; i < ROOTS; i++) begin
      if (window[i]) begin
        p = 2'(i);
      end
    end
    return p;
  endfunction

  // GROUP RECORD
  // Held for two groups by slot parity until the roots' last update.
  acc_t [1:0][MAX_LAYERS-1:0] gdiag_q;
  acc_cplx_t [1:0][7:0] gpair_q;  // six pairs, two entries left zero
  vu_cplx_t [1:0][MAX_LAYERS-1:0] gv_q;

  always_ff @(posedge clk) begin
    if (adv && step_q[MR_START]) begin
      gdiag_q[step_slot_q[MR_START][0]] <= gram_s;
    end
    if (adv && step_q[PAIR_STEP]) begin
      gpair_q[step_slot_q[PAIR_STEP][0]] <= '0;
      for (int unsigned id = 0; id < PAIRS; id++) begin
        gpair_q[step_slot_q[PAIR_STEP][0]][id].re <= gram_a_re[id];
        gpair_q[step_slot_q[PAIR_STEP][0]][id].im <= gram_a_im[id];
      end
    end
    if (adv && step_q[PILOT_STEP]) begin
      // v starts as z 2^sh = conj(H) yp 2^(2 sh).
      for (int unsigned l = 0; l < MAX_LAYERS; l++) begin
        gv_q[step_slot_q[PILOT_STEP][0]][l].re <=
            VU_W'(pilot_z[l].re) <<< (2 * slot_sh[step_slot_q[PILOT_STEP]]);
        gv_q[step_slot_q[PILOT_STEP][0]][l].im <=
            VU_W'(pilot_z[l].im) <<< (2 * slot_sh[step_slot_q[PILOT_STEP]]);
      end
    end
  end

  // G[p][c], the lower triangle as the conjugate of the upper one
  function automatic acc_cplx_t gram_at(logic par, logic [1:0] p, logic [1:0] c);
    return (p < c) ? gpair_q[par][gram_pair(p, c)] : conj_if(gpair_q[par][gram_pair(c, p)], 1'b1);
  endfunction

  // Outputs that a level leaves unread: the thresholds above level 3, and the
  // entries and Schur complement of level 3, which has no columns left.
  /* verilator lint_off UNUSEDSIGNAL */
  thr_t root_thr;
  thr_t l1_thr;
  thr_t l2_thr[SIBS];
  acc_cplx_t l2_out_a[SIBS];
  r_cplx_t l3_out_r[SIBS];
  acc_t l3_out_s[SIBS];
  acc_cplx_t l3_out_a[SIBS];
  vu_cplx_t l3_out_v[SIBS];
  /* verilator lint_on UNUSEDSIGNAL */

  // LEVEL 0
  logic root_valid;
  logic [1:0] root_p;
  logic [1:0] root_p9;
  logic [1:0] root_p14;
  logic [1:0] root_p15;
  logic root_par9;
  logic root_par14;
  logic root_par15;
  logic [3:0][1:0] root_cols9;
  logic [3:0][1:0] root_cols14;
  logic [3:0][1:0] root_cols15;
  acc_cplx_t [2:0] root_n;
  acc_t [2:0] root_s;
  acc_cplx_t [2:0] root_a;
  vu_cplx_t [2:0] root_v;
  acc_t [2:0] root_out_s;
  acc_cplx_t [2:0] root_out_a;
  vu_cplx_t [2:0] root_out_v;
  root_state_t root_out;
  logic [CTX_W-1:0] root_slot;

  // Roots at a given step of their own
  logic [ROOTS-1:0] root_win0;
  logic [ROOTS-1:0] root_win9;
  logic [ROOTS-1:0] root_win14;
  logic [ROOTS-1:0] root_win15;
  logic [ROOTS-1:0] root_win_s;
  logic [ROOTS-1:0] root_win_a;
  logic [ROOTS-1:0] root_win_v;

  always_comb begin
    for (int unsigned i = 0; i < ROOTS; i++) begin
      root_win0[i]  = step_q[MR_START+MR_ROOT_SPACING*i];
      root_win9[i]  = step_q[MR_START+MR_ROOT_SPACING*i+MR_SCALE_STEP];
      root_win14[i] = step_q[MR_START+MR_ROOT_SPACING*i+MR_UPDATE_STEP];
      root_win15[i] = step_q[MR_START+MR_ROOT_SPACING*i+MR_A_STEP];
      root_win_s[i] = step_q[MR_START+MR_ROOT_SPACING*i+S_SEEN];
      root_win_a[i] = step_q[MR_START+MR_ROOT_SPACING*i+A_SEEN];
      root_win_v[i] = step_q[MR_START+MR_ROOT_SPACING*i+V_SEEN];
    end
  end

  assign root_p = root_at(root_win0);
  assign root_slot = step_slot_q[MR_START+MR_ROOT_SPACING*root_p];
  assign root_valid = (|root_win0) && slot_mr[root_slot] && 3'(root_p) < slot_layers[root_slot];
  assign root_p9 = root_at(root_win9);
  assign root_par9 = step_slot_q[MR_START+MR_ROOT_SPACING*root_p9+MR_SCALE_STEP][0];
  assign root_cols9 = others(root_p9);
  assign root_p14 = root_at(root_win14);
  assign root_par14 = step_slot_q[MR_START+MR_ROOT_SPACING*root_p14+MR_UPDATE_STEP][0];
  assign root_cols14 = others(root_p14);
  assign root_p15 = root_at(root_win15);
  assign root_par15 = step_slot_q[MR_START+MR_ROOT_SPACING*root_p15+MR_A_STEP][0];
  assign root_cols15 = others(root_p15);

  always_comb begin
    for (int unsigned i = 0; i < 3; i++) begin
      root_n[i] = gram_at(root_par9, root_p9, root_cols9[i]);
      root_s[i] = gdiag_q[root_par14][root_cols14[i]];
      root_v[i] = gv_q[root_par15][root_cols15[i]];
    end
    for (int unsigned i = 0; i < 3; i++) begin
      for (int unsigned j = i + 1; j < 3; j++) begin
        root_a[slot_pair(2'(i), 2'(j))] =
            gpair_q[root_par15][gram_pair(root_cols15[i], root_cols15[j])];
      end
    end
  end

  hsd_qr_node #(
      .SLOTS(3)
  ) u_root (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .in_valid (root_valid),
      .d        (gram_s[root_p]),
      .n_op     (root_n),
      .v_op     (gv_q[root_par9][root_p9]),
      .s_in     (root_s),
      .a_in     (root_a),
      .v_in     (root_v),
      .row_r    (root_row_r),
      .row_u    (root_row.u),
      .row_rdiag(root_row.rdiag),
      .row_zd   (root_row.zd),
      .row_recip(root_row.recip),
      .row_shift(root_row.shift),
      .row_thr  (root_thr),
      .s_out    (root_out_s),
      .a_out    (root_out_a),
      .v_out    (root_out_v)
  );

  assign root_out.s = {acc_t'(0), root_out_s};
  assign root_out.a = {acc_cplx_t'(0), root_out_a};
  assign root_out.v = {vu_cplx_t'(0), root_out_v};

  // The roots' Schur complements wait by slot parity for level 1.
  acc_t [3:0] root_s_q[2][ROOTS];
  acc_cplx_t [3:0] root_a_q[2][ROOTS];
  vu_cplx_t [3:0] root_v_q[2][ROOTS];
  logic root_s_par;
  logic [1:0] root_s_p;
  logic root_a_par;
  logic [1:0] root_a_p;
  logic root_v_par;
  logic [1:0] root_v_p;

  assign root_s_p   = root_at(root_win_s);
  assign root_s_par = step_slot_q[MR_START+MR_ROOT_SPACING*root_s_p+S_SEEN][0];
  assign root_a_p   = root_at(root_win_a);
  assign root_a_par = step_slot_q[MR_START+MR_ROOT_SPACING*root_a_p+A_SEEN][0];
  assign root_v_p   = root_at(root_win_v);
  assign root_v_par = step_slot_q[MR_START+MR_ROOT_SPACING*root_v_p+V_SEEN][0];

  always_ff @(posedge clk) begin
    if (adv && (|root_win_s)) begin
      root_s_q[root_s_par][root_s_p] <= root_out.s;
    end
    if (adv && (|root_win_a)) begin
      root_a_q[root_a_par][root_a_p] <= root_out.a;
    end
    if (adv && (|root_win_v)) begin
      root_v_q[root_v_par][root_v_p] <= root_out.v;
    end
  end

  // LEVEL 1
  logic l1_on;
  logic [IDX_W-1:0] l1_n;
  logic [1:0] l1_p0;
  logic [1:0] l1_r1;
  logic [CTX_W-1:0] l1_slot;
  logic l1_valid;
  acc_t [3:0] l1_parent_s;
  logic [IDX_W-1:0] l1_n9;
  logic [IDX_W-1:0] l1_n14;
  logic [IDX_W-1:0] l1_n15;
  acc_cplx_t [3:0] l1_parent9_a;
  vu_cplx_t [3:0] l1_parent9_v;
  acc_t [3:0] l1_parent14_s;
  acc_cplx_t [3:0] l1_parent15_a;
  vu_cplx_t [3:0] l1_parent15_v;
  logic l1_par9;
  logic l1_par14;
  logic l1_par15;
  logic [1:0] l1_r9;
  logic [1:0][1:0] l1_rest9;
  logic [1:0][1:0] l1_rest14;
  logic [1:0][1:0] l1_rest15;
  acc_cplx_t [1:0] l1_nop;
  acc_t [1:0] l1_s;
  vu_cplx_t [1:0] l1_v;
  acc_t [1:0] l1_out_s;
  acc_cplx_t [0:0] l1_out_a;
  vu_cplx_t [1:0] l1_out_v;

  assign l1_on = |step_q[L1_START+:MR_NODES];
  assign l1_n = node_at(step_q[L1_START+:MR_NODES]);
  assign l1_p0 = 2'(l1_n / 3);
  assign l1_r1 = 2'(l1_n % 3);
  assign l1_slot = step_slot_q[L1_START+32'(l1_n)];
  assign l1_valid = l1_on && slot_mr[l1_slot] && order_ok(slot_layers[l1_slot], l1_p0, l1_r1, 1'b0);

  // The first child of a root starts in the step its root's Schur
  // complement is ready, before it reaches the buffer.
  assign l1_parent_s = (l1_r1 == 2'd0) ? root_out.s : root_s_q[l1_slot[0]][l1_p0];

  assign l1_n9 = node_at(step_q[L1_START+MR_SCALE_STEP+:MR_NODES]);
  assign l1_n14 = node_at(step_q[L1_START+MR_UPDATE_STEP+:MR_NODES]);
  assign l1_par9 = step_slot_q[L1_START+MR_SCALE_STEP+32'(l1_n9)][0];
  assign l1_par14 = step_slot_q[L1_START+MR_UPDATE_STEP+32'(l1_n14)][0];
  assign l1_n15 = node_at(step_q[L1_START+MR_A_STEP+:MR_NODES]);
  assign l1_par15 = step_slot_q[L1_START+MR_A_STEP+32'(l1_n15)][0];
  assign l1_parent9_a = root_a_q[l1_par9][2'(l1_n9/3)];
  assign l1_parent9_v = root_v_q[l1_par9][2'(l1_n9/3)];
  assign l1_parent14_s = root_s_q[l1_par14][2'(l1_n14/3)];
  assign l1_parent15_a = root_a_q[l1_par15][2'(l1_n15/3)];
  assign l1_parent15_v = root_v_q[l1_par15][2'(l1_n15/3)];
  assign l1_r9 = 2'(l1_n9 % 3);
  assign l1_rest9 = rest(l1_r9);
  assign l1_rest14 = rest(2'(l1_n14 % 3));
  assign l1_rest15 = rest(2'(l1_n15 % 3));

  // N of each column left: the pair entry with this node's column, conjugated
  // when the column left comes first.
  always_comb begin
    for (int unsigned i = 0; i < 2; i++) begin
      if (l1_rest9[i] < l1_r9) begin
        l1_nop[i] = conj_if(l1_parent9_a[slot_pair(l1_rest9[i], l1_r9)], 1'b1);
      end else begin
        l1_nop[i] = l1_parent9_a[slot_pair(l1_r9, l1_rest9[i])];
      end
      l1_s[i] = l1_parent14_s[l1_rest14[i]];
      l1_v[i] = l1_parent15_v[l1_rest15[i]];
    end
  end

  hsd_qr_node #(
      .SLOTS(2)
  ) u_level1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .adv      (adv),
      .in_valid (l1_valid),
      .d        (l1_parent_s[l1_r1]),
      .n_op     (l1_nop),
      .v_op     (l1_parent9_v[l1_r9]),
      .s_in     (l1_s),
      .a_in     (l1_parent15_a[slot_pair(l1_rest15[0], l1_rest15[1])]),
      .v_in     (l1_v),
      .row_r    (l1_row_r),
      .row_u    (l1_row.u),
      .row_rdiag(l1_row.rdiag),
      .row_zd   (l1_row.zd),
      .row_recip(l1_row.recip),
      .row_shift(l1_row.shift),
      .row_thr  (l1_thr),
      .s_out    (l1_out_s),
      .a_out    (l1_out_a),
      .v_out    (l1_out_v)
  );

  // Level-1 Schur complements wait in delay lines for the two siblings below.
  acc_t [1:0] l1_s_q[S_IN_TAP+1];
  vu_cplx_t [1:0] l1_v_q[V_IN_TAP+1];
  acc_cplx_t l1_a_q[A_OP_TAP+1];

  always_ff @(posedge clk) begin
    if (adv) begin
      l1_s_q[0] <= l1_out_s;
      l1_v_q[0] <= l1_out_v;
      l1_a_q[0] <= l1_out_a[0];
      for (int unsigned i = 1; i <= S_IN_TAP; i++) begin
        l1_s_q[i] <= l1_s_q[i-1];
      end
      for (int unsigned i = 1; i <= V_IN_TAP; i++) begin
        l1_v_q[i] <= l1_v_q[i-1];
      end
      for (int unsigned i = 1; i <= A_OP_TAP; i++) begin
        l1_a_q[i] <= l1_a_q[i-1];
      end
    end
  end

  // LEVELS 2 AND 3
  logic l2_on;
  logic [IDX_W-1:0] l2_n;
  logic [CTX_W-1:0] l2_slot;
  logic l3_on;
  logic [IDX_W-1:0] l3_n;
  logic [CTX_W-1:0] l3_slot;

  assign l2_on   = |step_q[L2_START+:MR_NODES];
  assign l2_n    = node_at(step_q[L2_START+:MR_NODES]);
  assign l2_slot = step_slot_q[L2_START+32'(l2_n)];
  assign l3_on   = |step_q[L3_START+:MR_NODES];
  assign l3_n    = node_at(step_q[L3_START+:MR_NODES]);
  assign l3_slot = step_slot_q[L3_START+32'(l3_n)];

  for (genvar j = 0; j < SIBS; j++) begin : g_sib
    logic l2_valid;
    acc_t [0:0] l2_out_s;
    vu_cplx_t [0:0] l2_out_v;
    vu_cplx_t l2_v_q[V_OP_TAP+1];
    logic l3_valid;

    assign l2_valid = l2_on && slot_mr[l2_slot] && order_ok(
        slot_layers[l2_slot], 2'(l2_n / 3), 2'(l2_n % 3), 1'(j)
    );

    hsd_qr_node #(
        .SLOTS(1)
    ) u_level2 (
        .clk      (clk),
        .rst_n    (rst_n),
        .adv      (adv),
        .in_valid (l2_valid),
        .d        (l1_out_s[j]),
        .n_op     (conj_if(l1_a_q[A_OP_TAP], 1'(j))),
        .v_op     (l1_v_q[V_OP_TAP][j]),
        .s_in     (l1_s_q[S_IN_TAP][1-j]),
        .a_in     ('0),
        .v_in     (l1_v_q[V_IN_TAP][1-j]),
        .row_r    (l2_row_r[j]),
        .row_u    (l2_row[j].u),
        .row_rdiag(l2_row[j].rdiag),
        .row_zd   (l2_row[j].zd),
        .row_recip(l2_row[j].recip),
        .row_shift(l2_row[j].shift),
        .row_thr  (l2_thr[j]),
        .s_out    (l2_out_s),
        .a_out    (l2_out_a[j]),
        .v_out    (l2_out_v)
    );

    assign l3_valid = l3_on && slot_mr[l3_slot] && slot_layers[l3_slot] == 3'(MAX_LAYERS);

    hsd_qr_node #(
        .SLOTS(0)
    ) u_level3 (
        .clk      (clk),
        .rst_n    (rst_n),
        .adv      (adv),
        .in_valid (l3_valid),
        .d        (l2_out_s[0]),
        .n_op     ('0),
        .v_op     (l2_v_q[V_OP_TAP]),
        .s_in     ('0),
        .a_in     ('0),
        .v_in     ('0),
        .row_r    (l3_out_r[j]),
        .row_u    (l3_row[j].u),
        .row_rdiag(l3_row[j].rdiag),
        .row_zd   (l3_row[j].zd),
        .row_recip(l3_row[j].recip),
        .row_shift(l3_row[j].shift),
        .row_thr  (l3_thr[j]),
        .s_out    (l3_out_s[j]),
        .a_out    (l3_out_a[j]),
        .v_out    (l3_out_v[j])
    );

    always_ff @(posedge clk) begin
      if (adv) begin
        l2_v_q[0] <= l2_out_v[0];
        for (int unsigned i = 1; i <= V_OP_TAP; i++) begin
          l2_v_q[i] <= l2_v_q[i-1];
        end
      end
    end
  end

endmodule
