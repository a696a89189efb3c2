// Widths and scaling arithmetic shared by the QR rows and the order search.
package hsd_qr_pkg;

  import hsd_pkg::*;

  // WIDTHS
  localparam int unsigned ACC_W = 42;  // Schur complement parts
  localparam int unsigned DN_W = 36;  // normalized diagonal
  localparam int unsigned ROOT_W = DN_W / 2;
  localparam int unsigned RECIP_W = ROOT_W + 1;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned SCALED_W = 39;  // N or V clamped and shifted by the root shift
  localparam int unsigned LOW_W = 19;  // lower part of a scaled value
  localparam int unsigned ULOW_W = 23;  // lower part of a scaled v, near half of it
  localparam int unsigned WIDE_W = 60;
  localparam int unsigned PROD_W = 2 * R_W;
  localparam int unsigned SCALE_EXP = 35;  // b + 17 with R normalized to 18 bits
  localparam int unsigned VU_W = 52;  // forward substitution numerator parts
  localparam int unsigned ZSUM_W = 35;  // pilot product parts before the exponent
  localparam int unsigned U_W = 26;  // forward substitution result parts
  localparam int unsigned USCALED_W = 45;  // v clamped and shifted by the root shift
  localparam int unsigned UWIDE_W = 66;
  localparam int unsigned ZERO_MIN = ZERO_DIAG_MIN;
  localparam int unsigned SCORE_W = 36;  // sum of the partial Babai residuals
  localparam int unsigned PAIRS = 6;  // off-diagonal Gram entries

  // MINIMUM-RESIDUAL SCHEDULE
  // Level 0 takes a node every third step from step 2, levels 1 to 3 one
  // node (or sibling pair) per step for 12 steps, each level 15 steps after
  // the one above. A node's row is ready 13 steps after its start and the
  // Schur diagonal it leaves 15 steps after. The off-diagonal entries and v
  // follow one and two steps later, because no child reads them before its
  // scaling step.
  localparam int unsigned MR_START = 2;
  localparam int unsigned MR_LEVEL_STEPS = 15;
  localparam int unsigned MR_ROOT_SPACING = 3;
  localparam int unsigned MR_NODES = 12;  // nodes of level 1, sibling pairs of levels 2 and 3
  localparam int unsigned MR_SCALE_STEP = 9;  // operands of the scaled products
  localparam int unsigned MR_ROW_STEP = 13;  // row ready
  localparam int unsigned MR_UPDATE_STEP = 14;  // Schur diagonal update
  localparam int unsigned MR_A_STEP = MR_UPDATE_STEP + 1;  // off-diagonal update
  localparam int unsigned MR_V_STEP = MR_A_STEP + 1;  // forward substitution update
  localparam int unsigned MR_BABAI_STEP = MR_START + 3 * MR_LEVEL_STEPS + MR_ROW_STEP;
  localparam int unsigned MR_BABAI_STAGES = 12;  // first slice to the best order
  localparam int unsigned MR_CHAIN_STEP = MR_BABAI_STEP + MR_NODES - 1 + MR_BABAI_STAGES;
  localparam int unsigned MR_CHAIN_STAGES = 11;  // best order to the last W row
  localparam int unsigned MR_STEP_OUT = MR_CHAIN_STEP + MR_CHAIN_STAGES;

  // QR SCHEDULE
  // Row k of the natural and sorted orders starts at step row_base(k).
  // Results wait in rings until the output step. A group leaves at most
  // QR_STEPS steps after it was accepted, also behind a minimum-residual
  // group, and the group that takes its slot again comes QR_CTX accepts later.
  localparam int unsigned QR_SPACING = 16;  // cycles between accepted groups
  localparam int unsigned QR_GRAM_STEPS = 2;  // input to the first diagonal
  localparam int unsigned QR_LEAD_STEPS = 2;  // Schur diagonal update ahead of each later row
  localparam int unsigned QR_CORE_STEPS = 13;  // selection to the next row's start

  function automatic int unsigned row_lead(int unsigned k);
    return (k == 0) ? 0 : QR_LEAD_STEPS;
  endfunction

  function automatic int unsigned row_base(int unsigned k);
    int unsigned base;
    base = QR_GRAM_STEPS;
    for (int unsigned i = 0; i < k; i++) begin
      base += row_lead(i) + QR_CORE_STEPS;
    end
    return base;
  endfunction

  localparam int unsigned QR_STEPS = MR_STEP_OUT + 1;
  localparam int unsigned QR_CTX = QR_STEPS / QR_SPACING + 1;
  localparam int unsigned QR_CTX_W = $clog2(QR_CTX);

  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic signed [VU_W-1:0] vu_t;
  typedef logic signed [USCALED_W-1:0] uscaled_t;
  typedef logic signed [U_W-1:0] u_part_t;

  typedef struct packed {
    acc_t im;
    acc_t re;
  } acc_cplx_t;

  typedef struct packed {
    vu_t im;
    vu_t re;
  } vu_cplx_t;

  typedef struct packed {
    u_part_t im;
    u_part_t re;
  } u_cplx_t;

  typedef logic signed [ZSUM_W-1:0] zsum_part_t;

  typedef struct packed {
    zsum_part_t im;
    zsum_part_t re;
  } zsum_cplx_t;

  typedef logic signed [HN_W-1:0] hn_part_t;

  typedef struct packed {
    hn_part_t im;
    hn_part_t re;
  } hn_cplx_t;

  // Search result of one order, by level, with the upper entries of R
  typedef struct packed {
    order_t order;
    logic [MAX_LAYERS-1:0] zd;
    logic [MAX_LAYERS-1:0][ROOT_W-1:0] rdiag;
    logic [MAX_LAYERS-1:0][RECIP_W-1:0] recip;  // exact M
    logic [MAX_LAYERS-1:0][SHIFT_W-1:0] shift;  // 18 minus the bit length of the diagonal
    r_cplx_t [PAIRS-1:0] r;  // R[k][j] by pair id
  } mr_rec_t;

  // Row of one node of the order tree, its entries of R apart
  typedef struct packed {
    u_cplx_t u;
    logic [ROOT_W-1:0] rdiag;
    logic zd;
    logic [RECIP_W-1:0] recip;  // exact M
    logic [SHIFT_W-1:0] shift;
  } mr_row_t;

  localparam int unsigned THR_HALF = 7;  // positive slice thresholds 2r to 14r
  localparam int unsigned THR_W = R_W + 4;
  typedef logic [THR_HALF-1:0][THR_W-1:0] thr_t;

  function automatic thr_t multiples(logic [ROOT_W-1:0] diag);
    thr_t result;
    for (int unsigned m = 0; m < THR_HALF; m++) begin
      result[m] = THR_W'(diag) * THR_W'(2 * m + 2);
    end
    return result;
  endfunction

  // Pairs (0,1) (0,2) (0,3) (1,2) (1,3) (2,3) of the upper triangle
  function automatic logic [1:0] pair_row(int unsigned id);
    return (id < 3) ? 2'd0 : (id < 5) ? 2'd1 : 2'd2;
  endfunction

  function automatic logic [1:0] pair_col(int unsigned id);
    return (id == 0) ? 2'd1 : (id == 1 || id == 3) ? 2'd2 : 2'd3;
  endfunction

  // Upper entry (i, j) of a 4 x 4 matrix, i < j, numbered as the pairs
  function automatic int unsigned upper_id(int unsigned i, int unsigned j);
    return i * (2 * MAX_LAYERS - i - 1) / 2 + j - i - 1;
  endfunction

  // ORDER TREE POSITIONS
  // A level-1 node n is the slot n % 3 below root n / 3, and a sibling lane
  // of levels 2 and 3 takes slot 0 or 1 of the two columns left.
  localparam int unsigned MR_IDX_W = 4;

  // Columns other than p in ascending order, so those at or above L come
  // last. The fourth entry is 0, so that every slot number reads one.
  function automatic logic [3:0][1:0] others(logic [1:0] p);
    logic [3:0][1:0] cols;
    int unsigned n;
    cols = '0;
    n = 0;
    for (int unsigned c = 0; c < 4; c++) begin
      if (2'(c) != p) begin
        cols[n] = 2'(c);
        n++;
      end
    end
    return cols;
  endfunction

  // Slots other than r of three, in ascending order
  function automatic logic [1:0][1:0] rest(logic [1:0] r);
    return (r == 2'd0) ? {2'd2, 2'd1} : (r == 2'd1) ? {2'd2, 2'd0} : {2'd1, 2'd0};
  endfunction

  // Position of the node in a level's window of 12 steps
  function automatic logic [MR_IDX_W-1:0] node_at(logic [MR_NODES-1:0] window);
    logic [MR_IDX_W-1:0] n;
    n = '0;
    for (int unsigned i = 0; i < MR_NODES; i++) begin
      if (window[i]) begin
        n = MR_IDX_W'(i);
      end
    end
    return n;
  endfunction

  // Whether root p0 with slots r1 and sib below it is one of the L! orders
  function automatic logic order_ok(logic [2:0] layers, logic [1:0] p0, logic [1:0] r1, logic sib);
    return 3'(p0) < layers && 3'(r1) + 3'd1 < ((layers > 3'd1) ? layers : 3'd2)
        && 3'(sib) + 3'd2 < ((layers > 3'd2) ? layers : 3'd3);
  endfunction

  // DIAGONAL NORMALIZATION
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

  // OPERAND CLAMPS
  // An operand is clamped only where its scaled result saturates anyway.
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

  function automatic uscaled_t clamp_shift_u(vu_t value, logic [SHIFT_W-1:0] shift);
    logic signed [VU_W+15:0] wide;
    logic signed [VU_W+15:0] limit;
    wide  = (VU_W + 16)'(value) <<< shift;
    limit = (VU_W + 16)'(1) <<< (USCALED_W - 1);
    if (wide >= limit) begin
      return {1'b0, {(USCALED_W - 1) {1'b1}}};
    end else if (wide < -limit) begin
      return {1'b1, {(USCALED_W - 1) {1'b0}}};
    end
    return uscaled_t'(wide);
  endfunction

  // ROUNDED SCALING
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

  function automatic u_part_t scale_round_u(logic signed [USCALED_W-ULOW_W+RECIP_W:0] high,
                                            logic [ULOW_W+RECIP_W-1:0] low, uscaled_t operand,
                                            logic up, logic down);
    logic signed [UWIDE_W-1:0] sum;
    logic signed [UWIDE_W-1:0] fix;
    logic signed [UWIDE_W-SCALE_EXP-1:0] rounded;
    fix = up ? UWIDE_W'(operand) : down ? -UWIDE_W'(operand) : UWIDE_W'(0);
    sum = (UWIDE_W'(high) <<< ULOW_W) + $signed({{(UWIDE_W - ULOW_W - RECIP_W) {1'b0}}, low}) +
        fix + (UWIDE_W'(1) <<< (SCALE_EXP - 1));
    rounded = (UWIDE_W - SCALE_EXP)'(sum >>> SCALE_EXP);
    if (rounded > (UWIDE_W - SCALE_EXP)'((1 <<< (U_W - 1)) - 1)) begin
      return u_part_t'((1 <<< (U_W - 1)) - 1);
    end else if (rounded < -(UWIDE_W - SCALE_EXP)'(1 <<< (U_W - 1))) begin
      return u_part_t'(-(1 <<< (U_W - 1)));
    end
    return u_part_t'(rounded);
  endfunction

endpackage
