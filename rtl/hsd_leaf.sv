// Leaf processor: ML and counter-hypothesis updates and the radius spheres of every context.
module hsd_leaf
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Context in stage 1, and a context that takes a new RE, one-hot by the stage that holds it
    input logic [  CTX_W-1:0] engine_leaf_ctx_s1,
    input logic [NUM_CTX-1:0] engine_leaf_load_stage,

    // Stage 2: level-0 lists of the leaf
    input logic                    engine_leaf_valid_s2,
    input dist_t  [  SIDE_MAX-1:0] engine_leaf_az_s2,
    input dist_t  [  SIDE_MAX-1:0] engine_leaf_bz_s2,
    input index_t [LEVEL_BITS-1:0] engine_leaf_flip_s2,
    input dist_t                   engine_leaf_parent_s2,  // partial distance of level 1
    input logic                    engine_leaf_soft_s2,
    input logic   [           3:0] engine_leaf_qm_s2,
    input index_t [  SIDE_MAX-1:0] engine_leaf_zi_s2,
    input index_t [  SIDE_MAX-1:0] engine_leaf_zq_s2,

    // Stage 3: leaf of a soft RE, chosen on the full costs
    output index_t leaf_engine_soft_i_s3,
    output index_t leaf_engine_soft_q_s3,
    output dist_t  leaf_engine_soft_dist_s3,

    // Stage 3: the leaf, applied when it passes
    input logic              engine_leaf_valid_s3,
    input logic              engine_leaf_pass_s3,
    input logic              engine_leaf_first_s3,
    input level_bits_t       engine_leaf_bits_s3,
    input dist_t             engine_leaf_dist_s3,
    input logic        [2:0] engine_leaf_layers_s3,
    input logic        [3:0] engine_leaf_qm_s3,
    input logic        [2:0] engine_leaf_mode_s3,
    input dist_t             engine_leaf_rclip_s3,

    // State of the contexts in stages 1 and 2
    output level_dist_t                   leaf_engine_lam_s1,
    output level_bits_t                   leaf_engine_ml_bits_s1,
    output dist_t                         leaf_engine_ml_dist_s1,
    output dist_t                         leaf_engine_clip_s1,     // D + RCLIP
    output dist_t       [MAX_SPHERES-1:0] leaf_engine_sphere_s1,   // D + rho
    output level_dist_t                   leaf_engine_lam_s2,
    output level_bits_t                   leaf_engine_ml_bits_s2,
    output dist_t                         leaf_engine_clip_s2,
    output dist_t       [MAX_SPHERES-1:0] leaf_engine_sphere_s2
);

  // ML point and counter distances of one context, written in stage 3
  typedef struct packed {
    level_dist_t lam;
    level_bits_t ml;
    dist_t dml;
    dist_t clip;  // D + RCLIP
  } point_t;

  localparam point_t POINT_FRESH = '{
      lam: {(MAX_LAYERS * LEVEL_BITS) {DMAX}},
      ml: '0,
      dml: DMAX,
      clip: DMAX
  };

  function automatic point_t point_at(input point_t [NUM_CTX-1:0] point,
                                      input logic [NUM_CTX-1:0] at);
    point_t picked;
    picked = '0;
    for (int entry = 0; entry < int'(NUM_CTX); entry++) begin
      if (at[entry]) picked |= point[entry];
    end
    return picked;
  endfunction

  // CONTEXT STATE
  // Each context keeps its state in place. Stage 3 writes the point and
  // stage 4 the spheres.
  point_t [NUM_CTX-1:0] point_q;
  dist_t [NUM_CTX-1:0][MAX_SPHERES-1:0] sphere_q;
  logic [NUM_CTX-1:0][MAX_SPHERES-1:0] sphere_set_q, armed_q;

  // CONTEXTS BY STAGE
  logic [NUM_CTX-1:0] load_ctx;  // one-hot by context
  logic [NUM_CTX-1:0] at_s3_q, at_s4_q;  // one-hot context in stages 3 and 4
  logic load_next;

  always_comb begin
    load_ctx = '0;
    for (int s = 0; s < int'(NUM_CTX); s++) begin
      if (engine_leaf_load_stage[s]) begin
        load_ctx[engine_leaf_ctx_s1-CTX_W'(s)] = 1'b1;
      end
    end
  end

  // Stage 4 holds the context of the next stage 1
  assign load_next = engine_leaf_load_stage[NUM_CTX-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      at_s3_q <= '0;
      at_s4_q <= '0;
    end else begin
      at_s3_q <= NUM_CTX'(1) << (engine_leaf_ctx_s1 - CTX_W'(1));
      at_s4_q <= at_s3_q;
    end
  end

  // STAGE 2: counter-symbol distances of the level-0 bits
  // Bits past Qm are formed as well and never read, because stage 3 takes
  // only the RE's own bits.
  dist_t [LEVEL_BITS-1:0] counter_s2;

  always_comb begin
    for (int q = 0; q < int'(LEVEL_BITS); q++) begin
      index_t flip;
      flip = engine_leaf_flip_s2[q];
      if (q % 2 == 0) begin
        counter_s2[q] =
            add3_sat(engine_leaf_parent_s2, engine_leaf_az_s2[flip], engine_leaf_bz_s2[0]);
      end else begin
        counter_s2[q] =
            add3_sat(engine_leaf_parent_s2, engine_leaf_az_s2[0], engine_leaf_bz_s2[flip]);
      end
    end
  end

  // SOFT LEAF
  // The level-0 lists of a soft RE hold A(t) + cI(t) and B(u) + cQ(u). Each
  // dimension takes the amplitude of smallest full cost, ties to the earlier
  // zigzag position. The leaf lies in the half of a bit with the smaller
  // minimum, so the larger minimum of the two halves is the counter-symbol's
  // and no decode of the leaf waits on the minimum.
  function automatic dist_t sum_sat(input dist_t parent, input dist_t a, input dist_t b);
    return add3_sat(parent, a, b);
  endfunction

  // Smallest of the masked positions and its position, ties to the lower one
  function automatic logic [AMP_INDEX_W+D_W-1:0] tree_min(input dist_t [SIDE_MAX-1:0] value,
                                                          input logic [SIDE_MAX-1:0] mask);
    dist_t  [SIDE_MAX-1:0] low;
    index_t [SIDE_MAX-1:0] at;
    for (int p = 0; p < int'(SIDE_MAX); p++) begin
      low[p] = mask[p] ? value[p] : DMAX;
      at[p]  = index_t'(p);
    end
    for (int width = int'(SIDE_MAX) / 2; width >= 1; width = width / 2) begin
      for (int p = 0; p < width; p++) begin
        if (low[2*p+1] < low[2*p]) begin
          low[p] = low[2*p+1];
          at[p]  = at[2*p+1];
        end else begin
          low[p] = low[2*p];
          at[p]  = at[2*p];
        end
      end
    end
    return {at[0], low[0]};
  endfunction

  index_t [1:0] best_s2;
  dist_t [1:0] least_s2;  // smallest full cost of each dimension
  dist_t [1:0][DIM_BITS-1:0] flip_low_s2;  // smallest full cost with the bit flipped
  dist_t [LEVEL_BITS-1:0] soft_counter_s2;

  always_comb begin
    int top;
    logic [SIDE_MAX-1:0] on;
    dist_t [1:0][SIDE_MAX-1:0] full;
    top = side_top(engine_leaf_qm_s2);
    full[0] = engine_leaf_az_s2;
    full[1] = engine_leaf_bz_s2;
    for (int p = 0; p < int'(SIDE_MAX); p++) begin
      on[p] = p <= top;
    end
    for (int dim = 0; dim < 2; dim++) begin
      logic [AMP_INDEX_W+D_W-1:0] found;
      dist_t zero_low, one_low;
      found = tree_min(full[dim], on);
      best_s2[dim] = found[AMP_INDEX_W+D_W-1:D_W];
      least_s2[dim] = found[D_W-1:0];
      for (int d = 0; d < int'(DIM_BITS); d++) begin
        logic [SIDE_MAX-1:0] ones;
        for (int p = 0; p < int'(SIDE_MAX); p++) begin
          ones[p] = dim_bit(engine_leaf_qm_s2,
                            (dim == 0) ? engine_leaf_zi_s2[p] : engine_leaf_zq_s2[p], d);
        end
        found = tree_min(full[dim], on & ~ones);
        zero_low = found[D_W-1:0];
        found = tree_min(full[dim], on & ones);
        one_low = found[D_W-1:0];
        flip_low_s2[dim][d] = (one_low > zero_low) ? one_low : zero_low;
      end
    end
  end

  always_comb begin
    for (int q = 0; q < int'(LEVEL_BITS); q++) begin
      if (q % 2 == 0) begin
        soft_counter_s2[q] = sum_sat(engine_leaf_parent_s2, flip_low_s2[0][q/2], least_s2[1]);
      end else begin
        soft_counter_s2[q] = sum_sat(engine_leaf_parent_s2, least_s2[0], flip_low_s2[1][q/2]);
      end
    end
  end

  dist_t [LEVEL_BITS-1:0] counter_s3;

  always_ff @(posedge clk) begin
    if (engine_leaf_valid_s2) begin
      counter_s3 <= engine_leaf_soft_s2 ? soft_counter_s2 : counter_s2;
      leaf_engine_soft_i_s3 <= engine_leaf_zi_s2[best_s2[0]];
      leaf_engine_soft_q_s3 <= engine_leaf_zq_s2[best_s2[1]];
      leaf_engine_soft_dist_s3 <= sum_sat(engine_leaf_parent_s2, least_s2[0], least_s2[1]);
    end
  end

  // STAGE 3: ML point and counter distances
  level_dist_t lam_s3, lam_new_s3;
  level_bits_t ml_s3, ml_new_s3, valid_s3, differs_s3, down_s3;
  dist_t dml_s3, leaf_s3;
  logic new_ml_s3, commit_s3;

  assign commit_s3 = engine_leaf_valid_s3 && engine_leaf_pass_s3;
  assign leaf_s3   = engine_leaf_dist_s3;

  // The clip of stage 3 is only written
  /* verilator lint_off UNUSEDSIGNAL */
  point_t point_s3;
  /* verilator lint_on UNUSEDSIGNAL */

  assign point_s3 = point_at(point_q, at_s3_q);
  assign lam_s3 = point_s3.lam;
  assign ml_s3 = point_s3.ml;
  assign dml_s3 = point_s3.dml;

  // The first leaf of an RE is its ML point even at DMAX
  assign new_ml_s3 = engine_leaf_first_s3 || leaf_s3 < dml_s3;

  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        dist_t lam, start;
        logic flipped;
        lam = lam_s3[k][q];
        valid_s3[k][q] = k < int'(engine_leaf_layers_s3) && q < int'(engine_leaf_qm_s3);
        flipped = engine_leaf_bits_s3[k][q] != ml_s3[k][q];
        differs_s3[k][q] = valid_s3[k][q] && flipped;
        start = (new_ml_s3 && flipped) ? dml_s3 : lam;
        lam_new_s3[k][q] = lam;
        down_s3[k][q] = 1'b0;
        if (valid_s3[k][q]) begin
          if (new_ml_s3) begin
            lam_new_s3[k][q] = (k == 0) ? dist_min(start, counter_s3[q]) : start;
          end else if (flipped) begin
            down_s3[k][q] = leaf_s3 < lam;
            lam_new_s3[k][q] = dist_min(lam, leaf_s3);
          end else if (k == 0) begin
            down_s3[k][q] = counter_s3[q] < lam;
            lam_new_s3[k][q] = dist_min(lam, counter_s3[q]);
          end
        end
        ml_new_s3[k][q] = (new_ml_s3 && valid_s3[k][q]) ? engine_leaf_bits_s3[k][q] : ml_s3[k][q];
      end
    end
  end

  // Radius evidence per group of one level and one dimension
  logic [GROUPS-1:0] group_differs_s3, group_leaf_down_s3;
  logic  [1:0] counter_down_s3;
  dist_t [1:0] counter_low_s3;

  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int dim = 0; dim < 2; dim++) begin
        group_differs_s3[2*k+dim]   = 1'b0;
        group_leaf_down_s3[2*k+dim] = 1'b0;
        for (int d = 0; d < int'(DIM_BITS); d++) begin
          group_differs_s3[2*k+dim] |= differs_s3[k][2*d+dim];
          group_leaf_down_s3[2*k+dim] |= differs_s3[k][2*d+dim] && down_s3[k][2*d+dim];
        end
      end
    end
    for (int dim = 0; dim < 2; dim++) begin
      counter_down_s3[dim] = 1'b0;
      counter_low_s3[dim]  = DMAX;
      for (int d = 0; d < int'(DIM_BITS); d++) begin
        if (valid_s3[0][2*d+dim] && !differs_s3[0][2*d+dim] && down_s3[0][2*d+dim]) begin
          counter_down_s3[dim] = 1'b1;
          counter_low_s3[dim]  = dist_min(counter_low_s3[dim], counter_s3[2*d+dim]);
        end
      end
    end
  end

  // STAGE 4: radius update
  logic radius_s4, first_s4, new_ml_s4;
  logic [2:0] mode_s4;
  dist_t leaf_s4, dml_old_s4;
  logic [GROUPS-1:0] group_differs_s4, group_leaf_down_s4;
  logic  [1:0] counter_down_s4;
  dist_t [1:0] counter_low_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      radius_s4 <= 1'b0;
    end else begin
      radius_s4 <= commit_s3 && engine_leaf_mode_s3 > RADIUS_FIXED;
    end
  end

  always_ff @(posedge clk) begin
    if (commit_s3) begin
      first_s4 <= engine_leaf_first_s3;
      new_ml_s4 <= new_ml_s3;
      mode_s4 <= engine_leaf_mode_s3;
      leaf_s4 <= leaf_s3;
      dml_old_s4 <= dml_s3;
      group_differs_s4 <= group_differs_s3;
      group_leaf_down_s4 <= group_leaf_down_s3;
      counter_down_s4 <= counter_down_s3;
      counter_low_s4 <= counter_low_s3;
    end
  end

  logic [MAX_SPHERES-1:0] sphere_differs_s4, sphere_leaf_down_s4, sphere_counter_down_s4;
  dist_t [MAX_SPHERES-1:0] sphere_counter_low_s4;
  dist_t [MAX_SPHERES-1:0] sphere_s4;
  logic [MAX_SPHERES-1:0] sphere_set_s4, armed_s4;

  always_comb begin
    sphere_s4 = '0;
    sphere_set_s4 = '0;
    armed_s4 = '0;
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (at_s4_q[c]) begin
        sphere_s4 |= sphere_q[c];
        sphere_set_s4 |= sphere_set_q[c];
        armed_s4 |= armed_q[c];
      end
    end
  end

  // Groups into spheres
  always_comb begin
    sphere_differs_s4 = '0;
    sphere_leaf_down_s4 = '0;
    sphere_counter_down_s4 = '0;
    sphere_counter_low_s4 = {MAX_SPHERES{DMAX}};
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int dim = 0; dim < 2; dim++) begin
        logic [2:0] s;
        s = sphere_of(mode_s4, k, dim);
        sphere_differs_s4[s] |= group_differs_s4[2*k+dim];
        sphere_leaf_down_s4[s] |= group_leaf_down_s4[2*k+dim];
        if (k == 0) begin
          sphere_counter_down_s4[s] |= counter_down_s4[dim];
          sphere_counter_low_s4[s] = dist_min(sphere_counter_low_s4[s], counter_low_s4[dim]);
        end
      end
    end
  end

  dist_t [MAX_SPHERES-1:0] sphere_new_s4, sphere_bound_s4, shifted_s4;

  // A set sphere follows a new ML point, D + rho less the old D plus the new
  // one. The sum is formed here in one carry chain, because a difference of
  // the distances in stage 3 would follow the context select there.
  always_comb begin
    for (int s = 0; s < int'(MAX_SPHERES); s++) begin
      shifted_s4[s] = dist_t'({1'b0, sphere_s4[s]} + {1'b0, leaf_s4} - {1'b0, dml_old_s4});
    end
  end

  logic [MAX_SPHERES-1:0] sphere_set_new_s4, armed_new_s4;

  // A leaf that lowers a counter distance of an armed sphere is that
  // sphere's counter-Babai point. Its smallest lowered distance is a differing
  // bit's leaf distance when there is one, because a counter-symbol distance
  // is never below its leaf's. A bound at the ML distance is a tie and leaves
  // the sphere armed, because a zero radius would clip its LLRs to zero.
  always_comb begin
    logic scheme2;
    scheme2 = mode_s4[0];
    for (int s = 0; s < int'(MAX_SPHERES); s++) begin
      sphere_bound_s4[s] = sphere_leaf_down_s4[s] ? leaf_s4 : sphere_counter_low_s4[s];
      sphere_new_s4[s] = sphere_s4[s];
      sphere_set_new_s4[s] = sphere_set_s4[s];
      armed_new_s4[s] = armed_s4[s];
      if (first_s4) begin
        armed_new_s4[s] = 1'b1;
      end else if (new_ml_s4) begin
        if (sphere_differs_s4[s]) begin
          sphere_new_s4[s] = dml_old_s4;
          sphere_set_new_s4[s] = 1'b1;
          armed_new_s4[s] = 1'b0;
        end else begin
          sphere_new_s4[s] = sphere_set_s4[s] ? shifted_s4[s] : DMAX;
          if (scheme2) armed_new_s4[s] = 1'b1;
        end
      end else if (armed_s4[s]
                   && (sphere_leaf_down_s4[s] || sphere_counter_down_s4[s])
                   && sphere_bound_s4[s] > dml_old_s4) begin
        sphere_new_s4[s] = sphere_bound_s4[s];
        sphere_set_new_s4[s] = 1'b1;
        armed_new_s4[s] = 1'b0;
      end
    end
  end

  // STATE UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sphere_set_q <= '0;
      armed_q <= '0;
    end else begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (load_ctx[c]) begin
          sphere_set_q[c] <= '0;
          armed_q[c] <= '0;
        end else if (radius_s4 && at_s4_q[c]) begin
          sphere_set_q[c] <= sphere_set_new_s4;
          armed_q[c] <= armed_new_s4;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (load_ctx[c]) begin
        point_q[c]  <= POINT_FRESH;
        sphere_q[c] <= {MAX_SPHERES{DMAX}};
      end else begin
        if (commit_s3 && at_s3_q[c]) begin
          point_q[c].lam <= lam_new_s3;
          point_q[c].ml  <= ml_new_s3;
          if (new_ml_s3) begin
            point_q[c].dml  <= leaf_s3;
            point_q[c].clip <= add_sat(leaf_s3, engine_leaf_rclip_s3);
          end
        end
        if (radius_s4 && at_s4_q[c]) begin
          sphere_q[c] <= sphere_new_s4;
        end
      end
    end
  end

  // STAGE 1 AND 2 VIEWS
  // The context of the next stage 1 is read a cycle ahead, with the spheres
  // that its stage 4 writes and the reset of a load, so that the bound unit
  // reads both views straight from registers.
  point_t point_s1;
  level_dist_t lam_s2;
  level_bits_t ml_s2;
  dist_t clip_s2;
  dist_t [MAX_SPHERES-1:0] sphere_s1, sphere_s2;

  always_ff @(posedge clk) begin
    if (load_next) begin
      point_s1  <= POINT_FRESH;
      sphere_s1 <= {MAX_SPHERES{DMAX}};
    end else begin
      point_s1  <= point_at(point_q, at_s4_q);
      sphere_s1 <= radius_s4 ? sphere_new_s4 : sphere_s4;
    end
    lam_s2 <= point_s1.lam;
    ml_s2 <= point_s1.ml;
    clip_s2 <= point_s1.clip;
    sphere_s2 <= sphere_s1;
  end

  assign leaf_engine_lam_s1 = point_s1.lam;
  assign leaf_engine_ml_bits_s1 = point_s1.ml;
  assign leaf_engine_ml_dist_s1 = point_s1.dml;
  assign leaf_engine_clip_s1 = point_s1.clip;
  assign leaf_engine_sphere_s1 = sphere_s1;
  assign leaf_engine_lam_s2 = lam_s2;
  assign leaf_engine_ml_bits_s2 = ml_s2;
  assign leaf_engine_clip_s2 = clip_s2;
  assign leaf_engine_sphere_s2 = sphere_s2;

endmodule
