// Column enumeration of the search levels, prepared one turn ahead of its use.
module hsd_engine_enum
  import hsd_pkg::*;
#(
    localparam int unsigned SIDE_MAX = 16,
    localparam int unsigned AMP_INDEX_W = 4,
    localparam int unsigned COUNT_W = 5,
    localparam int unsigned MULT_W = 24,
    localparam int unsigned DIFF_W = E_W + 1,
    localparam int unsigned SPAN = 2 * SIDE_MAX - 1,
    localparam int unsigned CTX_W = 2,
    localparam int unsigned LEVEL_W = 2,
    localparam int unsigned ENUM_LEVELS = MAX_LAYERS - 1
) (
    input logic clk,
    input logic rst_n,

    // Job entering stage 1
    input logic                                  engine_enum_valid_s1,
    input logic                                  engine_enum_setup_s1,
    input logic    [      CTX_W-1:0]             engine_enum_ctx_s1,
    input logic    [    LEVEL_W-1:0]             engine_enum_level_s1,
    input logic    [AMP_INDEX_W-1:0]             engine_enum_col_s1,
    input logic    [            3:0]             engine_enum_qm_s1,
    input e_cplx_t                               engine_enum_center_s1,
    input logic    [   SIDE_MAX-1:0][MULT_W-1:0] engine_enum_mult_s1,

    // Level-0 distances for the leaf, stage 3
    output logic                 enum_leaf_valid_s3,
    output dist_t [SIDE_MAX-1:0] enum_leaf_dist_i_s3,
    output dist_t [SIDE_MAX-1:0] enum_leaf_dist_q_s3,

    // Ready candidate of one level
    input  logic  [      CTX_W-1:0] engine_enum_rd_ctx,
    input  logic  [    LEVEL_W-1:0] engine_enum_rd_level,
    output logic                    enum_engine_next_valid,
    output logic  [AMP_INDEX_W-1:0] enum_engine_next_i,
    output logic  [AMP_INDEX_W-1:0] enum_engine_next_q,
    output dist_t                   enum_engine_next_inc,
    output logic  [AMP_INDEX_W-1:0] enum_engine_next_col
);

  typedef logic [SIDE_MAX-1:0][AMP_INDEX_W-1:0] index_list_t;
  typedef dist_t [SIDE_MAX-1:0] dist_list_t;
  typedef logic [SIDE_MAX-1:0][COUNT_W-1:0] count_list_t;

  // LEVEL STORAGE
  // Entry l holds level l + 1, because level 0 has no enumeration.
  dist_list_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] az_q;  // in-phase distances in zigzag order
  dist_list_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] bz_q;
  index_list_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] zi_q;  // amplitude index at each zigzag position
  index_list_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] zq_q;
  count_list_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] count_q;  // quadrature positions given per column
  logic [NUM_CTX-1:0][ENUM_LEVELS-1:0] next_valid_q;
  logic [NUM_CTX-1:0][ENUM_LEVELS-1:0][AMP_INDEX_W-1:0] next_i_q;
  logic [NUM_CTX-1:0][ENUM_LEVELS-1:0][AMP_INDEX_W-1:0] next_q_q;
  dist_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] next_inc_q;
  logic [NUM_CTX-1:0][ENUM_LEVELS-1:0][AMP_INDEX_W-1:0] next_col_q;




  // Entry of a level, read by constant index
  function automatic logic [ENUM_LEVELS-1:0] level_select(input logic [LEVEL_W-1:0] level);
    return (level == '0) ? '0 : ENUM_LEVELS'(1) << (level - 1'b1);
  endfunction

  // Position of multiple m in the sign list, clamped for pairs that never occur
  function automatic logic [4:0] span_index(input int m);
    if (m < -(int'(SIDE_MAX) - 1)) return '0;
    if (m > int'(SIDE_MAX) - 1) return 5'(SPAN - 1);
    return 5'(m + int'(SIDE_MAX) - 1);
  endfunction

  // Zigzag position of every amplitude index: the slice first, then the
  // nearer of the two sides, ties to the lower amplitude.
  function automatic index_list_t zigzag_pos(input logic [AMP_INDEX_W-1:0] slice,
                                             input logic [SPAN-1:0] above, input int unsigned top);
    index_list_t pos;
    logic [AMP_INDEX_W-1:0] count;
    logic ahead;
    logic [SPAN:0] above_pad;
    above_pad = {1'b0, above};
    for (int a = 0; a < int'(SIDE_MAX); a++) begin
      count = '0;
      for (int other = 0; other < int'(SIDE_MAX); other++) begin
        ahead = 1'b0;
        if (other != a && other <= int'(top) && a <= int'(top) && a != int'(slice)) begin
          if (other == int'(slice)) begin
            ahead = 1'b1;
          end else if (other < int'(slice) && a < int'(slice)) begin
            ahead = other > a;
          end else if (other > int'(slice) && a > int'(slice)) begin
            ahead = other < a;
          end else if (other < a) begin
            ahead = !above_pad[span_index(other+a-int'(top))];
          end else begin
            ahead = above_pad[span_index(other+a-int'(top))];
          end
        end
        count = count + AMP_INDEX_W'(ahead);
      end
      pos[a] = count;
    end
    return pos;
  endfunction

  // STAGE 3 CONTROL
  logic valid_s3, setup_s3;
  logic [CTX_W-1:0] ctx_s3;
  logic [LEVEL_W-1:0] level_s3;
  logic setup_write_s3;

  // STAGE 1
  logic [SIDE_MAX-1:0][DIFF_W-1:0] diff_i_s1, diff_q_s1;
  logic [SPAN-1:0] above_i_s1, above_q_s1;
  logic [AMP_INDEX_W-1:0] slice_i_s1, slice_q_s1;
  logic [ENUM_LEVELS-1:0] level_onehot_s1;

  hsd_engine_dim u_dim_i (
      .x           (engine_enum_center_s1.re),
      .mult        (engine_enum_mult_s1),
      .qm          (engine_enum_qm_s1),
      .dim_amp_diff(diff_i_s1),
      .dim_above   (above_i_s1),
      .dim_slice   (slice_i_s1)
  );

  hsd_engine_dim u_dim_q (
      .x           (engine_enum_center_s1.im),
      .mult        (engine_enum_mult_s1),
      .qm          (engine_enum_qm_s1),
      .dim_amp_diff(diff_q_s1),
      .dim_above   (above_q_s1),
      .dim_slice   (slice_q_s1)
  );

  always_comb begin
    level_onehot_s1 = '0;
    if (engine_enum_level_s1 != '0) begin
      level_onehot_s1[engine_enum_level_s1-1'b1] = 1'b1;
    end
  end

  // Advance operands: the level's lists, read here because the select is wide
  dist_list_t level_az_s1, level_bz_s1;
  count_list_t level_count_s1;

  always_comb begin
    level_az_s1 = '0;
    level_bz_s1 = '0;
    level_count_s1 = '0;
    for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
      if (level_onehot_s1[l]) begin
        level_az_s1 |= az_q[engine_enum_ctx_s1][l];
        level_bz_s1 |= bz_q[engine_enum_ctx_s1][l];
        level_count_s1 |= count_q[engine_enum_ctx_s1][l];
      end
    end
    level_count_s1[engine_enum_col_s1] = level_count_s1[engine_enum_col_s1] + 1'b1;
  end

  logic valid_s2, setup_s2;
  logic [CTX_W-1:0] ctx_s2;
  logic [LEVEL_W-1:0] level_s2;
  logic [3:0] qm_s2;
  dist_list_t word_i_s2, word_q_s2;  // offsets of a setup, level distances of an advance
  count_list_t count_s2;
  logic [SPAN-1:0] above_i_s2, above_q_s2;
  logic [AMP_INDEX_W-1:0] slice_i_s2, slice_q_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= engine_enum_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_enum_valid_s1) begin
      setup_s2 <= engine_enum_setup_s1;
      ctx_s2 <= engine_enum_ctx_s1;
      level_s2 <= engine_enum_level_s1;
      qm_s2 <= engine_enum_qm_s1;
    end
    if (engine_enum_valid_s1) begin
      for (int a = 0; a < int'(SIDE_MAX); a++) begin
        word_i_s2[a] <= engine_enum_setup_s1 ? D_W'(diff_i_s1[a]) : level_az_s1[a];
        word_q_s2[a] <= engine_enum_setup_s1 ? D_W'(diff_q_s1[a]) : level_bz_s1[a];
      end
    end
    if (engine_enum_valid_s1 && !engine_enum_setup_s1) begin
      count_s2 <= level_count_s1;
    end
    if (engine_enum_valid_s1 && engine_enum_setup_s1) begin
      above_i_s2 <= above_i_s1;
      above_q_s2 <= above_q_s1;
      slice_i_s2 <= slice_i_s1;
      slice_q_s2 <= slice_q_s1;
    end
  end

  // Advance: the column just given out moves down one row
  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
        if (engine_enum_valid_s1 && !engine_enum_setup_s1 && engine_enum_ctx_s1 == CTX_W'(c)
            && level_onehot_s1[l]) begin
          count_q[c][l][engine_enum_col_s1] <= count_q[c][l][engine_enum_col_s1] + 1'b1;
        end else if (setup_write_s3 && ctx_s3 == CTX_W'(c) && level_s3 == LEVEL_W'(l + 1)) begin
          count_q[c][l] <= count_list_t'(1);
        end
      end
    end
  end

  // STAGE 2
  dist_list_t dist_i_s2, dist_q_s2;
  index_list_t pos_i_s2, pos_q_s2;
  dist_list_t head_s2;
  logic [SIDE_MAX-1:0] head_valid_s2;
  int unsigned top_s2;

  assign top_s2 = side_top(qm_s2);

  for (genvar a = 0; a < SIDE_MAX; a++) begin : g_square
    hsd_engine_square u_square_i (
        .offset(word_i_s2[a][DIFF_W-1:0]),
        .metric(dist_i_s2[a])
    );

    hsd_engine_square u_square_q (
        .offset(word_q_s2[a][DIFF_W-1:0]),
        .metric(dist_q_s2[a])
    );
  end

  always_comb begin
    pos_i_s2 = zigzag_pos(slice_i_s2, above_i_s2, top_s2);
    pos_q_s2 = zigzag_pos(slice_q_s2, above_q_s2, top_s2);
  end

  // Column heads after the advance; a column is open while it has rows left
  always_comb begin
    for (int i = 0; i < int'(SIDE_MAX); i++) begin
      logic [COUNT_W-1:0] row;
      row = count_s2[i];
      head_valid_s2[i] = i <= int'(top_s2) && row <= COUNT_W'(top_s2);
      head_s2[i] = add_sat(word_i_s2[i], word_q_s2[row[AMP_INDEX_W-1:0]]);
    end
  end

  dist_list_t dist_i_s3, dist_q_s3;  // dist_i_s3 holds the heads of an advance
  logic [SIDE_MAX-1:0] head_valid_s3;
  logic [SIDE_MAX-1:0][AMP_INDEX_W:0] place_i_s3, place_q_s3;  // zigzag position, MSB off the grid

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      setup_s3 <= setup_s2;
      ctx_s3   <= ctx_s2;
      level_s3 <= level_s2;
    end
    if (valid_s2) begin
      dist_i_s3 <= setup_s2 ? dist_i_s2 : head_s2;
    end
    if (valid_s2 && setup_s2) begin
      dist_q_s3 <= dist_q_s2;
      for (int a = 0; a < int'(SIDE_MAX); a++) begin
        place_i_s3[a] <= {a > int'(top_s2), pos_i_s2[a]};
        place_q_s3[a] <= {a > int'(top_s2), pos_q_s2[a]};
      end
    end
    if (valid_s2 && !setup_s2) begin
      head_valid_s3 <= head_valid_s2;
    end
  end


  // First two rounds of the column minimum, ties to the lower column
  dist_t [3:0] best_s3;
  logic [3:0] best_valid_s3;
  logic [3:0][AMP_INDEX_W-1:0] best_col_s3;

  always_comb begin
    for (int g = 0; g < 4; g++) begin
      logic [1:0] low, high, pick;
      low = (head_valid_s3[4*g] && (!head_valid_s3[4*g+1] || dist_i_s3[4*g] <= dist_i_s3[4*g+1]))
          ? 2'd0 : 2'd1;
      high = (head_valid_s3[4*g+2]
          && (!head_valid_s3[4*g+3] || dist_i_s3[4*g+2] <= dist_i_s3[4*g+3])) ? 2'd2 : 2'd3;
      pick = (head_valid_s3[4*g+int'(low)] && (!head_valid_s3[4*g+int'(high)]
          || dist_i_s3[4*g+int'(low)] <= dist_i_s3[4*g+int'(high)])) ? low : high;
      best_s3[g] = dist_i_s3[4*g+int'(pick)];
      best_valid_s3[g] = head_valid_s3[4*g+int'(pick)];
      best_col_s3[g] = AMP_INDEX_W'(4 * g) + AMP_INDEX_W'(pick);
    end
  end

  // STAGE 3
  index_list_t zi_s3, zq_s3;
  dist_list_t az_s3, bz_s3;

  assign setup_write_s3 = valid_s3 && setup_s3 && level_s3 != '0;

  always_comb begin
    for (int p = 0; p < int'(SIDE_MAX); p++) begin
      zi_s3[p] = '0;
      zq_s3[p] = '0;
      az_s3[p] = '0;
      bz_s3[p] = '0;
      for (int a = 0; a < int'(SIDE_MAX); a++) begin
        if (place_i_s3[a] == (AMP_INDEX_W + 1)'(p)) begin
          zi_s3[p] |= AMP_INDEX_W'(a);
          az_s3[p] |= dist_i_s3[a];
        end
        if (place_q_s3[a] == (AMP_INDEX_W + 1)'(p)) begin
          zq_s3[p] |= AMP_INDEX_W'(a);
          bz_s3[p] |= dist_q_s3[a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
        if (setup_write_s3 && ctx_s3 == CTX_W'(c) && level_s3 == LEVEL_W'(l + 1)) begin
          az_q[c][l] <= az_s3;
          bz_q[c][l] <= bz_s3;
          zi_q[c][l] <= zi_s3;
          zq_q[c][l] <= zq_s3;
        end
      end
    end
  end

  assign enum_leaf_valid_s3  = valid_s3 && setup_s3 && level_s3 == '0;
  assign enum_leaf_dist_i_s3 = dist_i_s3;
  assign enum_leaf_dist_q_s3 = dist_q_s3;

  // Second child of a new level: column 0 row 1 against column 1 row 0
  logic valid_s4, setup_s4;
  logic [  CTX_W-1:0] ctx_s4;
  logic [LEVEL_W-1:0] level_s4;
  dist_t first_az_s4, second_az_s4, first_bz_s4, second_bz_s4;
  dist_t first_head_s4, second_head_s4;
  logic [AMP_INDEX_W-1:0] first_i_s4, first_q_s4, second_i_s4, second_q_s4;
  dist_t [3:0] best_s4;
  logic [3:0] best_valid_s4;
  logic [3:0][AMP_INDEX_W-1:0] best_col_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= 1'b0;
    end else begin
      valid_s4 <= valid_s3 && level_s3 != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      setup_s4 <= setup_s3;
      ctx_s4   <= ctx_s3;
      level_s4 <= level_s3;
    end
    if (setup_write_s3) begin
      first_az_s4  <= az_s3[0];
      second_az_s4 <= az_s3[1];
      first_bz_s4  <= bz_s3[0];
      second_bz_s4 <= bz_s3[1];
      first_i_s4   <= zi_s3[0];
      first_q_s4   <= zq_s3[1];
      second_i_s4  <= zi_s3[1];
      second_q_s4  <= zq_s3[0];
    end
    if (valid_s3 && !setup_s3) begin
      best_s4 <= best_s3;
      best_valid_s4 <= best_valid_s3;
      best_col_s4 <= best_col_s3;
    end
  end

  // STAGE 4
  assign first_head_s4  = add_sat(first_az_s4, second_bz_s4);
  assign second_head_s4 = add_sat(second_az_s4, first_bz_s4);

  logic  next_valid_s4;
  dist_t next_inc_s4;
  logic [AMP_INDEX_W-1:0] next_col_s4, next_i_s4, next_q_s4;
  index_list_t level_zi_s4, level_zq_s4;
  count_list_t level_count_s4;

  always_comb begin
    level_zi_s4 = '0;
    level_zq_s4 = '0;
    level_count_s4 = '0;
    for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
      if (level_select(level_s4) [l]) begin
        level_zi_s4 |= zi_q[ctx_s4][l];
        level_zq_s4 |= zq_q[ctx_s4][l];
        level_count_s4 |= count_q[ctx_s4][l];
      end
    end
  end

  always_comb begin
    logic [1:0] low, high, pick;
    low  = 2'd0;
    high = 2'd2;
    pick = 2'd0;
    if (setup_s4) begin
      next_valid_s4 = 1'b1;
      if (second_head_s4 < first_head_s4) begin
        next_inc_s4 = second_head_s4;
        next_col_s4 = AMP_INDEX_W'(1);
        next_i_s4   = second_i_s4;
        next_q_s4   = second_q_s4;
      end else begin
        next_inc_s4 = first_head_s4;
        next_col_s4 = '0;
        next_i_s4   = first_i_s4;
        next_q_s4   = first_q_s4;
      end
    end else begin
      low = (best_valid_s4[0] && (!best_valid_s4[1] || best_s4[0] <= best_s4[1])) ? 2'd0 : 2'd1;
      high = (best_valid_s4[2] && (!best_valid_s4[3] || best_s4[2] <= best_s4[3])) ? 2'd2 : 2'd3;
      pick = (best_valid_s4[low] && (!best_valid_s4[high] || best_s4[low] <= best_s4[high]))
          ? low : high;
      next_valid_s4 = best_valid_s4[pick];
      next_inc_s4 = best_s4[pick];
      next_col_s4 = best_col_s4[pick];
      next_i_s4 = level_zi_s4[next_col_s4];
      next_q_s4 = level_zq_s4[level_count_s4[next_col_s4][AMP_INDEX_W-1:0]];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
        if (valid_s4 && ctx_s4 == CTX_W'(c) && level_s4 == LEVEL_W'(l + 1)) begin
          next_valid_q[c][l] <= next_valid_s4;
          next_inc_q[c][l] <= next_inc_s4;
          next_col_q[c][l] <= next_col_s4;
          next_i_q[c][l] <= next_i_s4;
          next_q_q[c][l] <= next_q_s4;
        end
      end
    end
  end

  // READ PORT
  always_comb begin
    enum_engine_next_valid = 1'b0;
    enum_engine_next_i = '0;
    enum_engine_next_q = '0;
    enum_engine_next_inc = '0;
    enum_engine_next_col = '0;
    for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
      if (level_select(engine_enum_rd_level) [l]) begin
        enum_engine_next_valid |= next_valid_q[engine_enum_rd_ctx][l];
        enum_engine_next_i |= next_i_q[engine_enum_rd_ctx][l];
        enum_engine_next_q |= next_q_q[engine_enum_rd_ctx][l];
        enum_engine_next_inc |= next_inc_q[engine_enum_rd_ctx][l];
        enum_engine_next_col |= next_col_q[engine_enum_rd_ctx][l];
      end
    end
  end

endmodule
