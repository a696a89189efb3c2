// Thresholds of a turn: the base, the level's own counter distances and the pending node's test.
module hsd_engine_bound
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Stage 1
    input level_dist_t                   leaf_bound_lam_s1,
    input level_bits_t                   leaf_bound_ml_bits_s1,
    input dist_t                         leaf_bound_ml_dist_s1,      // D
    input dist_t                         leaf_bound_clip_s1,         // D + RCLIP
    input dist_t       [MAX_SPHERES-1:0] leaf_bound_sphere_s1,       // D + rho
    input logic                          engine_bound_valid_s1,
    input logic                          engine_bound_unlimited_s1,
    input budget_t                       engine_bound_avg_s1,
    input nodes_t                        engine_bound_nodes_s1,      // n at the start of the turn
    input logic        [ MAX_LAYERS-1:0] engine_bound_below_s1,      // levels wholly in the base
    input logic        [ MAX_LAYERS-1:0] engine_bound_above_s1,      // levels above the pending one
    input level_bits_t                   engine_bound_bit_valid_s1,  // bits of the RE's layers
    input logic        [            2:0] engine_bound_mode_s1,
    input level_bits_t                   engine_bound_path_bits_s1,
    input logic                          engine_bound_soft_s1,       // soft with extrinsic clip
    input level_cost_t                   engine_bound_cost_s1,
    input level_bits_t                   engine_bound_prefer_s1,
    input dist_t                         engine_bound_rclip_s1,

    // Stage 2
    input level_dist_t                   leaf_bound_lam_s2,
    input level_bits_t                   leaf_bound_ml_bits_s2,
    input dist_t                         leaf_bound_clip_s2,
    input dist_t       [MAX_SPHERES-1:0] leaf_bound_sphere_s2,
    input logic        [    LEVEL_W-1:0] engine_bound_level_s2,
    input logic        [            3:0] engine_bound_qm_s2,
    input dist_t                         engine_bound_above_s2,      // partial distance above
    input dist_t                         engine_bound_ped_s2,        // pending node
    input logic        [ LEVEL_BITS-1:0] engine_bound_pend_bits_s2,
    input cost_t       [ LEVEL_BITS-1:0] engine_bound_cost_s2,       // costs of the level
    input logic        [ LEVEL_BITS-1:0] engine_bound_prefer_s2,

    // Stage 3
    output dist_t [LEVEL_BITS-1:0] bound_engine_rel_bit_s3,
    output dist_t [           1:0] bound_engine_rel_clip_s3,
    output dist_t                  bound_engine_rel_base_s3,
    output logic  [LEVEL_BITS-1:0] bound_engine_ml_bits_s3,
    output logic                   bound_engine_pass_s3,
    output dist_t                  bound_engine_base_s3
);

  // STAGE 1: largest counter distance of each group in the base, clipped
  dist_t [GROUPS-1:0] group_s1;

  // The largest of each group and its clip are picked in one compare step.
  // The compares take the counter distances straight from the leaf, and the
  // base masks only the pick, which keeps the level decode beside them.
  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int dim = 0; dim < 2; dim++) begin
        dist_t [DIM_BITS-1:0] member;
        logic [DIM_BITS-1:0] in_base, win, clip_below, sphere_below;
        dist_t largest, sphere;
        logic clip_cut, sphere_cut;
        sphere = leaf_bound_sphere_s1[sphere_of(engine_bound_mode_s1, k, dim)];
        for (int d = 0; d < int'(DIM_BITS); d++) begin
          int q;
          q = 2 * d + dim;
          member[d] = leaf_bound_lam_s1[k][q];
          in_base[d] = engine_bound_bit_valid_s1[k][q] && (engine_bound_below_s1[k]
              || (engine_bound_above_s1[k]
                  && engine_bound_path_bits_s1[k][q] != leaf_bound_ml_bits_s1[k][q]));
        end
        largest = '0;
        clip_cut = 1'b0;
        sphere_cut = 1'b0;
        for (int a = 0; a < int'(DIM_BITS); a++) begin
          win[a] = in_base[a];
          for (int b = 0; b < int'(DIM_BITS); b++) begin
            if (b < a) win[a] &= !in_base[b] || member[a] > member[b];
            if (b > a) win[a] &= !in_base[b] || member[a] >= member[b];
          end
          clip_below[a]   = leaf_bound_clip_s1 < member[a];
          sphere_below[a] = sphere < member[a];
          if (win[a]) begin
            largest |= member[a];
            clip_cut |= clip_below[a];
            sphere_cut |= sphere_below[a];
          end
        end
        case (engine_bound_mode_s1)
          RADIUS_NONE:  group_s1[2*k+dim] = largest;
          RADIUS_FIXED: group_s1[2*k+dim] = clip_cut ? leaf_bound_clip_s1 : largest;
          default: begin
            if (sphere < leaf_bound_clip_s1) begin
              group_s1[2*k+dim] = sphere_cut ? sphere : largest;
            end else begin
              group_s1[2*k+dim] = clip_cut ? leaf_bound_clip_s1 : largest;
            end
          end
        endcase
      end
    end
  end

  // Soft REs with extrinsic output clip each bit on its own
  dist_t [GROUPS-1:0] soft_group_s1;

  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int dim = 0; dim < 2; dim++) begin
        dist_t largest;
        largest = '0;
        for (int d = 0; d < int'(DIM_BITS); d++) begin
          int q;
          dist_t clipped;
          logic in_base;
          q = 2 * d + dim;
          in_base = engine_bound_bit_valid_s1[k][q] && (engine_bound_below_s1[k]
              || (engine_bound_above_s1[k]
                  && engine_bound_path_bits_s1[k][q] != leaf_bound_ml_bits_s1[k][q]));
          clipped = dist_min(
            leaf_bound_lam_s1[k][q],
            soft_clip(
              leaf_bound_ml_dist_s1,
              leaf_bound_clip_s1,
              engine_bound_rclip_s1,
              leaf_bound_sphere_s1[sphere_of(
                engine_bound_mode_s1, k, dim
              )],
              engine_bound_mode_s1 > RADIUS_FIXED,
              engine_bound_cost_s1[k][q],
              leaf_bound_ml_bits_s1[k][q] == engine_bound_prefer_s1[k][q])
          );
          if (in_base && clipped > largest) largest = clipped;
        end
        soft_group_s1[2*k+dim] = largest;
      end
    end
  end

  // Radius of each dimension of the pending level. The compares take the
  // leaf state alone and the level only steers the pick, which keeps them
  // beside the level decode. In the tail D replaces every counter distance
  // above the leaf level, whose test stays as it was.
  logic tail_s1;
  logic [MAX_LAYERS-1:0] at_level_s1;
  logic [MAX_SPHERES-1:0] sphere_below_clip_s1;
  dist_t [1:0] clip_s1;

  assign tail_s1 = !engine_bound_unlimited_s1 && !at_level_s1[0]
      && engine_bound_nodes_s1 >= nodes_t'(engine_bound_avg_s1);

  always_comb begin
    at_level_s1[0] = engine_bound_above_s1[1];
    for (int k = 1; k < int'(MAX_LAYERS); k++) begin
      at_level_s1[k] = !engine_bound_below_s1[k] && !engine_bound_above_s1[k];
    end
    for (int s = 0; s < int'(MAX_SPHERES); s++) begin
      sphere_below_clip_s1[s] = leaf_bound_sphere_s1[s] < leaf_bound_clip_s1;
    end
  end

  always_comb begin
    for (int dim = 0; dim < 2; dim++) begin
      dist_t sphere;
      logic  sphere_low;
      sphere = '0;
      sphere_low = 1'b0;
      for (int k = 0; k < int'(MAX_LAYERS); k++) begin
        if (at_level_s1[k]) begin
          sphere |= leaf_bound_sphere_s1[sphere_of(engine_bound_mode_s1, k, dim)];
          sphere_low |= sphere_below_clip_s1[sphere_of(engine_bound_mode_s1, k, dim)];
        end
      end
      if (tail_s1) begin
        clip_s1[dim] = leaf_bound_ml_dist_s1;
      end else begin
        case (engine_bound_mode_s1)
          RADIUS_NONE:  clip_s1[dim] = DMAX;
          RADIUS_FIXED: clip_s1[dim] = leaf_bound_clip_s1;
          default:      clip_s1[dim] = sphere_low ? sphere : leaf_bound_clip_s1;
        endcase
        if (engine_bound_soft_s1) clip_s1[dim] = DMAX;
      end
    end
  end

  logic valid_s2, tail_s2, soft_s2, adaptive_s2;
  logic [2:0] mode_s2;
  dist_t ml_dist_s2, rclip_s2;
  dist_t [1:0] clip_s2;
  dist_t [GROUPS-1:0] group_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= engine_bound_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_bound_valid_s1) begin
      group_s2 <= engine_bound_soft_s1 ? soft_group_s1 : group_s1;
      soft_s2 <= engine_bound_soft_s1;
      adaptive_s2 <= engine_bound_mode_s1 > RADIUS_FIXED;
      rclip_s2 <= engine_bound_rclip_s1;
      clip_s2 <= clip_s1;
      tail_s2 <= tail_s1;
      mode_s2 <= engine_bound_mode_s1;
      ml_dist_s2 <= leaf_bound_ml_dist_s1;
    end
  end

  // STAGE 2: base, the level's own distances and the pending node's own bits
  dist_t base_s2, base_tail_s2;
  dist_t [LEVEL_BITS-1:0] rel_bit_s2;
  dist_t [1:0] rel_clip_s2;
  logic own_s2;
  logic [LEVEL_BITS-1:0] ml_level_s2;

  // Largest of the groups, picked in one compare step
  always_comb begin
    logic [GROUPS-1:0] win;
    base_s2 = '0;
    for (int a = 0; a < int'(GROUPS); a++) begin
      win[a] = 1'b1;
      for (int b = 0; b < int'(GROUPS); b++) begin
        if (b < a) win[a] &= group_s2[a] > group_s2[b];
        if (b > a) win[a] &= group_s2[a] >= group_s2[b];
      end
      if (win[a]) base_s2 |= group_s2[a];
    end
  end

  assign base_tail_s2 = tail_s2 ? ml_dist_s2 : base_s2;

  always_comb begin
    level_dist_t lam;
    level_bits_t ml;
    dist_t [LEVEL_BITS-1:0] row;
    lam = leaf_bound_lam_s2;
    ml = leaf_bound_ml_bits_s2;
    row = lam[engine_bound_level_s2];
    ml_level_s2 = ml[engine_bound_level_s2];
    if (soft_s2) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        row[q] = dist_min(
          row[q],
          soft_clip(
            ml_dist_s2,
            leaf_bound_clip_s2,
            rclip_s2,
            leaf_bound_sphere_s2[sphere_of(
              mode_s2, int'(engine_bound_level_s2), q%2
            )],
            adaptive_s2,
            engine_bound_cost_s2[q],
            ml_level_s2[q] == engine_bound_prefer_s2[q])
        );
      end
    end
    own_s2 = 1'b0;
    for (int dim = 0; dim < 2; dim++) begin
      rel_clip_s2[dim] = dist_above(clip_s2[dim], engine_bound_above_s2);
    end
    for (int q = 0; q < int'(LEVEL_BITS); q++) begin
      rel_bit_s2[q] = dist_above(row[q], engine_bound_above_s2);
      if (q < int'(engine_bound_qm_s2) && engine_bound_level_s2 != '0
          && engine_bound_pend_bits_s2[q] != ml_level_s2[q] && engine_bound_ped_s2 < row[q]
          && engine_bound_ped_s2 < clip_s2[q%2]) begin
        own_s2 = 1'b1;
      end
    end
  end

  dist_t base_s3, ped_s3;
  logic own_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      base_s3 <= base_tail_s2;
      ped_s3 <= engine_bound_ped_s2;
      own_s3 <= own_s2;
      bound_engine_rel_base_s3 <= dist_above(base_tail_s2, engine_bound_above_s2);
      bound_engine_rel_bit_s3 <= rel_bit_s2;
      bound_engine_rel_clip_s3 <= rel_clip_s2;
      bound_engine_ml_bits_s3 <= ml_level_s2;
    end
  end

  // STAGE 3
  assign bound_engine_pass_s3 = ped_s3 < base_s3 || own_s3;
  assign bound_engine_base_s3 = base_s3;

endmodule
