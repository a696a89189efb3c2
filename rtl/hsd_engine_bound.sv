// Thresholds of a turn: the base, the level's own counter distances and the pending node's test.
module hsd_engine_bound
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Counter distances and radius state of every context
    input level_dist_t [NUM_CTX-1:0]                  leaf_bound_lam,
    input level_bits_t [NUM_CTX-1:0]                  leaf_bound_ml_bits,
    input dist_t       [NUM_CTX-1:0]                  leaf_bound_clip,     // D + RCLIP
    input dist_t       [NUM_CTX-1:0][MAX_SPHERES-1:0] leaf_bound_sphere,   // D + rho

    // Stage 1
    input logic                      engine_bound_valid_s1,
    input logic        [  CTX_W-1:0] engine_bound_ctx_s1,
    input logic        [LEVEL_W-1:0] engine_bound_level_s1,
    input logic        [        2:0] engine_bound_layers_s1,
    input logic        [        3:0] engine_bound_qm_s1,
    input logic        [        2:0] engine_bound_mode_s1,
    input level_bits_t               engine_bound_path_bits_s1,

    // Stage 2
    input logic  [     CTX_W-1:0] engine_bound_ctx_s2,
    input logic  [   LEVEL_W-1:0] engine_bound_level_s2,
    input logic  [           3:0] engine_bound_qm_s2,
    input logic  [           2:0] engine_bound_mode_s2,
    input dist_t                  engine_bound_above_s2,     // partial distance above
    input dist_t                  engine_bound_ped_s2,       // pending node
    input logic  [LEVEL_BITS-1:0] engine_bound_pend_bits_s2,

    // Stage 3
    output dist_t [LEVEL_BITS-1:0] bound_engine_rel_bit_s3,
    output dist_t [           1:0] bound_engine_rel_clip_s3,
    output dist_t                  bound_engine_rel_base_s3,
    output logic  [LEVEL_BITS-1:0] bound_engine_ml_bits_s3,
    output logic                   bound_engine_pass_s3
);

  // Radius of the sphere holding group (level, dimension)
  function automatic dist_t group_clip(input logic [2:0] mode, input dist_t clip,
                                       input dist_t [MAX_SPHERES-1:0] sphere, input int k,
                                       input int dim);
    case (mode)
      RADIUS_NONE: return DMAX;
      RADIUS_FIXED: return clip;
      default: return dist_min(clip, sphere[sphere_of(mode, k, dim)]);
    endcase
  endfunction

  // STAGE 1: largest counter distance of each group in the base, clipped
  dist_t [GROUPS-1:0] group_s1;

  always_comb begin
    level_dist_t lam;
    level_bits_t ml;
    lam = leaf_bound_lam[engine_bound_ctx_s1];
    ml  = leaf_bound_ml_bits[engine_bound_ctx_s1];
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int dim = 0; dim < 2; dim++) begin
        dist_t largest;
        largest = '0;
        for (int d = 0; d < int'(DIM_BITS); d++) begin
          int   q;
          logic in_base;
          q = 2 * d + dim;
          in_base = k < int'(engine_bound_level_s1) || (k == 0 && engine_bound_level_s1 == '0)
              || (k > int'(engine_bound_level_s1) && engine_bound_path_bits_s1[k][q] != ml[k][q]);
          if (q < int'(engine_bound_qm_s1) && k < int'(engine_bound_layers_s1) && in_base) begin
            largest = dist_max(largest, lam[k][q]);
          end
        end
        group_s1[2*k+dim] = dist_min(
          largest,
          group_clip(
            engine_bound_mode_s1,
            leaf_bound_clip[engine_bound_ctx_s1],
            leaf_bound_sphere[engine_bound_ctx_s1],
            k,
            dim)
        );
      end
    end
  end

  logic valid_s2;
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
      group_s2 <= group_s1;
    end
  end

  // STAGE 2: base, the level's own distances and the pending node's own bits
  dist_t base_s2;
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

  always_comb begin
    level_dist_t lam;
    level_bits_t ml;
    dist_t [LEVEL_BITS-1:0] row;
    lam = leaf_bound_lam[engine_bound_ctx_s2];
    ml = leaf_bound_ml_bits[engine_bound_ctx_s2];
    row = lam[engine_bound_level_s2];
    ml_level_s2 = ml[engine_bound_level_s2];
    own_s2 = 1'b0;
    for (int dim = 0; dim < 2; dim++) begin
      rel_clip_s2[dim] = dist_above(
        group_clip(
          engine_bound_mode_s2,
          leaf_bound_clip[engine_bound_ctx_s2],
          leaf_bound_sphere[engine_bound_ctx_s2],
          int'(engine_bound_level_s2),
          dim
        ),
        engine_bound_above_s2
      );
    end
    for (int q = 0; q < int'(LEVEL_BITS); q++) begin
      rel_bit_s2[q] = dist_above(row[q], engine_bound_above_s2);
      if (q < int'(engine_bound_qm_s2) && engine_bound_level_s2 != '0
          && engine_bound_pend_bits_s2[q] != ml_level_s2[q] && engine_bound_ped_s2 < row[q]
          && engine_bound_ped_s2 < group_clip(
              engine_bound_mode_s2,
              leaf_bound_clip[engine_bound_ctx_s2],
              leaf_bound_sphere[engine_bound_ctx_s2],
              int'(engine_bound_level_s2),
              q % 2
          )) begin
        own_s2 = 1'b1;
      end
    end
  end

  dist_t base_s3, ped_s3;
  logic own_s3;

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      base_s3 <= base_s2;
      ped_s3 <= engine_bound_ped_s2;
      own_s3 <= own_s2;
      bound_engine_rel_base_s3 <= dist_above(base_s2, engine_bound_above_s2);
      bound_engine_rel_bit_s3 <= rel_bit_s2;
      bound_engine_rel_clip_s3 <= rel_clip_s2;
      bound_engine_ml_bits_s3 <= ml_level_s2;
    end
  end

  // STAGE 3
  assign bound_engine_pass_s3 = ped_s3 < base_s3 || own_s3;

endmodule
