// Selection of the next child of a level, with column and row skipping.
module hsd_engine_enum
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 2: the level's lists and flags
    input logic                       engine_enum_valid_s2,
    input logic        [         3:0] engine_enum_qm_s2,
    input dist_t       [SIDE_MAX-1:0] engine_enum_az_s2,
    input dist_t       [SIDE_MAX-1:0] engine_enum_bz_s2,
    input index_t      [SIDE_MAX-1:0] engine_enum_zi_s2,
    input index_t      [SIDE_MAX-1:0] engine_enum_zq_s2,
    input enum_state_t                engine_enum_state_s2,

    // Stage 3: thresholds less the partial distance above the level
    input dist_t [LEVEL_BITS-1:0] engine_enum_rel_bit_s3,   // lam of each bit of the level
    input dist_t [           1:0] engine_enum_rel_clip_s3,  // radius of each dimension
    input dist_t                  engine_enum_rel_base_s3,
    input logic  [LEVEL_BITS-1:0] engine_enum_ml_bits_s3,

    // Stage 4: the selection and its partial distance
    input  dist_t                engine_enum_above_s4,
    output pick_t                enum_engine_pick_s4,
    output dist_t                enum_engine_ped_s4,
    output logic                 enum_engine_exists_s4,
    output logic  [SIDE_MAX-1:0] enum_engine_col_valid_s4,
    output logic  [SIDE_MAX-1:0] enum_engine_row_valid_s4
);

  // STAGE 2: the minimum of every column and row
  dist_t [CANDS-1:0] inc_s2;

  // First column that has not given out row j, with a found bit on top
  function automatic logic [AMP_INDEX_W:0] first_col(input count_t [SIDE_MAX-1:0] count,
                                                     input int top, input index_t j);
    logic [AMP_INDEX_W:0] found;
    found = '0;
    for (int i = int'(SIDE_MAX) - 1; i >= 0; i--) begin
      if (i <= top && count[i] <= count_t'(j)) begin
        found = {1'b1, index_t'(i)};
      end
    end
    return found;
  endfunction

  always_comb begin
    for (int i = 0; i < int'(SIDE_MAX); i++) begin
      index_t row;
      row = engine_enum_state_s2.count[i][AMP_INDEX_W-1:0];
      inc_s2[i] = add_sat(engine_enum_az_s2[i], engine_enum_bz_s2[row]);
    end
    for (int j = 0; j < int'(SIDE_MAX); j++) begin
      index_t col;
      // A row without a column left is not live, whatever its sum
      /* verilator lint_off WIDTHTRUNC */
      col =
          index_t'(first_col(engine_enum_state_s2.count, side_top(engine_enum_qm_s2), index_t'(j)));
      /* verilator lint_on WIDTHTRUNC */
      inc_s2[SIDE_MAX+j] = add_sat(engine_enum_az_s2[col], engine_enum_bz_s2[j]);
    end
  end

  logic valid_s3;
  logic [3:0] qm_s3;
  dist_t [CANDS-1:0] inc_s3;
  enum_state_t state_s3;
  index_t [SIDE_MAX-1:0] zi_s3, zq_s3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
    end else begin
      valid_s3 <= engine_enum_valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_enum_valid_s2) begin
      qm_s3 <= engine_enum_qm_s2;
      inc_s3 <= inc_s2;
      state_s3 <= engine_enum_state_s2;
      zi_s3 <= engine_enum_zi_s2;
      zq_s3 <= engine_enum_zq_s2;
    end
  end

  // STAGE 3: tests against the thresholds
  pick_t [CANDS-1:0] cand_s3;
  logic [CANDS-1:0] live_s3, own_s3, base_s3;
  logic base_any_s3, own_any_s3;
  int top_s3;

  assign top_s3 = side_top(qm_s3);

  always_comb begin
    for (int i = 0; i < int'(SIDE_MAX); i++) begin
      index_t row;
      row = state_s3.count[i][AMP_INDEX_W-1:0];
      cand_s3[i].inc = inc_s3[i];
      cand_s3[i].col = index_t'(i);
      cand_s3[i].row = row;
      cand_s3[i].amp_i = zi_s3[i];
      cand_s3[i].amp_q = zq_s3[row];
      live_s3[i] = i <= top_s3 && state_s3.count[i] <= count_t'(top_s3) && state_s3.col_valid[i];
    end
    for (int j = 0; j < int'(SIDE_MAX); j++) begin
      logic [AMP_INDEX_W:0] found;
      index_t col;
      found = first_col(state_s3.count, top_s3, index_t'(j));
      col = found[AMP_INDEX_W-1:0];
      cand_s3[SIDE_MAX+j].inc = inc_s3[SIDE_MAX+j];
      cand_s3[SIDE_MAX+j].col = col;
      cand_s3[SIDE_MAX+j].row = index_t'(j);
      cand_s3[SIDE_MAX+j].amp_i = zi_s3[col];
      cand_s3[SIDE_MAX+j].amp_q = zq_s3[j];
      live_s3[SIDE_MAX+j] = j <= top_s3 && found[AMP_INDEX_W] && state_s3.row_valid[j];
    end
  end

  // A candidate can update through the bits of its own dimension that differ
  // from the ML bits, within that dimension's radius, or through the base.
  always_comb begin
    for (int c = 0; c < int'(CANDS); c++) begin
      logic   row_side;
      logic   any;
      index_t amp;
      row_side = c >= int'(SIDE_MAX);
      amp = row_side ? cand_s3[c].amp_q : cand_s3[c].amp_i;
      any = 1'b0;
      for (int d = 0; d < int'(DIM_BITS); d++) begin
        int q;
        q = 2 * d + int'(row_side);
        if (q < int'(qm_s3) && dim_bit(
                qm_s3, amp, d
            ) != engine_enum_ml_bits_s3[q] && cand_s3[c].inc < engine_enum_rel_bit_s3[q]) begin
          any = 1'b1;
        end
      end
      own_s3[c]  = any && cand_s3[c].inc < engine_enum_rel_clip_s3[int'(row_side)];
      base_s3[c] = cand_s3[c].inc < engine_enum_rel_base_s3;
    end
    base_any_s3 = |(live_s3 & base_s3);
    own_any_s3  = |(live_s3 & own_s3);
  end

  // SMALLEST CANDIDATE
  // While some live candidate passes the base, the smallest live one is the
  // answer, so the two searches run side by side and the base decides late.
  pick_t [3:0] near_all_s3, near_own_s3;
  pick_t [CANDS-1:0] all_in_s3, own_in_s3;

  always_comb begin
    for (int c = 0; c < int'(CANDS); c++) begin
      all_in_s3[c] = cand_s3[c];
      all_in_s3[c].valid = live_s3[c];
      own_in_s3[c] = cand_s3[c];
      own_in_s3[c].valid = live_s3[c] && own_s3[c];
    end
  end

  for (genvar g = 0; g < 4; g++) begin : g_group
    // The groups hand on only their smallest candidate
    /* verilator lint_off PINCONNECTEMPTY */
    hsd_engine_min #(
        .WAYS(8)
    ) u_min_all (
        .pick_in (all_in_s3[8*g+:8]),
        .pick_out(near_all_s3[g]),
        .pick_win()
    );

    hsd_engine_min #(
        .WAYS(8)
    ) u_min_own (
        .pick_in (own_in_s3[8*g+:8]),
        .pick_out(near_own_s3[g]),
        .pick_win()
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  pick_t [3:0] near_s4;
  logic exists_s4;
  logic [SIDE_MAX-1:0] col_valid_s4, row_valid_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      near_s4 <= base_any_s3 ? near_all_s3 : near_own_s3;
      exists_s4 <= base_any_s3 || own_any_s3;
      col_valid_s4 <= live_s3[SIDE_MAX-1:0] & (base_s3[SIDE_MAX-1:0] | own_s3[SIDE_MAX-1:0]);
      row_valid_s4 <= live_s3[CANDS-1:SIDE_MAX] & (base_s3[CANDS-1:SIDE_MAX]
          | own_s3[CANDS-1:SIDE_MAX]);
    end
  end

  // STAGE 4
  logic  [3:0] final_win_s4;
  dist_t [3:0] near_ped_s4;

  hsd_engine_min #(
      .WAYS(4)
  ) u_min_final (
      .pick_in (near_s4),
      .pick_out(enum_engine_pick_s4),
      .pick_win(final_win_s4)
  );

  // The four partial distances are formed beside the compare
  always_comb begin
    enum_engine_ped_s4 = '0;
    for (int g = 0; g < 4; g++) begin
      near_ped_s4[g] = add_sat(engine_enum_above_s4, near_s4[g].inc);
      if (final_win_s4[g]) enum_engine_ped_s4 |= near_ped_s4[g];
    end
  end

  assign enum_engine_exists_s4 = exists_s4;
  assign enum_engine_col_valid_s4 = col_valid_s4;
  assign enum_engine_row_valid_s4 = row_valid_s4;

endmodule
