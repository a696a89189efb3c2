// Rotation of each RE, first descent, a priori costs and LLR scale.
module hsd_rotate
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     ingest_rotate_valid,
    output logic     rotate_ingest_ready,
    input  rx_re_t   ingest_rotate_re,
    input  logic     qr_rotate_valid,
    output logic     rotate_qr_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Rotation needs neither the zero-diagonal flags nor the lower triangle of R.
    input  qr_out_t  qr_rotate_group,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     la_rotate_valid,
    output logic     rotate_la_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the checker reads the sequence number.
    input  la_path_t la_rotate_path,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     rotate_dispatch_valid,
    input  logic     dispatch_rotate_ready,
    output rot_out_t rotate_dispatch_re
);

  // SIZES
  localparam int unsigned GROUP_DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(GROUP_DEPTH);
  localparam int unsigned NUM_OFF = MAX_LAYERS * (MAX_LAYERS - 1) / 2;
  localparam int unsigned THR_HALF = 7;
  localparam int unsigned THR_W = R_W + 4;
  localparam int unsigned PROD_W = W_W + IN_W;
  localparam int unsigned HALF_W = PROD_W + 2;
  localparam int unsigned SUM_W = HALF_W + 2;
  localparam int unsigned MANT_W = 12;
  localparam int unsigned EXP_W = 4;
  localparam int unsigned SH_W = 4;
  localparam int unsigned CLIP_W = 7;
  localparam int unsigned CLIP_MANT_W = CLIP_W + MANT_W;
  localparam int unsigned SCALED_W = 64;
  localparam int unsigned RECIP_STEPS = 3;
  localparam int unsigned NUM_PARTS = 4;  // rr, ii, ri, ir products of W y
  localparam int unsigned BYTE_W = $clog2(MAX_BITS);

  // STAGES
  localparam int unsigned ST_PROD = 1;
  localparam int unsigned ST_SUM = 2;
  localparam int unsigned ST_ROUND = 3;
  localparam int unsigned ST_YH = 4;
  localparam int unsigned ST_LEAF = ST_YH + 2 * MAX_LAYERS - 2;  // leaf center final
  localparam int unsigned LEAF_STAGES = 4;
  localparam int unsigned ST_OUT = ST_LEAF + LEAF_STAGES + 1;
  localparam int unsigned ST_LSH = 1;
  localparam int unsigned ST_RCLIP = 3;
  localparam int unsigned ST_INVN = INVN_W / RECIP_STEPS + 1;

  // Level k is sliced two stages after level k + 1; its numerator is final
  // one stage before its slice, and its partial distance four stages after.
  function automatic int unsigned st_slice(input int unsigned k);
    return ST_YH + 1 + 2 * (MAX_LAYERS - 1 - k);
  endfunction

  function automatic int unsigned st_ped(input int unsigned k);
    return st_slice(k) + 4;
  endfunction

  localparam int unsigned ST_SLICE_TOP = st_slice(MAX_LAYERS - 1);
  localparam int unsigned ST_PATH = ST_SLICE_TOP - 1;  // look-ahead path taken
  localparam int unsigned ST_PED_TOP = st_ped(MAX_LAYERS - 1);
  localparam int unsigned ST_READ_LAST = st_slice(0);
  localparam int unsigned COST_LEAD = 3;  // byte pick to costs
  localparam int unsigned ST_SCALE_LAST = st_slice(0) - COST_LEAD + 1;

  typedef logic [THR_HALF-1:0][THR_W-1:0] thr_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // HELPERS
  function automatic int unsigned off_index(input int unsigned row, input int unsigned col);
    return row * (2 * MAX_LAYERS - row - 1) / 2 + col - row - 1;
  endfunction

  function automatic e_cplx_t num_sub(input e_cplx_t acc, input r_cplx_t coef, input sym_t sym);
    e_cplx_t result;
    result.re = acc.re - E_W'(coef.re) * E_W'(sym.i) + E_W'(coef.im) * E_W'(sym.q);
    result.im = acc.im - E_W'(coef.re) * E_W'(sym.q) - E_W'(coef.im) * E_W'(sym.i);
    return result;
  endfunction

  function automatic thr_t multiples(input r_part_t diag);
    thr_t result;
    for (int unsigned m = 0; m < THR_HALF; m++) begin
      result[m] = $unsigned(THR_W'(diag) * $signed(THR_W'(2 * m + 2)));
    end
    return result;
  endfunction

  function automatic yh_part_t round_yh(input sum_t value, input logic [SH_W-1:0] sh);
    sum_t shifted;
    shifted = value >>> (W_FRAC - 32'(sh));
    if (shifted > (sum_t'(1) <<< (YH_W - 1)) - 1) begin
      return $signed({1'b0, {(YH_W - 1) {1'b1}}});
    end else if (shifted < -(sum_t'(1) <<< (YH_W - 1))) begin
      return $signed({1'b1, {(YH_W - 1) {1'b0}}});
    end
    return YH_W'(shifted);
  endfunction

  function automatic amp_t amp_limit(input logic [3:0] qm);
    case (qm)
      4'd2: return amp_t'(1);
      4'd4: return amp_t'(3);
      4'd6: return amp_t'(7);
      default: return amp_t'(15);
    endcase
  endfunction

  // A soft RE of two or more layers descends along its look-ahead path
  function automatic logic takes_path(input logic soft_en, input logic [2:0] layers);
    return soft_en && layers >= 3'd2;
  endfunction

  function automatic logic [3:0] bit_length(input logic [MANT_W-1:0] value);
    logic [3:0] length;
    length = '0;
    for (int unsigned b = 0; b < MANT_W; b++) begin
      if (value[b]) begin
        length = 4'(b + 1);
      end
    end
    return length;
  endfunction

  // GROUP QUEUE
  logic [PTR_W:0] grp_wr_ptr_q;
  logic [PTR_W:0] grp_use_ptr_q;  // group of the next RE
  logic [PTR_W:0] grp_rd_ptr_q;
  logic [PTR_W:0] grp_count;
  logic grp_full;
  logic grp_avail;
  logic [SH_W-1:0] grp_sh_q[GROUP_DEPTH];
  w_mat_t grp_w_q[GROUP_DEPTH];
  r_part_t [MAX_LAYERS-1:0] grp_diag_q[GROUP_DEPTH];
  r_cplx_t [NUM_OFF-1:0] grp_off_q[GROUP_DEPTH];
  order_t grp_order_q[GROUP_DEPTH];

  // HANDSHAKE AND CONTROL
  logic run_q;
  logic out_ready;
  logic path_needed;  // the RE at the path stage takes a look-ahead path
  logic path_wait;
  logic advance_front;  // stages 0 to ST_PATH
  logic advance_back;  // stages after ST_PATH
  logic [ST_OUT:0] stage_en;  // stage n takes what stage n - 1 holds
  logic [ST_OUT:0] stage_load;  // stage n takes an RE
  logic qr_fire;
  logic ingest_fire;
  logic re_needs_grp;
  logic grp_release;
  logic [ST_OUT:0] valid_q;
  logic [ST_READ_LAST:0] pop_q;  // last RE of its group

  // PIPELINE REGISTERS
  re_tag_t tag_q[ST_OUT];
  logic [PTR_W-1:0] ptr_q[ST_READ_LAST+1];
  ant_vec_t y_q0;
  logic [15:0] nv_q0;
  llr_bytes_t la_q[ST_OUT];
  cost_scale_t scale_q[1:ST_SCALE_LAST];
  logic signed [PROD_W-1:0] prod_q1[MAX_LAYERS][NUM_ANT][NUM_PARTS];
  logic signed [HALF_W-1:0] half_q2[MAX_LAYERS][NUM_PARTS];
  sum_t sum_q3[MAX_LAYERS][2];
  yh_cplx_t [MAX_LAYERS-1:0] yh_q[ST_YH:ST_OUT-1];
  e_cplx_t [MAX_LAYERS-1:0] num_q[ST_YH:ST_OUT-1];
  sym_t [MAX_LAYERS-1:0] sym_q[ST_SLICE_TOP:ST_OUT-1];
  dist_t [MAX_LAYERS-1:0] ped_q[ST_PED_TOP:ST_OUT-1];
  thr_t thr_q[MAX_LAYERS];
  logic signed [LSH_W-1:0] lsh_q[ST_LSH:ST_OUT-1];
  logic [CLIP_MANT_W-1:0] clip_mant_q1;
  logic [5:0] clip_exp_q1;
  logic [SCALED_W-1:0] scaled_q2;
  dist_t rclip_q[ST_RCLIP:ST_OUT-1];
  logic [INVN_W-1:0] invn_q[ST_INVN+1:ST_OUT-1];
  logic [SYM_COST_W-1:0] sym_cost_q[1:MAX_LAYERS-1];
  rot_out_t out_q;

  // LEVEL RESULTS
  e_cplx_t [MAX_LAYERS-1:0] num_upd[MAX_LAYERS-1];
  sym_t sym_upd[1:MAX_LAYERS-1];
  dist_t dist_re[1:MAX_LAYERS-1];
  dist_t dist_im[1:MAX_LAYERS-1];
  dist_t ped_upd[1:MAX_LAYERS-1];
  logic [INVN_W-1:0] recip_invn;
  level_cost_t level_cost[MAX_LAYERS];  // one stage after the slice, the leaf's at it
  logic [LEVEL_BITS-1:0] level_prefer[MAX_LAYERS];
  level_cost_t level_cost_out[MAX_LAYERS];  // at the output
  logic [LEVEL_BITS-1:0] level_prefer_out[MAX_LAYERS];
  amp_t leaf_amp_i;
  amp_t leaf_amp_q;
  logic [D_W:0] leaf_full_i;
  logic [D_W:0] leaf_full_q;
  logic [D_W+2:0] leaf_sum;
  dist_t leaf_ped;
  logic apr_active;
  cost_t [MAX_BITS-1:0] cost_flat;
  logic [MAX_BITS-1:0] prefer_flat;

  logic [MANT_W-1:0] nv_mant_q0;
  logic [MANT_W-1:0] nv_mant_nonzero;
  logic [EXP_W-1:0] nv_exp_q0;
  logic [SH_W-1:0] sh_q0;
  logic [LSH_W-1:0] lsh_sum;

  // GROUP QUEUE CONTROL
  assign grp_count = grp_wr_ptr_q - grp_rd_ptr_q;
  assign grp_full = grp_count == (PTR_W + 1)'(GROUP_DEPTH);
  assign grp_avail = grp_use_ptr_q != grp_wr_ptr_q;

  assign rotate_qr_ready = run_q && !grp_full;
  assign qr_fire = qr_rotate_valid && rotate_qr_ready;

  // An erased RE needs its group's entry only when it closes the group.
  assign re_needs_grp = !ingest_rotate_re.tag.erased || ingest_rotate_re.tag.last_in_group;
  assign out_ready = !valid_q[ST_OUT] || dispatch_rotate_ready;
  assign path_needed = valid_q[ST_PATH] && takes_path(
      tag_q[ST_PATH].cfg.soft_en, tag_q[ST_PATH].cfg.layers
  );
  assign path_wait = path_needed && !la_rotate_valid;
  assign rotate_la_ready = out_ready && path_needed;
  assign rotate_ingest_ready = run_q && advance_front && (grp_avail || !re_needs_grp);
  assign ingest_fire = ingest_rotate_valid && rotate_ingest_ready;

  // STAGE ENABLES
  // A missing path holds only the stages up to ST_PATH. The stages after it
  // go on with a bubble behind them, so the REs ahead leave on time.
  assign advance_front = out_ready && !path_wait;
  assign advance_back = out_ready;

  always_comb begin
    stage_en[0]   = advance_front;
    stage_load[0] = ingest_fire;
    for (int unsigned n = 1; n <= ST_OUT; n++) begin
      stage_en[n]   = n <= ST_PATH ? advance_front : advance_back;
      stage_load[n] = (n <= ST_PATH + 1 ? advance_front : advance_back) && valid_q[n-1];
    end
  end

  // An entry is freed when the last RE of its group leaves the last stage
  // that reads the queue.
  assign grp_release = stage_load[ST_READ_LAST+1] && pop_q[ST_READ_LAST];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      grp_wr_ptr_q <= '0;
      grp_use_ptr_q <= '0;
      grp_rd_ptr_q <= '0;
      valid_q <= '0;
      pop_q <= '0;
    end else begin
      run_q <= 1'b1;
      if (qr_fire) begin
        grp_wr_ptr_q <= grp_wr_ptr_q + 1'b1;
      end
      if (ingest_fire && ingest_rotate_re.tag.last_in_group) begin
        grp_use_ptr_q <= grp_use_ptr_q + 1'b1;
      end
      if (grp_release) begin
        grp_rd_ptr_q <= grp_rd_ptr_q + 1'b1;
      end
      for (int unsigned n = 0; n <= ST_OUT; n++) begin
        if (stage_en[n]) begin
          valid_q[n] <= stage_load[n];
        end
      end
      if (stage_en[0]) begin
        pop_q[0] <= ingest_fire && ingest_rotate_re.tag.last_in_group;
      end
      for (int unsigned n = 1; n <= ST_READ_LAST; n++) begin
        if (stage_en[n]) begin
          pop_q[n] <= pop_q[n-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (qr_fire) begin
      grp_sh_q[grp_wr_ptr_q[PTR_W-1:0]] <= qr_rotate_group.rent.sh;
      grp_w_q[grp_wr_ptr_q[PTR_W-1:0]] <= qr_rotate_group.w;
      grp_order_q[grp_wr_ptr_q[PTR_W-1:0]] <= qr_rotate_group.rent.order;
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        grp_diag_q[grp_wr_ptr_q[PTR_W-1:0]][k] <= qr_rotate_group.rent.r[k][k].re;
        for (int unsigned j = k + 1; j < MAX_LAYERS; j++) begin
          grp_off_q[grp_wr_ptr_q[PTR_W-1:0]][off_index(k, j)] <= qr_rotate_group.rent.r[k][j];
        end
      end
    end
  end

  // TAG AND GROUP POINTER
  // A priori bytes count only for a soft RE that has them, so every other RE
  // carries zero costs from here on.
  assign apr_active = ingest_rotate_re.tag.cfg.soft_en && !ingest_rotate_re.tag.zapr
      && !ingest_rotate_re.tag.erased;

  always_ff @(posedge clk) begin
    if (ingest_fire) begin
      tag_q[0] <= ingest_rotate_re.tag;
      ptr_q[0] <= grp_use_ptr_q[PTR_W-1:0];
      y_q0 <= ingest_rotate_re.y;
      nv_q0 <= ingest_rotate_re.nv;
      la_q[0] <= apr_active ? ingest_rotate_re.la : '0;
    end
    for (int unsigned n = 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        la_q[n] <= la_q[n-1];
      end
    end
    for (int unsigned n = 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        tag_q[n] <= tag_q[n-1];
      end
    end
    for (int unsigned n = 1; n <= ST_READ_LAST; n++) begin
      if (stage_load[n]) begin
        ptr_q[n] <= ptr_q[n-1];
      end
    end
  end

  // ROTATED VECTOR
  always_ff @(posedge clk) begin
    if (stage_load[ST_PROD]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        for (int unsigned a = 0; a < NUM_ANT; a++) begin
          prod_q1[k][a][0] <= PROD_W'(grp_w_q[ptr_q[0]][k][a].re) * PROD_W'(y_q0[a].re);
          prod_q1[k][a][1] <= PROD_W'(grp_w_q[ptr_q[0]][k][a].im) * PROD_W'(y_q0[a].im);
          prod_q1[k][a][2] <= PROD_W'(grp_w_q[ptr_q[0]][k][a].re) * PROD_W'(y_q0[a].im);
          prod_q1[k][a][3] <= PROD_W'(grp_w_q[ptr_q[0]][k][a].im) * PROD_W'(y_q0[a].re);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[ST_SUM]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        for (int unsigned p = 0; p < NUM_PARTS; p++) begin
          half_q2[k][p] <= HALF_W'(prod_q1[k][0][p]) + HALF_W'(prod_q1[k][1][p])
              + HALF_W'(prod_q1[k][2][p]) + HALF_W'(prod_q1[k][3][p]);
        end
      end
    end
  end

  // The rounding constant 2^16 before the scale by 2^sh is added as
  // 2^(16 - sh) here, so the scale becomes a right shift by 17 - sh.
  always_ff @(posedge clk) begin
    if (stage_load[ST_ROUND]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        sum_q3[k][0] <= SUM_W'(half_q2[k][0]) - SUM_W'(half_q2[k][1])
            + (sum_t'(1) <<< (16 - 32'(grp_sh_q[ptr_q[ST_ROUND-1]])));
        sum_q3[k][1] <= SUM_W'(half_q2[k][2]) + SUM_W'(half_q2[k][3])
            + (sum_t'(1) <<< (16 - 32'(grp_sh_q[ptr_q[ST_ROUND-1]])));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[ST_YH]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        yh_q[ST_YH][k].re <= round_yh(sum_q3[k][0], grp_sh_q[ptr_q[ST_YH-1]]);
        yh_q[ST_YH][k].im <= round_yh(sum_q3[k][1], grp_sh_q[ptr_q[ST_YH-1]]);
      end
    end
    for (int unsigned n = ST_YH + 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        yh_q[n] <= yh_q[n-1];
      end
    end
  end

  // FIRST DESCENT
  // Once s[k+1] is known, its column of R is taken off the numerators of
  // every level below, so level k only waits for one product.
  for (genvar k = 0; k < MAX_LAYERS - 1; k++) begin : g_numerator
    localparam int unsigned SRC = st_slice(k) - 2;
    e_cplx_t [MAX_LAYERS-1:0] num_next;

    always_comb begin
      num_next = num_q[SRC];
      for (int unsigned j = 0; j <= k; j++) begin
        num_next[j] =
            num_sub(num_q[SRC][j], grp_off_q[ptr_q[SRC]][off_index(j, k+1)], sym_q[SRC][k+1]);
      end
    end

    assign num_upd[k] = num_next;
  end

  always_ff @(posedge clk) begin
    if (stage_load[ST_YH]) begin
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        num_q[ST_YH][k].re <= E_W'(round_yh(sum_q3[k][0], grp_sh_q[ptr_q[ST_YH-1]]));
        num_q[ST_YH][k].im <= E_W'(round_yh(sum_q3[k][1], grp_sh_q[ptr_q[ST_YH-1]]));
      end
    end
    for (int unsigned n = ST_YH + 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        num_q[n] <= num_q[n-1];
        for (int unsigned k = 0; k < MAX_LAYERS - 1; k++) begin
          if (n == st_slice(k) - 1) begin
            num_q[n] <= num_upd[k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      if (stage_load[st_slice(k)-1]) begin
        thr_q[k] <= multiples(grp_diag_q[ptr_q[st_slice(k)-2]][k]);
      end
    end
  end

  // Levels 1 and up take the slice, level 0 the leaf below
  for (genvar k = 1; k < MAX_LAYERS; k++) begin : g_level
    localparam int unsigned ST = st_slice(k);
    amp_t amp_i;
    amp_t amp_q;

    // Slice
    hsd_rotate_slice u_slice_i (
        .num    (num_q[ST-1][k].re),
        .thr    (thr_q[k]),
        .amp_max(amp_limit(tag_q[ST-1].cfg.qm)),
        .amp    (amp_i)
    );

    hsd_rotate_slice u_slice_q (
        .num    (num_q[ST-1][k].im),
        .thr    (thr_q[k]),
        .amp_max(amp_limit(tag_q[ST-1].cfg.qm)),
        .amp    (amp_q)
    );

    // Levels above the RE's layers take amplitude 0, so their columns of R
    // drop out of the numerators below.
    always_comb begin
      if (k < tag_q[ST-1].cfg.layers) begin
        sym_upd[k].i = amp_i;
        sym_upd[k].q = amp_q;
      end else begin
        sym_upd[k] = '0;
      end
    end

    // Distance increment
    hsd_rotate_sqdist u_dist_i (
        .clk(clk),
        .en(stage_en[ST+1]),
        .num(num_q[ST][k].re),
        .diag(grp_diag_q[ptr_q[ST]][k]),
        .amp(sym_q[ST][k].i),
        .sq_dist(dist_re[k])
    );

    hsd_rotate_sqdist u_dist_q (
        .clk(clk),
        .en(stage_en[ST+1]),
        .num(num_q[ST][k].im),
        .diag(grp_diag_q[ptr_q[ST]][k]),
        .amp(sym_q[ST][k].q),
        .sq_dist(dist_im[k])
    );

    // Symbol cost
    logic [DIM_COST_W-1:0] cost_i_q;
    logic [DIM_COST_W-1:0] cost_q_q;

    always_ff @(posedge clk) begin
      if (stage_load[ST+2]) begin
        cost_i_q <= dim_cost(
            tag_q[ST+1].cfg.qm, sym_q[ST+1][k].i, 0, level_cost[k], level_prefer[k]
        );
        cost_q_q <= dim_cost(
            tag_q[ST+1].cfg.qm, sym_q[ST+1][k].q, 1, level_cost[k], level_prefer[k]
        );
      end
      if (stage_load[ST+3]) begin
        sym_cost_q[k] <= SYM_COST_W'(cost_i_q) + SYM_COST_W'(cost_q_q);
      end
    end

    // Partial distance, saturating
    logic [D_W+1:0] ped_sum;
    if (k == MAX_LAYERS - 1) begin : g_top
      assign ped_sum = (D_W + 2)'(dist_re[k]) + (D_W + 2)'(dist_im[k]) + (D_W + 2)'(sym_cost_q[k]);
    end else begin : g_below
      assign ped_sum = (D_W + 2)'(ped_q[st_ped(
          k
      )-1][k+1]) + (D_W + 2)'(dist_re[k]) + (D_W + 2)'(dist_im[k]) + (D_W + 2)'(sym_cost_q[k]);
    end

    always_comb begin
      if (k >= tag_q[st_ped(k)-1].cfg.layers) begin
        ped_upd[k] = '0;
      end else if (ped_sum > (D_W + 2)'(DMAX)) begin
        ped_upd[k] = DMAX;
      end else begin
        ped_upd[k] = ped_sum[D_W-1:0];
      end
    end
  end

  // LOOK-AHEAD PATH
  // The path's symbols take the place of every slice above the leaf, so the
  // centers and partial distances below follow the path unchanged.
  sym_t [MAX_LAYERS-1:1] path_sym;

  always_comb begin
    for (int unsigned k = 1; k < MAX_LAYERS; k++) begin
      path_sym[k] = k < tag_q[ST_PATH].cfg.layers ? la_rotate_path.path[k] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[ST_SLICE_TOP]) begin
      sym_q[ST_SLICE_TOP] <= '0;
      if (path_needed) begin
        sym_q[ST_SLICE_TOP][MAX_LAYERS-1:1] <= path_sym;
      end else begin
        sym_q[ST_SLICE_TOP][MAX_LAYERS-1] <= sym_upd[MAX_LAYERS-1];
      end
    end
    for (int unsigned n = ST_SLICE_TOP + 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        sym_q[n] <= sym_q[n-1];
        for (int unsigned k = 1; k < MAX_LAYERS - 1; k++) begin
          if (n == st_slice(k) && !takes_path(tag_q[n-1].cfg.soft_en, tag_q[n-1].cfg.layers)) begin
            sym_q[n][k] <= sym_upd[k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (stage_load[ST_PED_TOP]) begin
      ped_q[ST_PED_TOP] <= '0;
      ped_q[ST_PED_TOP][MAX_LAYERS-1] <= ped_upd[MAX_LAYERS-1];
    end
    for (int unsigned n = ST_PED_TOP + 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        ped_q[n] <= ped_q[n-1];
        for (int unsigned k = 1; k < MAX_LAYERS - 1; k++) begin
          if (n == st_ped(k)) begin
            ped_q[n][k] <= ped_upd[k];
          end
        end
      end
    end
  end

  // LEAF
  // The leaf takes, per dimension, the amplitude of smallest distance plus
  // cost. With zero costs this is the slice.
  hsd_rotate_leaf #(
      .PART(0)
  ) u_leaf_i (
      .clk     (clk),
      .en      (stage_en[ST_LEAF+1]),
      .num     (num_q[ST_LEAF][0].re),
      .diag    (grp_diag_q[ptr_q[ST_LEAF]][0]),
      .thr     (thr_q[0]),
      .qm      (tag_q[ST_LEAF].cfg.qm),
      .cost    (level_cost[0]),
      .prefer  (level_prefer[0]),
      .amp     (leaf_amp_i),
      .full_min(leaf_full_i)
  );

  hsd_rotate_leaf #(
      .PART(1)
  ) u_leaf_q (
      .clk     (clk),
      .en      (stage_en[ST_LEAF+1]),
      .num     (num_q[ST_LEAF][0].im),
      .diag    (grp_diag_q[ptr_q[ST_LEAF]][0]),
      .thr     (thr_q[0]),
      .qm      (tag_q[ST_LEAF].cfg.qm),
      .cost    (level_cost[0]),
      .prefer  (level_prefer[0]),
      .amp     (leaf_amp_q),
      .full_min(leaf_full_q)
  );

  assign leaf_sum = (D_W + 3)'(ped_q[ST_OUT-1][1]) + (D_W + 3)'(leaf_full_i) + (D_W + 3)'(leaf_full_q);
  assign leaf_ped = (leaf_sum > (D_W + 3)'(DMAX)) ? DMAX : leaf_sum[D_W-1:0];

  // A PRIORI COSTS
  // Each level takes its layer's bytes from the output order by the group's
  // order. The leaf gets its costs as it is sliced, every level above it a
  // stage later, where its symbol cost is formed. They then travel with the
  // RE to the output.
  always_ff @(posedge clk) begin
    if (stage_load[1]) begin
      scale_q[1].mant <= nv_mant_nonzero;
      scale_q[1].shift <= COST_SHIFT_W'(nv_exp_q0) + COST_SHIFT_W'({sh_q0, 1'b0})
          + COST_SHIFT_W'(4) - COST_SHIFT_W'(tag_q[0].cfg.apr_frac);
    end
    for (int unsigned n = 2; n <= ST_SCALE_LAST; n++) begin
      if (stage_load[n]) begin
        scale_q[n] <= scale_q[n-1];
      end
    end
  end

  for (genvar k = 0; k < MAX_LAYERS; k++) begin : g_cost
    localparam int unsigned ST_READY = k == 0 ? st_slice(k) : st_slice(k) + 1;
    localparam int unsigned ST_MAP = ST_READY - COST_LEAD;
    level_apr_t apr;
    level_apr_t apr_q;
    level_cost_t cost_new;
    logic [LEVEL_BITS-1:0] prefer_new;
    level_cost_t cost_q[ST_READY+1:ST_OUT-1];
    logic [LEVEL_BITS-1:0] prefer_q[ST_READY+1:ST_OUT-1];

    // Bytes of the layer at level k
    // The byte number is cut to five bits, which holds every legal one and
    // keeps the select inside the bytes for any other modulation code.
    logic [BYTE_W-1:0] first_byte;
    logic [BYTE_W-1:0] byte_index[LEVEL_BITS];

    assign first_byte = BYTE_W'(grp_order_q[ptr_q[ST_MAP]][k]) * BYTE_W'(tag_q[ST_MAP].cfg.qm);

    always_comb begin
      apr = '0;
      for (int unsigned q = 0; q < LEVEL_BITS; q++) begin
        byte_index[q] = first_byte + BYTE_W'(q);
        if (q < int'(tag_q[ST_MAP].cfg.qm) && k < int'(tag_q[ST_MAP].cfg.layers)) begin
          apr[q] = la_q[ST_MAP][LLR_W*int'(byte_index[q])+:LLR_W];
        end
      end
    end

    // The cost unit has one enable, so both its stages must lie after the
    // path stage. This is why the top level's bytes are registered in it.
    always_ff @(posedge clk) begin
      if (stage_en[ST_MAP+1]) begin
        apr_q <= apr;
      end
    end

    hsd_rotate_cost u_cost (
        .clk   (clk),
        .en    (stage_en[ST_MAP+2]),
        .apr   (apr_q),
        .scale (scale_q[ST_MAP+1]),
        .cost  (cost_new),
        .prefer(prefer_new)
    );

    always_ff @(posedge clk) begin
      if (stage_load[ST_READY+1]) begin
        cost_q[ST_READY+1]   <= cost_new;
        prefer_q[ST_READY+1] <= prefer_new;
      end
      for (int unsigned n = ST_READY + 2; n < ST_OUT; n++) begin
        if (stage_load[n]) begin
          cost_q[n]   <= cost_q[n-1];
          prefer_q[n] <= prefer_q[n-1];
        end
      end
    end

    assign level_cost[k]       = cost_new;
    assign level_prefer[k]     = prefer_new;
    assign level_cost_out[k]   = cost_q[ST_OUT-1];
    assign level_prefer_out[k] = prefer_q[ST_OUT-1];
  end

  // LLR SCALE AND CLIP RADIUS
  assign nv_mant_q0 = nv_q0[MANT_W-1:0];
  assign nv_exp_q0 = nv_q0[MANT_W+:EXP_W];
  assign nv_mant_nonzero = (nv_mant_q0 == '0) ? MANT_W'(1) : nv_mant_q0;
  assign sh_q0 = grp_sh_q[ptr_q[0]];
  assign lsh_sum = LSH_W'({sh_q0, 1'b0}) + LSH_W'(nv_exp_q0) + LSH_W'(bit_length(
      nv_mant_nonzero
  )) - LSH_W'(tag_q[0].cfg.frac);

  hsd_rotate_recip #(
      .STEPS_PER_STAGE(RECIP_STEPS)
  ) u_recip (
      .clk (clk),
      .en  (stage_en[ST_INVN:1]),
      .mant(nv_mant_q0),
      .invn(recip_invn)
  );

  always_ff @(posedge clk) begin
    if (stage_load[ST_LSH]) begin
      lsh_q[ST_LSH] <= $signed(lsh_sum);
      clip_mant_q1  <= CLIP_MANT_W'(tag_q[0].cfg.clip) * CLIP_MANT_W'(nv_mant_nonzero);
      clip_exp_q1   <= 6'(nv_exp_q0) + 6'({sh_q0, 1'b0});
    end
    if (stage_load[ST_RCLIP-1]) begin
      scaled_q2 <= SCALED_W'(clip_mant_q1) << clip_exp_q1;
    end
    if (stage_load[ST_RCLIP]) begin
      if ((scaled_q2 >> (16 + 32'(tag_q[ST_RCLIP-1].cfg.frac))) > SCALED_W'(DMAX)) begin
        rclip_q[ST_RCLIP] <= DMAX;
      end else if ((scaled_q2 >> (16 + 32'(tag_q[ST_RCLIP-1].cfg.frac))) == '0) begin
        rclip_q[ST_RCLIP] <= D_W'(1);
      end else begin
        rclip_q[ST_RCLIP] <= D_W'(scaled_q2 >> (16 + 32'(tag_q[ST_RCLIP-1].cfg.frac)));
      end
    end
    if (stage_load[ST_INVN+1]) begin
      invn_q[ST_INVN+1] <= recip_invn;
    end
    for (int unsigned n = ST_LSH + 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        lsh_q[n] <= lsh_q[n-1];
      end
    end
    for (int unsigned n = ST_RCLIP + 1; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        rclip_q[n] <= rclip_q[n-1];
      end
    end
    for (int unsigned n = ST_INVN + 2; n < ST_OUT; n++) begin
      if (stage_load[n]) begin
        invn_q[n] <= invn_q[n-1];
      end
    end
  end

  // OUTPUT
  // Costs leave indexed by level, bit q of level k at k Qm + q
  always_comb begin
    cost_flat   = '0;
    prefer_flat = '0;
    for (int unsigned b = 0; b < MAX_BITS; b++) begin
      for (int unsigned half = 1; half <= LEVEL_BITS / 2; half++) begin
        if (tag_q[ST_OUT-1].cfg.qm == 4'(2 * half) && b / (2 * half) < MAX_LAYERS) begin
          cost_flat[b]   = level_cost_out[b/(2*half)][b%(2*half)];
          prefer_flat[b] = level_prefer_out[b/(2*half)][b%(2*half)];
        end
      end
    end
  end

  // Levels above the RE's layers and every field of an erased RE leave as
  // zero, so no value from an unused queue entry reaches the dispatcher.
  always_ff @(posedge clk) begin
    if (stage_load[ST_OUT]) begin
      out_q.tag <= tag_q[ST_OUT-1];
      for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
        if (k < tag_q[ST_OUT-1].cfg.layers && !tag_q[ST_OUT-1].erased) begin
          out_q.yh[k] <= yh_q[ST_OUT-1][k];
          out_q.e[k]  <= num_q[ST_OUT-1][k];
          if (k == 0) begin
            out_q.babai[k].i <= leaf_amp_i;
            out_q.babai[k].q <= leaf_amp_q;
            out_q.ped[k] <= leaf_ped;
          end else begin
            out_q.babai[k] <= sym_q[ST_OUT-1][k];
            out_q.ped[k]   <= ped_q[ST_OUT-1][k];
          end
        end else begin
          out_q.yh[k] <= '0;
          out_q.babai[k] <= '0;
          out_q.e[k] <= '0;
          out_q.ped[k] <= '0;
        end
      end
      if (tag_q[ST_OUT-1].erased) begin
        out_q.invn   <= '0;
        out_q.lsh    <= '0;
        out_q.rclip  <= '0;
        out_q.cost   <= '0;
        out_q.prefer <= '0;
      end else begin
        out_q.invn   <= invn_q[ST_OUT-1];
        out_q.lsh    <= lsh_q[ST_OUT-1];
        out_q.rclip  <= rclip_q[ST_OUT-1];
        out_q.cost   <= cost_flat;
        out_q.prefer <= prefer_flat;
      end
      out_q.la <= la_q[ST_OUT-1];
    end
  end

  assign rotate_dispatch_valid = valid_q[ST_OUT];
  assign rotate_dispatch_re = out_q;

endmodule
