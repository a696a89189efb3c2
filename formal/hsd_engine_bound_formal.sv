// Formal harness of the bound unit's tail rule.
module hsd_engine_bound_formal
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic                          clk,
    input logic        [    LEVEL_W-1:0] level_s1,
    input level_dist_t                   leaf_bound_lam_s1,
    input level_bits_t                   leaf_bound_ml_bits_s1,
    input dist_t                         leaf_bound_ml_dist_s1,
    input dist_t                         leaf_bound_clip_s1,
    input dist_t       [MAX_SPHERES-1:0] leaf_bound_sphere_s1,
    input logic                          engine_bound_valid_s1,
    input logic                          engine_bound_unlimited_s1,
    input budget_t                       engine_bound_avg_s1,
    input nodes_t                        engine_bound_nodes_s1,
    input logic        [ MAX_LAYERS-1:0] engine_bound_below_s1,
    input logic        [ MAX_LAYERS-1:0] engine_bound_above_s1,
    input level_bits_t                   engine_bound_bit_valid_s1,
    input logic        [            2:0] engine_bound_mode_s1,
    input level_bits_t                   engine_bound_path_bits_s1,
    input level_dist_t                   leaf_bound_lam_s2,
    input level_bits_t                   leaf_bound_ml_bits_s2,
    input logic        [    LEVEL_W-1:0] engine_bound_level_s2,
    input logic        [            3:0] engine_bound_qm_s2,
    input dist_t                         engine_bound_above_s2,
    input dist_t                         engine_bound_ped_s2,
    input logic        [ LEVEL_BITS-1:0] engine_bound_pend_bits_s2,
    input logic                          engine_bound_soft_s1,
    input level_cost_t                   engine_bound_cost_s1,
    input level_bits_t                   engine_bound_prefer_s1,
    input dist_t                         engine_bound_rclip_s1,
    input dist_t                         leaf_bound_clip_s2,
    input dist_t       [MAX_SPHERES-1:0] leaf_bound_sphere_s2,
    input cost_t       [ LEVEL_BITS-1:0] engine_bound_cost_s2,
    input logic        [ LEVEL_BITS-1:0] engine_bound_prefer_s2
);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Copy 0 is the unit under proof. Copy 1 holds the switch off and gives
  // the search before the tail.
  dist_t [1:0][LEVEL_BITS-1:0] rel_bit_s3;
  dist_t [1:0][           1:0] rel_clip_s3;
  dist_t [1:0]                 rel_base_s3;
  logic  [1:0][LEVEL_BITS-1:0] ml_bits_s3;
  logic  [1:0]                 pass_s3;

  for (genvar copy = 0; copy < 2; copy++) begin : g_copy
    hsd_engine_bound u_bound (
        .clk                      (clk),
        .rst_n                    (rst_n),
        .leaf_bound_lam_s1        (leaf_bound_lam_s1),
        .leaf_bound_ml_bits_s1    (leaf_bound_ml_bits_s1),
        .leaf_bound_ml_dist_s1    (leaf_bound_ml_dist_s1),
        .leaf_bound_clip_s1       (leaf_bound_clip_s1),
        .leaf_bound_sphere_s1     (leaf_bound_sphere_s1),
        .engine_bound_valid_s1    (engine_bound_valid_s1),
        .engine_bound_unlimited_s1(copy == 1 || engine_bound_unlimited_s1),
        .engine_bound_avg_s1      (engine_bound_avg_s1),
        .engine_bound_nodes_s1    (engine_bound_nodes_s1),
        .engine_bound_below_s1    (engine_bound_below_s1),
        .engine_bound_above_s1    (engine_bound_above_s1),
        .engine_bound_bit_valid_s1(engine_bound_bit_valid_s1),
        .engine_bound_mode_s1     (engine_bound_mode_s1),
        .engine_bound_path_bits_s1(engine_bound_path_bits_s1),
        .engine_bound_soft_s1     (engine_bound_soft_s1),
        .engine_bound_cost_s1     (engine_bound_cost_s1),
        .engine_bound_prefer_s1   (engine_bound_prefer_s1),
        .engine_bound_rclip_s1    (engine_bound_rclip_s1),
        .leaf_bound_lam_s2        (leaf_bound_lam_s2),
        .leaf_bound_ml_bits_s2    (leaf_bound_ml_bits_s2),
        .engine_bound_level_s2    (engine_bound_level_s2),
        .engine_bound_qm_s2       (engine_bound_qm_s2),
        .engine_bound_above_s2    (engine_bound_above_s2),
        .engine_bound_ped_s2      (engine_bound_ped_s2),
        .engine_bound_pend_bits_s2(engine_bound_pend_bits_s2),
        .leaf_bound_clip_s2       (leaf_bound_clip_s2),
        .leaf_bound_sphere_s2     (leaf_bound_sphere_s2),
        .engine_bound_cost_s2     (engine_bound_cost_s2),
        .engine_bound_prefer_s2   (engine_bound_prefer_s2),
        .bound_engine_rel_bit_s3  (rel_bit_s3[copy]),
        .bound_engine_rel_clip_s3 (rel_clip_s3[copy]),
        .bound_engine_rel_base_s3 (rel_base_s3[copy]),
        .bound_engine_ml_bits_s3  (ml_bits_s3[copy]),
        .bound_engine_pass_s3     (pass_s3[copy]),
        .bound_engine_base_s3     ()
    );
  end

  // ENVIRONMENT
  // The level masks describe one pending level, as the engine forms them.
  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      assume (engine_bound_below_s1[k] == (k < int'(level_s1) || (k == 0 && level_s1 == '0)));
      assume (engine_bound_above_s1[k] == (k > int'(level_s1)));
    end
  end

  // The hard tasks hold soft input off, which keeps them fast for the planted
  // faults. The soft tasks leave the soft flag, costs and preferred bits free.
`ifndef BOUND_SOFT
  always_comb begin
    assume (!engine_bound_soft_s1);
    assume (engine_bound_cost_s1 == '0 && engine_bound_prefer_s1 == '0);
    assume (engine_bound_cost_s2 == '0 && engine_bound_prefer_s2 == '0);
  end
`endif

  // TURN IN FLIGHT
  // Every input is free in every cycle. The harness keeps the switch and D
  // of the turn that entered stage 1 and follows it to stage 3.
  logic tail_s1;
  logic valid_s2 = 1'b0;
  logic valid_s3 = 1'b0;
  logic tail_s2, tail_s3, leaf_s2, leaf_s3;
  dist_t ml_dist_s2, ml_dist_s3, ped_s3, rel_ml_s3, base_s3;

  assign tail_s1 = !engine_bound_unlimited_s1 && level_s1 != '0
      && engine_bound_nodes_s1 >= nodes_t'(engine_bound_avg_s1);

  always_ff @(posedge clk) begin
    valid_s2 <= rst_n && engine_bound_valid_s1;
    valid_s3 <= rst_n && valid_s2;
    if (engine_bound_valid_s1) begin
      tail_s2 <= tail_s1;
      leaf_s2 <= level_s1 == '0 && !engine_bound_unlimited_s1
          && engine_bound_nodes_s1 >= nodes_t'(engine_bound_avg_s1);
      ml_dist_s2 <= leaf_bound_ml_dist_s1;
    end
    if (valid_s2) begin
      tail_s3 <= tail_s2;
      leaf_s3 <= leaf_s2;
      ml_dist_s3 <= ml_dist_s2;
      ped_s3 <= engine_bound_ped_s2;
      rel_ml_s3 <= dist_above(ml_dist_s2, engine_bound_above_s2);
      base_s3 <= g_copy[0].u_bound.base_s2;
    end
  end

  // PROPERTIES
  // In the tail a node above the leaves passes exactly when it lies below D,
  // and the selection's base and radii are D, so it keeps no candidate at or
  // above D. The leaf level keeps its usual test.
  always_comb begin
    if (rst_n && valid_s3 && tail_s3) begin
      a_tail_pass_below_ml : assert (pass_s3[0] == (ped_s3 < ml_dist_s3));
      a_tail_base_at_ml : assert (rel_base_s3[0] == rel_ml_s3);
      a_tail_clip_at_ml : assert (rel_clip_s3[0][0] == rel_ml_s3 && rel_clip_s3[0][1] == rel_ml_s3);
    end
    if (rst_n && valid_s3 && !tail_s3) begin
      a_plain_unchanged :
      assert (pass_s3[0] == pass_s3[1] && rel_base_s3[0] == rel_base_s3[1]
              && rel_clip_s3[0] == rel_clip_s3[1] && rel_bit_s3[0] == rel_bit_s3[1]
              && ml_bits_s3[0] == ml_bits_s3[1]);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n && valid_s3) begin
      c_tail_pass : cover (tail_s3 && pass_s3[0]);
      c_tail_turned_away : cover (tail_s3 && !pass_s3[0] && ped_s3 < base_s3);
      c_plain_pass_at_ml : cover (!tail_s3 && pass_s3[0] && ped_s3 >= ml_dist_s3);
      c_tail_leaf_at_ml : cover (leaf_s3 && pass_s3[0] && ped_s3 >= ml_dist_s3);
    end
  end

endmodule
