// Twin of the bound unit's proof that turns outside the tail are unchanged.
module hsd_engine_bound_chk
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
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
    input logic                          engine_bound_soft_s1,
    input level_cost_t                   engine_bound_cost_s1,
    input level_bits_t                   engine_bound_prefer_s1,
    input dist_t                         engine_bound_rclip_s1,
    input level_dist_t                   leaf_bound_lam_s2,
    input level_bits_t                   leaf_bound_ml_bits_s2,
    input dist_t                         leaf_bound_clip_s2,
    input dist_t       [MAX_SPHERES-1:0] leaf_bound_sphere_s2,
    input logic        [    LEVEL_W-1:0] engine_bound_level_s2,
    input logic        [            3:0] engine_bound_qm_s2,
    input dist_t                         engine_bound_above_s2,
    input dist_t                         engine_bound_ped_s2,
    input logic        [ LEVEL_BITS-1:0] engine_bound_pend_bits_s2,
    input cost_t       [ LEVEL_BITS-1:0] engine_bound_cost_s2,
    input logic        [ LEVEL_BITS-1:0] engine_bound_prefer_s2,
    input dist_t       [ LEVEL_BITS-1:0] bound_engine_rel_bit_s3,
    input dist_t       [            1:0] bound_engine_rel_clip_s3,
    input dist_t                         bound_engine_rel_base_s3,
    input logic        [ LEVEL_BITS-1:0] bound_engine_ml_bits_s3,
    input logic                          bound_engine_pass_s3,
    input dist_t                         bound_engine_base_s3
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // PLAIN COPY
  // A second copy of the unit with the switch held off gives the search
  // before the tail.
  dist_t [LEVEL_BITS-1:0] plain_rel_bit_s3;
  dist_t [           1:0] plain_rel_clip_s3;
  dist_t                  plain_rel_base_s3;
  logic  [LEVEL_BITS-1:0] plain_ml_bits_s3;
  logic                   plain_pass_s3;
  dist_t                  plain_base_s3;

  hsd_engine_bound u_plain (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .leaf_bound_lam_s1        (leaf_bound_lam_s1),
      .leaf_bound_ml_bits_s1    (leaf_bound_ml_bits_s1),
      .leaf_bound_ml_dist_s1    (leaf_bound_ml_dist_s1),
      .leaf_bound_clip_s1       (leaf_bound_clip_s1),
      .leaf_bound_sphere_s1     (leaf_bound_sphere_s1),
      .engine_bound_valid_s1    (engine_bound_valid_s1),
      .engine_bound_unlimited_s1(1'b1),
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
      .leaf_bound_clip_s2       (leaf_bound_clip_s2),
      .leaf_bound_sphere_s2     (leaf_bound_sphere_s2),
      .engine_bound_level_s2    (engine_bound_level_s2),
      .engine_bound_qm_s2       (engine_bound_qm_s2),
      .engine_bound_above_s2    (engine_bound_above_s2),
      .engine_bound_ped_s2      (engine_bound_ped_s2),
      .engine_bound_pend_bits_s2(engine_bound_pend_bits_s2),
      .engine_bound_cost_s2     (engine_bound_cost_s2),
      .engine_bound_prefer_s2   (engine_bound_prefer_s2),
      .bound_engine_rel_bit_s3  (plain_rel_bit_s3),
      .bound_engine_rel_clip_s3 (plain_rel_clip_s3),
      .bound_engine_rel_base_s3 (plain_rel_base_s3),
      .bound_engine_ml_bits_s3  (plain_ml_bits_s3),
      .bound_engine_pass_s3     (plain_pass_s3),
      .bound_engine_base_s3     (plain_base_s3)
  );

  // TURN IN FLIGHT
  // The switch is formed here from n, A and the pending level, so a fault in
  // the unit's own switch shows as a mismatch.
  logic tail_s1;
  logic valid_s2_q;
  logic valid_s3_q;
  logic tail_s2_q;
  logic tail_s3_q;

  assign tail_s1 = !engine_bound_unlimited_s1 && !engine_bound_above_s1[1]
      && engine_bound_nodes_s1 >= nodes_t'(engine_bound_avg_s1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
    end else begin
      valid_s2_q <= engine_bound_valid_s1;
      valid_s3_q <= valid_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (engine_bound_valid_s1) begin
      tail_s2_q <= tail_s1;
    end
    if (valid_s2_q) begin
      tail_s3_q <= tail_s2_q;
    end
  end

  a_plain_unchanged :
  assert property (valid_s3_q && !tail_s3_q |-> bound_engine_pass_s3 == plain_pass_s3
      && bound_engine_rel_base_s3 == plain_rel_base_s3 && bound_engine_rel_clip_s3 == plain_rel_clip_s3
      && bound_engine_rel_bit_s3 == plain_rel_bit_s3 && bound_engine_ml_bits_s3 == plain_ml_bits_s3
      && bound_engine_base_s3 == plain_base_s3);

endmodule

bind hsd_engine hsd_engine_bound_chk u_bound_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .leaf_bound_lam_s1        (u_bound.leaf_bound_lam_s1),
    .leaf_bound_ml_bits_s1    (u_bound.leaf_bound_ml_bits_s1),
    .leaf_bound_ml_dist_s1    (u_bound.leaf_bound_ml_dist_s1),
    .leaf_bound_clip_s1       (u_bound.leaf_bound_clip_s1),
    .leaf_bound_sphere_s1     (u_bound.leaf_bound_sphere_s1),
    .engine_bound_valid_s1    (u_bound.engine_bound_valid_s1),
    .engine_bound_unlimited_s1(u_bound.engine_bound_unlimited_s1),
    .engine_bound_avg_s1      (u_bound.engine_bound_avg_s1),
    .engine_bound_nodes_s1    (u_bound.engine_bound_nodes_s1),
    .engine_bound_below_s1    (u_bound.engine_bound_below_s1),
    .engine_bound_above_s1    (u_bound.engine_bound_above_s1),
    .engine_bound_bit_valid_s1(u_bound.engine_bound_bit_valid_s1),
    .engine_bound_mode_s1     (u_bound.engine_bound_mode_s1),
    .engine_bound_path_bits_s1(u_bound.engine_bound_path_bits_s1),
    .engine_bound_soft_s1     (u_bound.engine_bound_soft_s1),
    .engine_bound_cost_s1     (u_bound.engine_bound_cost_s1),
    .engine_bound_prefer_s1   (u_bound.engine_bound_prefer_s1),
    .engine_bound_rclip_s1    (u_bound.engine_bound_rclip_s1),
    .leaf_bound_lam_s2        (u_bound.leaf_bound_lam_s2),
    .leaf_bound_ml_bits_s2    (u_bound.leaf_bound_ml_bits_s2),
    .leaf_bound_clip_s2       (u_bound.leaf_bound_clip_s2),
    .leaf_bound_sphere_s2     (u_bound.leaf_bound_sphere_s2),
    .engine_bound_level_s2    (u_bound.engine_bound_level_s2),
    .engine_bound_qm_s2       (u_bound.engine_bound_qm_s2),
    .engine_bound_above_s2    (u_bound.engine_bound_above_s2),
    .engine_bound_ped_s2      (u_bound.engine_bound_ped_s2),
    .engine_bound_pend_bits_s2(u_bound.engine_bound_pend_bits_s2),
    .engine_bound_cost_s2     (u_bound.engine_bound_cost_s2),
    .engine_bound_prefer_s2   (u_bound.engine_bound_prefer_s2),
    .bound_engine_rel_bit_s3  (u_bound.bound_engine_rel_bit_s3),
    .bound_engine_rel_clip_s3 (u_bound.bound_engine_rel_clip_s3),
    .bound_engine_rel_base_s3 (u_bound.bound_engine_rel_base_s3),
    .bound_engine_ml_bits_s3  (u_bound.bound_engine_ml_bits_s3),
    .bound_engine_pass_s3     (u_bound.bound_engine_pass_s3),
    .bound_engine_base_s3     (u_bound.bound_engine_base_s3)
);
