// Selection of the next child of a level, with column and row skipping.
module hsd_engine_enum
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 2: the level's lists and flags
    input logic                       engine_enum_valid_s2,
    input logic                       engine_enum_soft_s2,
    input logic        [         3:0] engine_enum_qm_s2,
    input dist_t       [SIDE_MAX-1:0] engine_enum_az_s2,
    input dist_t       [SIDE_MAX-1:0] engine_enum_bz_s2,
    input index_t      [SIDE_MAX-1:0] engine_enum_zi_s2,
    input index_t      [SIDE_MAX-1:0] engine_enum_zq_s2,
    input enum_state_t                engine_enum_state_s2,
    input dcost_t      [SIDE_MAX-1:0] engine_enum_ci_s2,
    input dcost_t      [SIDE_MAX-1:0] engine_enum_cq_s2,
    input dcost_t      [SIDE_MAX-1:0] engine_enum_cq_low_s2,
    input logic                       engine_enum_start_s2,   // first selection of a soft level
    input index_t                     engine_enum_ex_i_s2,    // symbol of the first descent
    input index_t                     engine_enum_ex_q_s2,

    // Stage 3: thresholds less the partial distance above the level
    input dist_t [LEVEL_BITS-1:0] engine_enum_rel_bit_s3,   // lam of each bit of the level
    input dist_t [           1:0] engine_enum_rel_clip_s3,  // radius of each dimension
    input dist_t                  engine_enum_rel_base_s3,
    input logic  [LEVEL_BITS-1:0] engine_enum_ml_bits_s3,

    // Stage 4: the selection and its partial distance
    input dist_t engine_enum_above_s4,
    output pick_t enum_engine_pick_s4,
    output dist_t enum_engine_ped_s4,
    output logic enum_engine_exists_s4,
    output logic [SIDE_MAX-1:0] enum_engine_col_valid_s4,
    output logic [SIDE_MAX-1:0] enum_engine_row_valid_s4,
    output enum_state_t enum_engine_start_s4  // state that a first selection starts from
);

  // STAGE 2: the minimum of every column and row
  dist_t [CANDS-1:0] inc_s2, bound_s2;
  scost_t [CANDS-1:0] cost_s2;
  enum_state_t state_s2;

  // First row of column i not given out, past the excluded symbol. The
  // functions read only the counts and the excluded symbol of the state.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic count_t col_head(input enum_state_t state, input int i);
    count_t head;
    head = state.count[i];
    if (state.ex_valid && state.ex_col == index_t'(i) && head == count_t'(state.ex_row)) begin
      head = head + 1'b1;
    end
    return head;
  endfunction

  // Columns that still hold row j, the excluded symbol left out
  function automatic logic [SIDE_MAX-1:0] row_holds(input enum_state_t state, input int top,
                                                    input int j);
    logic [SIDE_MAX-1:0] holds;
    for (int i = 0; i < int'(SIDE_MAX); i++) begin
      holds[i] = i <= top && state.count[i] <= count_t'(j)
          && !(state.ex_valid && state.ex_col == index_t'(i) && state.ex_row == index_t'(j));
    end
    return holds;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // First column that still holds row j, with a found bit on top
  function automatic logic [AMP_INDEX_W:0] first_col(input logic [SIDE_MAX-1:0] holds);
    logic [AMP_INDEX_W:0] found;
    found = '0;
    for (int i = int'(SIDE_MAX) - 1; i >= 0; i--) begin
      if (holds[i]) found = {1'b1, index_t'(i)};
    end
    return found;
  endfunction

  function automatic dcost_t masked_min(input dcost_t [SIDE_MAX-1:0] value,
                                        input logic [SIDE_MAX-1:0] mask);
    dcost_t [SIDE_MAX-1:0] low;
    for (int i = 0; i < int'(SIDE_MAX); i++) begin
      low[i] = mask[i] ? value[i] : '1;
    end
    for (int width = int'(SIDE_MAX) / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        low[i] = (low[i+width] < low[i]) ? low[i+width] : low[i];
      end
    end
    return low[0];
  endfunction

  // The first selection of a soft level starts with every count at 0 and
  // takes the first descent's symbol out in place of the slice.
  always_comb begin
    int top;
    top = side_top(engine_enum_qm_s2);
    state_s2 = engine_enum_state_s2;
    if (engine_enum_start_s2) begin
      state_s2 = fresh_level();
      state_s2.count[0] = '0;
      state_s2.ex_valid = 1'b1;
      for (int p = int'(SIDE_MAX) - 1; p >= 0; p--) begin
        if (p <= top && engine_enum_zi_s2[p] == engine_enum_ex_i_s2) state_s2.ex_col = index_t'(p);
        if (p <= top && engine_enum_zq_s2[p] == engine_enum_ex_q_s2) state_s2.ex_row = index_t'(p);
      end
    end
  end

  always_comb begin
    int top;
    top = side_top(engine_enum_qm_s2);
    for (int i = 0; i < int'(SIDE_MAX); i++) begin
      index_t row;
      row = index_t'(col_head(state_s2, i));
      inc_s2[i] = add_sat(engine_enum_az_s2[i], engine_enum_bz_s2[row]);
      cost_s2[i] = scost_t'(engine_enum_ci_s2[i]) + scost_t'(engine_enum_cq_s2[row]);
      bound_s2[i] = add_cost_sat(
          inc_s2[i], scost_t'(engine_enum_ci_s2[i]) + scost_t'(engine_enum_cq_low_s2[row]));
    end
    for (int j = 0; j < int'(SIDE_MAX); j++) begin
      logic [SIDE_MAX-1:0] holds;
      index_t col;
      holds = row_holds(state_s2, top, j);
      // A row without a column left is not live, whatever its sum
      /* verilator lint_off WIDTHTRUNC */
      col = index_t'(first_col(holds));
      /* verilator lint_on WIDTHTRUNC */
      inc_s2[SIDE_MAX+j] = add_sat(engine_enum_az_s2[col], engine_enum_bz_s2[j]);
      cost_s2[SIDE_MAX+j] = scost_t'(engine_enum_ci_s2[col]) + scost_t'(engine_enum_cq_s2[j]);
      bound_s2[SIDE_MAX+j] = add_cost_sat(
        inc_s2[SIDE_MAX+j],
        scost_t'(engine_enum_cq_s2[j]) + scost_t'(masked_min(
          engine_enum_ci_s2, holds))
      );
    end
  end

  logic valid_s3, soft_s3;
  logic [3:0] qm_s3;
  dist_t [CANDS-1:0] inc_s3, bound_s3;
  scost_t [CANDS-1:0] cost_s3;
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
      soft_s3 <= engine_enum_soft_s2;
      inc_s3 <= inc_s2;
      bound_s3 <= bound_s2;
      cost_s3 <= cost_s2;
      state_s3 <= state_s2;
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
      count_t head;
      index_t row;
      head = col_head(state_s3, i);
      row = head[AMP_INDEX_W-1:0];
      cand_s3[i].inc = inc_s3[i];
      cand_s3[i].cost = cost_s3[i];
      cand_s3[i].col = index_t'(i);
      cand_s3[i].row = row;
      cand_s3[i].amp_i = zi_s3[i];
      cand_s3[i].amp_q = zq_s3[row];
      live_s3[i] = i <= top_s3 && head <= count_t'(top_s3) && state_s3.col_valid[i];
    end
    for (int j = 0; j < int'(SIDE_MAX); j++) begin
      logic [AMP_INDEX_W:0] found;
      index_t col;
      found = first_col(row_holds(state_s3, top_s3, j));
      col = found[AMP_INDEX_W-1:0];
      cand_s3[SIDE_MAX+j].inc = inc_s3[SIDE_MAX+j];
      cand_s3[SIDE_MAX+j].cost = cost_s3[SIDE_MAX+j];
      cand_s3[SIDE_MAX+j].col = col;
      cand_s3[SIDE_MAX+j].row = index_t'(j);
      cand_s3[SIDE_MAX+j].amp_i = zi_s3[col];
      cand_s3[SIDE_MAX+j].amp_q = zq_s3[j];
      live_s3[SIDE_MAX+j] = j <= top_s3 && found[AMP_INDEX_W] && state_s3.row_valid[j];
    end
  end

  // A candidate can update through the bits of its own dimension that differ
  // from the ML bits, within that dimension's radius, or through the base. A
  // soft RE tests a lower bound of every symbol left in the column or row.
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
            ) != engine_enum_ml_bits_s3[q] && bound_s3[c] < engine_enum_rel_bit_s3[q]) begin
          any = 1'b1;
        end
      end
      own_s3[c]  = any && bound_s3[c] < engine_enum_rel_clip_s3[int'(row_side)];
      base_s3[c] = bound_s3[c] < engine_enum_rel_base_s3;
    end
    base_any_s3 = |(live_s3 & base_s3);
    own_any_s3  = |(live_s3 & own_s3);
  end

  // SMALLEST CANDIDATE
  // While some live candidate passes the base, the smallest live one is the
  // answer, so the two searches run side by side and the base decides late.
  // A soft RE tests bounds that do not follow the increments, so its search
  // takes only the candidates that keep their flags.
  pick_t [3:0] near_all_s3, near_own_s3;
  pick_t [CANDS-1:0] all_in_s3, own_in_s3;

  always_comb begin
    for (int c = 0; c < int'(CANDS); c++) begin
      all_in_s3[c] = cand_s3[c];
      all_in_s3[c].valid = live_s3[c] && (!soft_s3 || base_s3[c] || own_s3[c]);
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
  logic start_ex_valid_s4;
  index_t start_ex_col_s4, start_ex_row_s4;
  logic [SIDE_MAX-1:0] col_valid_s4, row_valid_s4;

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      near_s4 <= (base_any_s3 || soft_s3) ? near_all_s3 : near_own_s3;
      exists_s4 <= base_any_s3 || own_any_s3;
      start_ex_valid_s4 <= state_s3.ex_valid;
      start_ex_col_s4 <= state_s3.ex_col;
      start_ex_row_s4 <= state_s3.ex_row;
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
      near_ped_s4[g] = add3_sat(engine_enum_above_s4, near_s4[g].inc, dist_t'(near_s4[g].cost));
      if (final_win_s4[g]) enum_engine_ped_s4 |= near_ped_s4[g];
    end
  end

  assign enum_engine_exists_s4 = exists_s4;
  assign enum_engine_col_valid_s4 = col_valid_s4;
  assign enum_engine_row_valid_s4 = row_valid_s4;
  always_comb begin
    enum_engine_start_s4 = fresh_level();
    enum_engine_start_s4.count[0] = '0;
    enum_engine_start_s4.ex_valid = start_ex_valid_s4;
    enum_engine_start_s4.ex_col = start_ex_col_s4;
    enum_engine_start_s4.ex_row = start_ex_row_s4;
  end

endmodule
