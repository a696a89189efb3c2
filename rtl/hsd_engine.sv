// Depth-first search engine, four contexts on a four-stage node pipeline.
module hsd_engine
  import hsd_pkg::*;
#(
    localparam int unsigned SIDE_MAX = 16,
    localparam int unsigned AMP_INDEX_W = 4,
    localparam int unsigned MULT_W = 24,
    localparam int unsigned DIFF_W = E_W + 1,
    localparam int unsigned SPAN = 2 * SIDE_MAX - 1,
    localparam int unsigned CTX_W = 2,
    localparam int unsigned LEVEL_W = 2,
    localparam int unsigned LEVEL_BITS = 8,
    localparam int unsigned ODD_MULTS = 7,  // r times 3, 5, ..., 15
    localparam int unsigned TERMS = MAX_LAYERS - 1  // interference terms of one row
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      dispatch_engine_load_valid,
    input  eng_load_t dispatch_engine_load,
    output logic      engine_dispatch_ready,
    output logic      engine_dispatch_topup_req,
    output topup_t    engine_dispatch_topup_need,
    input  logic      dispatch_engine_topup_valid,
    input  topup_t    dispatch_engine_topup_nodes,
    input  logic      ingest_cap_valid,
    input  budget_t   ingest_cap,
    input  time_t     ingest_now,
    output logic      engine_llr_valid,
    input  logic      llr_engine_ready,
    output eng_done_t engine_llr_done
);

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_INIT,
    CTX_RUN,
    CTX_FINISH
  } ctx_mode_e;

  typedef logic [MAX_LAYERS-1:0][LEVEL_BITS-1:0] level_bits_t;
  typedef dist_t [MAX_LAYERS-1:0][LEVEL_BITS-1:0] level_dist_t;
  typedef logic [SIDE_MAX-1:0][MULT_W-1:0] mult_list_t;

  // Per-RE data kept for the whole search
  typedef struct packed {
    re_tag_t tag;
    order_t order;
    logic [MAX_LAYERS-1:0] zdiag;
    yh_cplx_t [MAX_LAYERS-1:0] yh;
    r_mat_t r;
    logic [INVN_W-1:0] invn;
    logic signed [LSH_W-1:0] lsh;
    dist_t rclip;
    nodes_t grant;
  } ctx_re_t;


  function automatic amp_t amp_of_index(input logic [AMP_INDEX_W-1:0] index, input logic [3:0] qm);
    return amp_t'(2 * int'(index) - int'(side_top(qm)));
  endfunction

  // The offset of an odd amplitude is even and below 32.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [AMP_INDEX_W-1:0] index_of_amp(input amp_t amp, input logic [3:0] qm);
    logic [AMP_W:0] offset;
    offset = (AMP_W + 1)'(amp) + (AMP_W + 1)'(side_top(qm));
    return offset[AMP_INDEX_W:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // NR Gray label bits of one symbol, coded bit q of the level at position q
  function automatic logic [LEVEL_BITS-1:0] symbol_bits(input logic [AMP_INDEX_W-1:0] index_i,
                                                        input logic [AMP_INDEX_W-1:0] index_q,
                                                        input logic [3:0] qm);
    logic [15:0][3:0] table16;
    logic [ 7:0][3:0] table8;
    logic [ 3:0][3:0] table4;
    logic [3:0] label_i, label_q;
    logic [LEVEL_BITS-1:0] bits;
    table16 = {
      4'd7,
      4'd6,
      4'd4,
      4'd5,
      4'd1,
      4'd0,
      4'd2,
      4'd3,
      4'd11,
      4'd10,
      4'd8,
      4'd9,
      4'd13,
      4'd12,
      4'd14,
      4'd15
    };
    table8 = {4'd3, 4'd2, 4'd0, 4'd1, 4'd5, 4'd4, 4'd6, 4'd7};
    table4 = {4'd1, 4'd0, 4'd2, 4'd3};
    case (qm)
      4'd2: begin
        label_i = {3'b0, index_i == '0};
        label_q = {3'b0, index_q == '0};
      end
      4'd4: begin
        label_i = table4[index_i[1:0]];
        label_q = table4[index_q[1:0]];
      end
      4'd6: begin
        label_i = table8[index_i[2:0]];
        label_q = table8[index_q[2:0]];
      end
      default: begin
        label_i = table16[index_i];
        label_q = table16[index_q];
      end
    endcase
    bits = '0;
    case (qm)
      4'd2: bits[1:0] = {label_q[0], label_i[0]};
      4'd4: bits[3:0] = {label_q[0], label_i[0], label_q[1], label_i[1]};
      4'd6: begin
        bits[5:0] = {label_q[0], label_i[0], label_q[1], label_i[1], label_q[2], label_i[2]};
      end
      default: begin
        bits = {
          label_q[0],
          label_i[0],
          label_q[1],
          label_i[1],
          label_q[2],
          label_i[2],
          label_q[3],
          label_i[3]
        };
      end
    endcase
    return bits;
  endfunction

  function automatic mult_list_t mult_list(input r_part_t r,
                                           input logic [ODD_MULTS-1:0][MULT_W-1:0] odd);
    mult_list_t list;
    logic [MULT_W-1:0] one;
    one = MULT_W'(r);
    list[0] = '0;
    list[1] = one;
    for (int m = 1; m <= int'(ODD_MULTS); m++) begin
      list[2*m+1] = odd[m-1];
    end
    list[2]  = one << 1;
    list[4]  = one << 2;
    list[6]  = odd[0] << 1;
    list[8]  = one << 3;
    list[10] = odd[1] << 1;
    list[12] = odd[0] << 2;
    list[14] = odd[2] << 1;
    return list;
  endfunction




  // CONTEXT STATE
  ctx_mode_e [NUM_CTX-1:0] mode_q;
  logic [NUM_CTX-1:0] job_valid_q, job_setup_q;
  logic [NUM_CTX-1:0][LEVEL_W-1:0] job_level_q;
  logic [NUM_CTX-1:0][AMP_INDEX_W-1:0] job_col_q;
  logic [NUM_CTX-1:0][LEVEL_W-1:0] level_q;  // level of the pending node
  logic [NUM_CTX-1:0] none_q;  // pending level exhausted
  nodes_t [NUM_CTX-1:0] nodes_q;
  logic [NUM_CTX-1:0] started_q;
  logic [NUM_CTX-1:0] exh_q, capl_q, cut_q, nlim_q, done_q;
  budget_t [NUM_CTX-1:0] cap_eff_q;
  time_t [NUM_CTX-1:0] finish_by_q;

  ctx_re_t [NUM_CTX-1:0] re_q;
  logic [NUM_CTX-1:0][MAX_LAYERS-1:0][ODD_MULTS-1:0][MULT_W-1:0] odd_mult_q;
  logic [NUM_CTX-1:0][MAX_LAYERS-1:0][AMP_INDEX_W-1:0] path_i_q, path_q_q;
  dist_t [NUM_CTX-1:0][MAX_LAYERS-1:0] path_ped_q;
  level_bits_t [NUM_CTX-1:0] path_bits_q;
  e_cplx_t [NUM_CTX-1:0][MAX_LAYERS-1:0] center_q;
  logic [NUM_CTX-1:0][AMP_INDEX_W-1:0] pend_i_q, pend_q_q;
  dist_t [NUM_CTX-1:0] pend_ped_q;
  dist_t [NUM_CTX-1:0] ml_dist_q, ml_radius_q;
  level_bits_t [NUM_CTX-1:0] ml_bits_q;
  level_dist_t [NUM_CTX-1:0] lam_q;

  logic [CTX_W-1:0] slot_q;
  logic done_valid_q;
  eng_done_t done_rec_q;

  // LOAD
  logic [NUM_CTX-1:0] free;
  logic [CTX_W-1:0] load_ctx;
  logic load_take;
  // Each stage reads only the record fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  re_cfg_t load_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  budget_t load_cap;
  time_t load_finish_by;
  logic [MAX_LAYERS-1:0][AMP_INDEX_W-1:0] load_path_i, load_path_q;
  logic [MAX_LAYERS-1:0][ODD_MULTS-1:0][MULT_W-1:0] load_odd_mult;

  always_comb begin
    load_ctx = '0;
    for (int c = int'(NUM_CTX) - 1; c >= 0; c--) begin
      free[c] = mode_q[c] == CTX_FREE;
      if (free[c]) load_ctx = CTX_W'(c);
    end
  end

  assign engine_dispatch_ready = |free;
  assign load_take = dispatch_engine_load_valid && engine_dispatch_ready;
  assign load_cfg = dispatch_engine_load.rot.tag.cfg;

  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      logic [MULT_W-1:0] r;
      r = MULT_W'(dispatch_engine_load.rent.r[k][k].re);
      for (int m = 1; m <= int'(ODD_MULTS); m++) begin
        load_odd_mult[k][m-1] = r * MULT_W'(2 * m + 1);
      end
      load_path_i[k] = index_of_amp(dispatch_engine_load.rot.babai[k].i, load_cfg.qm);
      load_path_q[k] = index_of_amp(dispatch_engine_load.rot.babai[k].q, load_cfg.qm);
    end
  end

  // A broadcast in the load cycle applies to the new RE too
  always_comb begin
    load_cap = dispatch_engine_load.cap_eff;
    load_finish_by = dispatch_engine_load.finish_by;
    if (ingest_cap_valid && ingest_cap < dispatch_engine_load.cap_eff) begin
      load_cap = ingest_cap;
      load_finish_by = dispatch_engine_load.rot.tag.arrival + (time_t'(ingest_cap) << 2)
          + time_t'(FINISH_MARGIN);
    end
  end

  // STAGE 1: radius test and the center below the pending node
  logic [CTX_W-1:0] ctx1;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t re1;
  re_cfg_t cfg1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEVEL_W-1:0] level1, row1;
  logic run1, init1, finish1, cut1, turn1, flush1, job1, pass1;
  yh_cplx_t row_yh1;
  r_cplx_t [TERMS-1:0] term_r1;
  amp_t [TERMS-1:0] term_t1, term_u1;
  e_cplx_t job_center1;
  r_part_t job_diag1;
  logic [ODD_MULTS-1:0][MULT_W-1:0] job_odd_mult1;
  logic late1;
  level_bits_t valid_bits1, relevant1, below1;
  e_cplx_t center1;
  time_t   late_by1;

  assign ctx1 = slot_q;
  assign re1 = re_q[ctx1];
  assign cfg1 = re1.tag.cfg;
  assign level1 = level_q[ctx1];
  assign run1 = mode_q[ctx1] == CTX_RUN;
  assign init1 = mode_q[ctx1] == CTX_INIT;
  assign finish1 = mode_q[ctx1] == CTX_FINISH;
  assign late_by1 = ingest_now - finish_by_q[ctx1];
  assign late1 = !late_by1[TIME_W-1];

  // The first leaf is always searched, so a cut RE still has an ML point
  assign cut1 = run1 && started_q[ctx1] && !cfg1.unlimited && late1;
  assign turn1 = run1 && !cut1;
  assign flush1 = finish1 && (!done_valid_q || llr_engine_ready);
  assign job1 = (turn1 || init1) && job_valid_q[ctx1];

  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        valid_bits1[k][q] = k < int'(cfg1.layers) && q < int'(cfg1.qm);
        relevant1[k][q] = valid_bits1[k][q] && (k <= int'(level1)
            || path_bits_q[ctx1][k][q] != ml_bits_q[ctx1][k][q]);
        below1[k][q] = pend_ped_q[ctx1] < lam_q[ctx1][k][q];
      end
    end
    pass1 = !none_q[ctx1] && (!started_q[ctx1] || (|(relevant1 & below1)
        && (cfg1.radius_mode != RADIUS_FIXED || pend_ped_q[ctx1] < ml_radius_q[ctx1])));
  end

  // e of level k-1 with the pending symbol at level k
  always_comb begin
    logic signed [31:0] sum_re, sum_im;
    sum_re = 32'(row_yh1.re);
    sum_im = 32'(row_yh1.im);
    for (int j = 0; j < int'(TERMS); j++) begin
      sum_re = sum_re - 32'(term_r1[j].re) * 32'(term_t1[j]) + 32'(term_r1[j].im) * 32'(term_u1[j]);
      sum_im = sum_im - 32'(term_r1[j].re) * 32'(term_u1[j]) - 32'(term_r1[j].im) * 32'(term_t1[j]);
    end
    center1.re = e_part_t'(sum_re);
    center1.im = e_part_t'(sum_im);
  end

  assign row1 = (level1 == '0) ? '0 : level1 - 1'b1;

  // Stage 1 to 2
  logic turn2, init2, cut2, pass2;
  logic [CTX_W-1:0] ctx2;
  logic [LEVEL_W-1:0] level2;
  e_cplx_t center2;
  r_part_t row_diag2;
  logic [ODD_MULTS-1:0][MULT_W-1:0] row_odd_mult2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn2 <= 1'b0;
      init2 <= 1'b0;
      cut2  <= 1'b0;
    end else begin
      turn2 <= turn1;
      init2 <= init1;
      cut2  <= cut1;
    end
  end

  always_ff @(posedge clk) begin
    if (turn1 || init1 || cut1) begin
      ctx2 <= ctx1;
    end
    if (turn1) begin
      level2 <= level1;
      pass2 <= pass1;
      center2 <= center1;
      row_diag2 <= re1.r[row1][row1].re;
      row_odd_mult2 <= odd_mult_q[ctx1][row1];
    end
  end

  // JOB LANE
  logic [LEVEL_W-1:0] job_level1;
  logic enum_leaf_valid_s3;
  dist_t [SIDE_MAX-1:0] enum_leaf_dist_i_s3, enum_leaf_dist_q_s3;
  logic [LEVEL_W-1:0] up_level2;
  logic enum_next_valid;
  logic [AMP_INDEX_W-1:0] enum_next_i, enum_next_q, enum_next_col;
  dist_t enum_next_inc;

  assign job_level1 = job_level_q[ctx1];

  hsd_engine_enum u_enum (
      .clk(clk),
      .rst_n(rst_n),
      .engine_enum_valid_s1(job1),
      .engine_enum_setup_s1(job_setup_q[ctx1]),
      .engine_enum_ctx_s1(ctx1),
      .engine_enum_level_s1(job_level1),
      .engine_enum_col_s1(job_col_q[ctx1]),
      .engine_enum_qm_s1(cfg1.qm),
      .engine_enum_center_s1(job_center1),
      .engine_enum_mult_s1(mult_list(job_diag1, job_odd_mult1)),
      .enum_leaf_valid_s3(enum_leaf_valid_s3),
      .enum_leaf_dist_i_s3(enum_leaf_dist_i_s3),
      .enum_leaf_dist_q_s3(enum_leaf_dist_q_s3),
      .engine_enum_rd_ctx(ctx2),
      .engine_enum_rd_level(up_level2),
      .enum_engine_next_valid(enum_next_valid),
      .enum_engine_next_i(enum_next_i),
      .enum_engine_next_q(enum_next_q),
      .enum_engine_next_inc(enum_next_inc),
      .enum_engine_next_col(enum_next_col)
  );

  // STAGE 2: slice of the new level and the next child of the level above
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t re2;
  re_cfg_t cfg2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SIDE_MAX-1:0][DIFF_W-1:0] amp_diff_i2, amp_diff_q2;
  // The node lane needs only the slice, the job lane also the zigzag signs.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SPAN-1:0] above_i2, above_q2;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [AMP_INDEX_W-1:0] slice_i2, slice_q2;
  dist_t up_base2;

  assign re2 = re_q[ctx2];
  assign cfg2 = re2.tag.cfg;
  assign up_level2 = (level2 == LEVEL_W'(MAX_LAYERS - 1)) ? '0 : level2 + 1'b1;

  hsd_engine_dim u_dim_i (
      .x           (center2.re),
      .mult        (mult_list(row_diag2, row_odd_mult2)),
      .qm          (cfg2.qm),
      .dim_amp_diff(amp_diff_i2),
      .dim_above   (above_i2),
      .dim_slice   (slice_i2)
  );

  hsd_engine_dim u_dim_q (
      .x           (center2.im),
      .mult        (mult_list(row_diag2, row_odd_mult2)),
      .qm          (cfg2.qm),
      .dim_amp_diff(amp_diff_q2),
      .dim_above   (above_q2),
      .dim_slice   (slice_q2)
  );

  always_comb begin
    up_base2 = '0;
    if (int'(level2) + 2 < int'(cfg2.layers)) begin
      up_base2 = path_ped_q[ctx2][level2+2'd2];
    end
  end

  // Stage 2 to 3
  logic turn3, init3, cut3, pass3;
  logic [CTX_W-1:0] ctx3;
  logic [LEVEL_W-1:0] level3;
  e_cplx_t center3;
  logic [AMP_INDEX_W-1:0] slice_i3, slice_q3;
  logic [DIFF_W-1:0] diff_i3, diff_q3;
  logic up_valid3;
  logic [AMP_INDEX_W-1:0] up_i3, up_q3, up_col3;
  dist_t up_ped3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn3 <= 1'b0;
      init3 <= 1'b0;
      cut3  <= 1'b0;
    end else begin
      turn3 <= turn2;
      init3 <= init2;
      cut3  <= cut2;
    end
  end

  always_ff @(posedge clk) begin
    if (turn2 || init2 || cut2) begin
      ctx3 <= ctx2;
    end
    if (turn2) begin
      level3 <= level2;
      pass3 <= pass2;
      center3 <= center2;
      slice_i3 <= slice_i2;
      slice_q3 <= slice_q2;
      diff_i3 <= amp_diff_i2[slice_i2];
      diff_q3 <= amp_diff_q2[slice_q2];
      up_valid3 <= enum_next_valid;
      up_i3 <= enum_next_i;
      up_q3 <= enum_next_q;
      up_col3 <= enum_next_col;
      up_ped3 <= add_sat(up_base2, enum_next_inc);
    end
  end

  // STAGE 3: distance of the new child, leaf minima
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t re3;
  /* verilator lint_on UNUSEDSIGNAL */
  dist_t dist_i3, dist_q3;

  assign re3 = re_q[ctx3];

  hsd_engine_square u_square_i (
      .offset(diff_i3),
      .metric(dist_i3)
  );

  hsd_engine_square u_square_q (
      .offset(diff_q3),
      .metric(dist_q3)
  );

  // Stage 3 to 4
  logic turn4, init4, cut4, pass4;
  logic [CTX_W-1:0] ctx4;
  logic [LEVEL_W-1:0] level4;
  e_cplx_t center4;
  logic [AMP_INDEX_W-1:0] slice_i4, slice_q4;
  dist_t dist_i4, dist_q4;
  logic up_valid4;
  logic [AMP_INDEX_W-1:0] up_i4, up_q4, up_col4;
  dist_t up_ped4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn4 <= 1'b0;
      init4 <= 1'b0;
      cut4  <= 1'b0;
    end else begin
      turn4 <= turn3;
      init4 <= init3;
      cut4  <= cut3;
    end
  end

  always_ff @(posedge clk) begin
    if (turn3 || init3 || cut3) begin
      ctx4 <= ctx3;
    end
    if (turn3) begin
      level4 <= level3;
      pass4 <= pass3;
      center4 <= center3;
      slice_i4 <= slice_i3;
      slice_q4 <= slice_q3;
      dist_i4 <= dist_i3;
      dist_q4 <= dist_q3;
      up_valid4 <= up_valid3;
      up_i4 <= up_i3;
      up_q4 <= up_q3;
      up_col4 <= up_col3;
      up_ped4 <= up_ped3;
    end
  end

  // LEAF PROCESSOR
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t re4;
  re_cfg_t cfg4;
  /* verilator lint_on UNUSEDSIGNAL */
  level_bits_t leaf_bits4, bit_valid4;
  dist_t leaf_ml_dist4, leaf_ml_radius4;
  level_bits_t leaf_ml_bits4;
  level_dist_t leaf_lam4;

  assign re4  = re_q[ctx4];
  assign cfg4 = re4.tag.cfg;

  always_comb begin
    leaf_bits4 = path_bits_q[ctx4];
    leaf_bits4[0] = symbol_bits(pend_i_q[ctx4], pend_q_q[ctx4], cfg4.qm);
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        bit_valid4[k][q] = k < int'(cfg4.layers) && q < int'(cfg4.qm);
      end
    end
  end

  hsd_leaf u_leaf (
      .clk                     (clk),
      .engine_leaf_valid_s3    (enum_leaf_valid_s3),
      .engine_leaf_dist_i_s3   (enum_leaf_dist_i_s3),
      .engine_leaf_dist_q_s3   (enum_leaf_dist_q_s3),
      .engine_leaf_index_i_s3  (pend_i_q[ctx3]),
      .engine_leaf_index_q_s3  (pend_q_q[ctx3]),
      .engine_leaf_qm_s3       (re3.tag.cfg.qm),
      .engine_leaf_parent_s3   ((re3.tag.cfg.layers > 3'd1) ? path_ped_q[ctx3][1] : '0),
      .engine_leaf_dist_s3     (pend_ped_q[ctx3]),
      .engine_leaf_rclip_s3    (re3.rclip),
      .engine_leaf_ml_dist_s4  (ml_dist_q[ctx4]),
      .engine_leaf_ml_radius_s4(ml_radius_q[ctx4]),
      .engine_leaf_ml_bits_s4  (ml_bits_q[ctx4]),
      .engine_leaf_lam_s4      (lam_q[ctx4]),
      .engine_leaf_bits_s4     (leaf_bits4),
      .engine_leaf_bit_valid_s4(bit_valid4),
      .leaf_engine_ml_dist_s4  (leaf_ml_dist4),
      .leaf_engine_ml_radius_s4(leaf_ml_radius4),
      .leaf_engine_ml_bits_s4  (leaf_ml_bits4),
      .leaf_engine_lam_s4      (leaf_lam4)
  );

  // STAGE 4: turn rules
  logic fail4, descend4, leaf4, top4, exhausted4, limit_hit4, finish4;
  nodes_t nodes_next4, limit4;
  dist_t child_ped4;

  assign top4 = int'(level4) == int'(cfg4.layers) - 1;
  assign fail4 = turn4 && !pass4;
  assign descend4 = turn4 && pass4 && level4 != '0;
  assign leaf4 = turn4 && pass4 && level4 == '0;
  assign exhausted4 = (fail4 && top4) || (leaf4 && cfg4.layers == 3'd1);
  assign nodes_next4 = nodes_q[ctx4] + 1'b1;
  assign limit4 = cfg4.unlimited ? NODE_LIMIT : re4.grant;
  assign limit_hit4 = nodes_next4 == limit4;
  assign finish4 = turn4 && (exhausted4 || limit_hit4);
  assign child_ped4 = add3_sat(pend_ped_q[ctx4], dist_i4, dist_q4);

  // NEXT TURN OPERANDS
  // Stage 4 always holds the context that reaches stage 1 in the next cycle,
  // so that turn's operands are picked from the state as stage 4 or a load
  // writes it. This keeps the context select out of the stage-1 products.
  logic [CTX_W-1:0] ctx0;
  logic load0, busy0;
  logic [LEVEL_W-1:0] level0, job_level0, row0;
  logic [MAX_LAYERS-1:0][AMP_INDEX_W-1:0] path_i0, path_q0;
  logic [AMP_INDEX_W-1:0] pend_i0, pend_q0;
  e_cplx_t [MAX_LAYERS-1:0] center_list0;
  r_mat_t r0;
  yh_cplx_t [MAX_LAYERS-1:0] yh0;
  logic [MAX_LAYERS-1:0][ODD_MULTS-1:0][MULT_W-1:0] odd_mult0;
  logic [3:0] qm0;
  logic [2:0] layers0;
  r_cplx_t [TERMS-1:0] term_r0;
  amp_t [TERMS-1:0] term_t0, term_u0;

  assign ctx0  = slot_q + 1'b1;
  assign load0 = load_take && load_ctx == ctx0;
  assign busy0 = load0 || mode_q[ctx0] == CTX_INIT || mode_q[ctx0] == CTX_RUN;

  always_comb begin
    level0 = level_q[ctx0];
    job_level0 = job_level_q[ctx0];
    path_i0 = path_i_q[ctx0];
    path_q0 = path_q_q[ctx0];
    pend_i0 = pend_i_q[ctx0];
    pend_q0 = pend_q_q[ctx0];
    center_list0 = center_q[ctx0];
    r0 = re_q[ctx0].r;
    yh0 = re_q[ctx0].yh;
    odd_mult0 = odd_mult_q[ctx0];
    qm0 = re_q[ctx0].tag.cfg.qm;
    layers0 = re_q[ctx0].tag.cfg.layers;
    if (load0) begin
      level0 = '0;
      job_level0 = LEVEL_W'(load_cfg.layers - 3'd1);
      path_i0 = load_path_i;
      path_q0 = load_path_q;
      pend_i0 = load_path_i[0];
      pend_q0 = load_path_q[0];
      center_list0 = dispatch_engine_load.rot.e;
      r0 = dispatch_engine_load.rent.r;
      yh0 = dispatch_engine_load.rot.yh;
      odd_mult0 = load_odd_mult;
      qm0 = load_cfg.qm;
      layers0 = load_cfg.layers;
    end
    if (init4) begin
      job_level0 = job_level_q[ctx0] - 1'b1;
    end
    if (turn4) begin
      if (descend4) begin
        level0 = level4 - 1'b1;
        job_level0 = level4 - 1'b1;
        path_i0[level4] = pend_i_q[ctx0];
        path_q0[level4] = pend_q_q[ctx0];
        center_list0[level4-1'b1] = center4;
        pend_i0 = slice_i4;
        pend_q0 = slice_q4;
      end else begin
        level0 = level4 + 1'b1;
        job_level0 = level4 + 1'b1;
        pend_i0 = up_i4;
        pend_q0 = up_q4;
      end
    end
  end

  // Terms outside the row's span get zero amplitudes
  always_comb begin
    row0 = (level0 == '0) ? '0 : level0 - 1'b1;
    for (int j = 1; j < int'(MAX_LAYERS); j++) begin
      logic [AMP_INDEX_W-1:0] index_i, index_q;
      index_i = (j == int'(level0)) ? pend_i0 : path_i0[j];
      index_q = (j == int'(level0)) ? pend_q0 : path_q0[j];
      term_r0[j-1] = r0[row0][j];
      term_t0[j-1] = '0;
      term_u0[j-1] = '0;
      if (j >= int'(level0) && j < int'(layers0)) begin
        term_t0[j-1] = amp_of_index(index_i, qm0);
        term_u0[j-1] = amp_of_index(index_q, qm0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (busy0) begin
      row_yh1 <= yh0[row0];
      term_r1 <= term_r0;
      term_t1 <= term_t0;
      term_u1 <= term_u0;
      job_center1 <= center_list0[job_level0];
      job_diag1 <= r0[job_level0][job_level0].re;
      job_odd_mult1 <= odd_mult0[job_level0];
    end
  end

  // TOP-UP REQUEST
  // A context asks when its own budget is spent down to TOPUP_AHEAD nodes. A
  // trimmed grant below the average budget never asks, because the pool takes
  // back only the part of a grant above that budget.
  logic   [NUM_CTX-1:0] topup_want;
  logic   [NUM_CTX-1:0] topup_ending;
  logic   [NUM_CTX-1:0] topup_cand;
  topup_t [NUM_CTX-1:0] topup_room;
  logic                 topup_req_q;
  logic   [  CTX_W-1:0] topup_ctx_q;
  logic   [  CTX_W-1:0] topup_last_q;
  topup_t               topup_need_q;
  logic                 topup_take;
  logic                 topup_hold;
  logic                 topup_found;
  logic   [  CTX_W-1:0] topup_next_ctx;

  assign topup_take = topup_req_q && dispatch_engine_topup_valid;

  // The request is dropped in the cycle of a turn that reaches the grant, so
  // a top-up never lands on an RE that has just ended by its old grant.
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      nodes_t left;
      nodes_t room;
      left = re_q[c].grant - nodes_q[c];
      room = nodes_t'(re_q[c].tag.cfg.cap) - re_q[c].grant;
      topup_want[c] = (mode_q[c] == CTX_INIT || mode_q[c] == CTX_RUN)
          && !re_q[c].tag.cfg.unlimited && re_q[c].grant >= nodes_t'(re_q[c].tag.cfg.avg)
          && re_q[c].grant < nodes_t'(re_q[c].tag.cfg.cap) && left <= nodes_t'(TOPUP_AHEAD);
      topup_room[c] = (room > nodes_t'(TOPUP_MAX)) ? topup_t'(TOPUP_MAX) : topup_t'(room);
      topup_ending[c] = (ctx4 == CTX_W'(c) && (finish4 || cut4))
          || (turn3 && ctx3 == CTX_W'(c) && nodes_q[c] + 1'b1 == re_q[c].grant)
          || (topup_take && topup_ctx_q == CTX_W'(c));
    end
  end

  assign topup_cand = topup_want & ~topup_ending;
  assign topup_hold = topup_req_q && topup_cand[topup_ctx_q];

  always_comb begin
    topup_found = topup_hold;
    topup_next_ctx = topup_ctx_q;
    if (!topup_hold) begin
      for (int step = int'(NUM_CTX); step >= 1; step--) begin
        if (topup_cand[topup_last_q+CTX_W'(step)]) begin
          topup_found = 1'b1;
          topup_next_ctx = topup_last_q + CTX_W'(step);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topup_req_q  <= 1'b0;
      topup_ctx_q  <= '0;
      topup_last_q <= CTX_W'(NUM_CTX - 1);
      topup_need_q <= '0;
    end else begin
      topup_req_q <= topup_found;
      topup_ctx_q <= topup_next_ctx;
      if (topup_found && !topup_hold) begin
        topup_last_q <= topup_next_ctx;
        topup_need_q <= topup_room[topup_next_ctx];
      end
    end
  end

  assign engine_dispatch_topup_req  = topup_req_q;
  assign engine_dispatch_topup_need = topup_need_q;

  // CONTROL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      mode_q <= '{default: CTX_FREE};
      job_valid_q <= '0;
      job_setup_q <= '0;
      job_level_q <= '0;
      job_col_q <= '0;
      level_q <= '0;
      none_q <= '0;
      nodes_q <= '0;
      started_q <= '0;
      exh_q <= '0;
      capl_q <= '0;
      cut_q <= '0;
      nlim_q <= '0;
      done_q <= '0;
      cap_eff_q <= '0;
      finish_by_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (load_take && load_ctx == CTX_W'(c)) begin
          mode_q[c] <= (load_cfg.layers > 3'd1) ? CTX_INIT : CTX_RUN;
          job_valid_q[c] <= 1'b1;
          job_setup_q[c] <= 1'b1;
          job_level_q[c] <= LEVEL_W'(load_cfg.layers - 3'd1);
          level_q[c] <= '0;
          none_q[c] <= 1'b0;
          nodes_q[c] <= nodes_t'(load_cfg.layers) - nodes_t'(1);
          started_q[c] <= 1'b0;
          {exh_q[c], capl_q[c], cut_q[c], nlim_q[c], done_q[c]} <= '0;
          cap_eff_q[c] <= load_cap;
          finish_by_q[c] <= load_finish_by;
        end else begin
          if (ingest_cap_valid && (mode_q[c] == CTX_INIT || mode_q[c] == CTX_RUN)
              && !re_q[c].tag.cfg.unlimited && ingest_cap < cap_eff_q[c]) begin
            cap_eff_q[c] <= ingest_cap;
            finish_by_q[c] <= re_q[c].tag.arrival + (time_t'(ingest_cap) << 2)
                + time_t'(FINISH_MARGIN);
          end
          if (flush1 && ctx1 == CTX_W'(c)) begin
            mode_q[c] <= CTX_FREE;
          end
          if (init4 && ctx4 == CTX_W'(c)) begin
            job_level_q[c] <= job_level_q[c] - 1'b1;
            if (job_level_q[c] == LEVEL_W'(1)) begin
              mode_q[c] <= CTX_RUN;
            end
          end
          if (cut4 && ctx4 == CTX_W'(c)) begin
            mode_q[c] <= CTX_FINISH;
            cut_q[c]  <= 1'b1;
          end
          if (turn4 && ctx4 == CTX_W'(c)) begin
            nodes_q[c]   <= nodes_next4;
            started_q[c] <= 1'b1;
            if (descend4) begin
              level_q[c] <= level4 - 1'b1;
              none_q[c] <= 1'b0;
              job_valid_q[c] <= 1'b1;
              job_setup_q[c] <= 1'b1;
              job_level_q[c] <= level4 - 1'b1;
            end else begin
              level_q[c] <= level4 + 1'b1;
              none_q[c] <= !up_valid4;
              job_valid_q[c] <= up_valid4;
              job_setup_q[c] <= 1'b0;
              job_level_q[c] <= level4 + 1'b1;
              job_col_q[c] <= up_col4;
            end
            if (finish4) begin
              mode_q[c] <= CTX_FINISH;
              done_q[c] <= exhausted4;
              exh_q[c]  <= !exhausted4 && !cfg4.unlimited;
              capl_q[c] <= !exhausted4 && !cfg4.unlimited && re4.grant == nodes_t'(cfg4.cap);
              nlim_q[c] <= !exhausted4 && cfg4.unlimited;
            end
          end
        end
      end
    end
  end

  // DATAPATH STATE
  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (load_take && load_ctx == CTX_W'(c)) begin
        re_q[c].tag <= dispatch_engine_load.rot.tag;
        re_q[c].order <= dispatch_engine_load.rent.order;
        re_q[c].zdiag <= dispatch_engine_load.rent.zdiag;
        re_q[c].yh <= dispatch_engine_load.rot.yh;
        re_q[c].r <= dispatch_engine_load.rent.r;
        re_q[c].invn <= dispatch_engine_load.rot.invn;
        re_q[c].lsh <= dispatch_engine_load.rot.lsh;
        re_q[c].rclip <= dispatch_engine_load.rot.rclip;
        re_q[c].grant <= dispatch_engine_load.grant;
        odd_mult_q[c] <= load_odd_mult;
        path_i_q[c] <= load_path_i;
        path_q_q[c] <= load_path_q;
        for (int k = 0; k < int'(MAX_LAYERS); k++) begin
          path_ped_q[c][k] <= dispatch_engine_load.rot.ped[k];
          center_q[c][k] <= dispatch_engine_load.rot.e[k];
          path_bits_q[c][k] <= symbol_bits(load_path_i[k], load_path_q[k], load_cfg.qm);
        end
        pend_i_q[c] <= load_path_i[0];
        pend_q_q[c] <= load_path_q[0];
        pend_ped_q[c] <= dispatch_engine_load.rot.ped[0];
        ml_dist_q[c] <= DMAX;
        ml_radius_q[c] <= DMAX;
        ml_bits_q[c] <= '0;
        lam_q[c] <= {(MAX_LAYERS * LEVEL_BITS) {DMAX}};
      end else begin
        if (topup_take && topup_ctx_q == CTX_W'(c)) begin
          re_q[c].grant <= re_q[c].grant + nodes_t'(dispatch_engine_topup_nodes);
        end
        if (turn4 && ctx4 == CTX_W'(c)) begin
          if (descend4) begin
            path_i_q[c][level4] <= pend_i_q[c];
            path_q_q[c][level4] <= pend_q_q[c];
            path_ped_q[c][level4] <= pend_ped_q[c];
            path_bits_q[c][level4] <= symbol_bits(pend_i_q[c], pend_q_q[c], cfg4.qm);
            center_q[c][level4-1'b1] <= center4;
            pend_i_q[c] <= slice_i4;
            pend_q_q[c] <= slice_q4;
            pend_ped_q[c] <= child_ped4;
          end else begin
            pend_i_q[c]   <= up_i4;
            pend_q_q[c]   <= up_q4;
            pend_ped_q[c] <= up_ped4;
          end
          if (leaf4) begin
            ml_dist_q[c] <= leaf_ml_dist4;
            ml_radius_q[c] <= leaf_ml_radius4;
            ml_bits_q[c] <= leaf_ml_bits4;
            lam_q[c] <= leaf_lam4;
          end
        end
      end
    end
  end

  // COMPLETION REGISTER
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t flush_re;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MAX_BITS-1:0] flush_bits;
  dist_t [MAX_BITS-1:0] flush_lam;

  assign flush_re = re_q[ctx1];

  // Level-indexed bits are packed as k Qm + q
  always_comb begin
    flush_bits = '0;
    flush_lam  = {MAX_BITS{DMAX}};
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        case (flush_re.tag.cfg.qm)
          4'd2: begin
            if (q < 2) begin
              flush_bits[k*2+q] = ml_bits_q[ctx1][k][q];
              flush_lam[k*2+q]  = lam_q[ctx1][k][q];
            end
          end
          4'd4: begin
            if (q < 4) begin
              flush_bits[k*4+q] = ml_bits_q[ctx1][k][q];
              flush_lam[k*4+q]  = lam_q[ctx1][k][q];
            end
          end
          4'd6: begin
            if (q < 6) begin
              flush_bits[k*6+q] = ml_bits_q[ctx1][k][q];
              flush_lam[k*6+q]  = lam_q[ctx1][k][q];
            end
          end
          default: begin
            flush_bits[k*8+q] = ml_bits_q[ctx1][k][q];
            flush_lam[k*8+q]  = lam_q[ctx1][k][q];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
    end else if (flush1) begin
      done_valid_q <= 1'b1;
    end else if (llr_engine_ready) begin
      done_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (flush1) begin
      done_rec_q.tag <= flush_re.tag;
      done_rec_q.order <= flush_re.order;
      done_rec_q.zdiag <= flush_re.zdiag;
      done_rec_q.nodes <= nodes_q[ctx1];
      done_rec_q.grant <= flush_re.grant;
      done_rec_q.exh <= exh_q[ctx1];
      done_rec_q.capl <= capl_q[ctx1];
      done_rec_q.cut <= cut_q[ctx1];
      done_rec_q.nlim <= nlim_q[ctx1];
      done_rec_q.done <= done_q[ctx1];
      done_rec_q.d_ml <= ml_dist_q[ctx1];
      done_rec_q.ml_bits <= flush_bits;
      done_rec_q.lam <= flush_lam;
      done_rec_q.invn <= flush_re.invn;
      done_rec_q.lsh <= flush_re.lsh;
      done_rec_q.rclip <= flush_re.rclip;
    end
  end

  assign engine_llr_valid = done_valid_q;
  assign engine_llr_done  = done_rec_q;

endmodule
