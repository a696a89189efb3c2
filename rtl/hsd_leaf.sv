// Leaf processor: ML and counter-hypothesis updates at a leaf.
module hsd_leaf
  import hsd_pkg::*;
#(
    localparam int unsigned SIDE_MAX = 16,
    localparam int unsigned AMP_INDEX_W = 4,
    localparam int unsigned DIM_BITS = 4,
    localparam int unsigned LEVEL_BITS = 8
) (
    input logic clk,

    // Stage 3: level-0 distances and the leaf
    input logic                    engine_leaf_valid_s3,
    input dist_t [   SIDE_MAX-1:0] engine_leaf_dist_i_s3,
    input dist_t [   SIDE_MAX-1:0] engine_leaf_dist_q_s3,
    input logic  [AMP_INDEX_W-1:0] engine_leaf_index_i_s3,
    input logic  [AMP_INDEX_W-1:0] engine_leaf_index_q_s3,
    input logic  [            3:0] engine_leaf_qm_s3,
    input dist_t                   engine_leaf_parent_s3,   // PED of level 1
    input dist_t                   engine_leaf_dist_s3,     // PED of the leaf
    input dist_t                   engine_leaf_rclip_s3,

    // Stage 4: search state of the context and the leaf bits
    input dist_t                                  engine_leaf_ml_dist_s4,
    input dist_t                                  engine_leaf_ml_radius_s4,  // D + RCLIP
    input logic  [MAX_LAYERS-1:0][LEVEL_BITS-1:0] engine_leaf_ml_bits_s4,
    input dist_t [MAX_LAYERS-1:0][LEVEL_BITS-1:0] engine_leaf_lam_s4,
    input logic  [MAX_LAYERS-1:0][LEVEL_BITS-1:0] engine_leaf_bits_s4,
    input logic  [MAX_LAYERS-1:0][LEVEL_BITS-1:0] engine_leaf_bit_valid_s4,

    output dist_t                                  leaf_engine_ml_dist_s4,
    output dist_t                                  leaf_engine_ml_radius_s4,
    output logic  [MAX_LAYERS-1:0][LEVEL_BITS-1:0] leaf_engine_ml_bits_s4,
    output dist_t [MAX_LAYERS-1:0][LEVEL_BITS-1:0] leaf_engine_lam_s4
);

  // NR Gray label of an amplitude index, dimension bit 0 in the MSB
  function automatic logic [DIM_BITS-1:0] amp_label(input logic [3:0] qm, input int a);
    logic [15:0][DIM_BITS-1:0] table16;
    logic [ 7:0][DIM_BITS-1:0] table8;
    logic [ 3:0][DIM_BITS-1:0] table4;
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
      4'd2: return (a == 0) ? 4'd1 : 4'd0;
      4'd4: return table4[a[1:0]];
      4'd6: return table8[a[2:0]];
      default: return table16[a[3:0]];
    endcase
  endfunction

  // Dimension bit i of the label, bit 0 being the most significant in use
  function automatic logic dim_bit(input logic [3:0] qm, input int a, input int i);
    logic [DIM_BITS-1:0] label;
    label = amp_label(qm, a);
    case (qm)
      4'd2: return (i == 0) ? label[0] : 1'b0;
      4'd4: return (i < 2) ? label[1-i[0]] : 1'b0;
      4'd6: return (i < 3) ? label[2'd2-i[1:0]] : 1'b0;
      default: return label[2'd3-i[1:0]];
    endcase
  endfunction




  function automatic dist_t dist_min(input dist_t a, input dist_t b);
    return (b < a) ? b : a;
  endfunction

  // NEAREST FLIPPED AMPLITUDES
  // A distance is convex in the amplitude and the leaf is the slice, so the
  // closest amplitude with a bit flipped is the nearest one on either side.
  logic [SIDE_MAX-1:0][DIM_BITS-1:0][AMP_INDEX_W-1:0] below_index, above_index;
  logic [SIDE_MAX-1:0][DIM_BITS-1:0] below_ok, above_ok;
  int top_s3;

  assign top_s3 = side_top(engine_leaf_qm_s3);

  always_comb begin
    for (int t = 0; t < int'(SIDE_MAX); t++) begin
      for (int i = 0; i < int'(DIM_BITS); i++) begin
        below_index[t][i] = '0;
        below_ok[t][i] = 1'b0;
        above_index[t][i] = '0;
        above_ok[t][i] = 1'b0;
        for (int a = 0; a < t; a++) begin
          if (dim_bit(engine_leaf_qm_s3, a, i) != dim_bit(engine_leaf_qm_s3, t, i)) begin
            below_index[t][i] = AMP_INDEX_W'(a);
            below_ok[t][i] = 1'b1;
          end
        end
        for (int a = int'(SIDE_MAX) - 1; a > t; a--) begin
          if (a <= top_s3 && dim_bit(
                  engine_leaf_qm_s3, a, i
              ) != dim_bit(
                  engine_leaf_qm_s3, t, i
              )) begin
            above_index[t][i] = AMP_INDEX_W'(a);
            above_ok[t][i] = 1'b1;
          end
        end
      end
    end
  end

  dist_t [DIM_BITS-1:0] flip_i_s3, flip_q_s3;

  always_comb begin
    for (int i = 0; i < int'(DIM_BITS); i++) begin
      logic [AMP_INDEX_W-1:0] low, high;
      dist_t low_dist, high_dist;
      low = below_index[engine_leaf_index_i_s3][i];
      high = above_index[engine_leaf_index_i_s3][i];
      low_dist = below_ok[engine_leaf_index_i_s3][i] ? engine_leaf_dist_i_s3[low] : DMAX;
      high_dist = above_ok[engine_leaf_index_i_s3][i] ? engine_leaf_dist_i_s3[high] : DMAX;
      flip_i_s3[i] = dist_min(low_dist, high_dist);

      low = below_index[engine_leaf_index_q_s3][i];
      high = above_index[engine_leaf_index_q_s3][i];
      low_dist = below_ok[engine_leaf_index_q_s3][i] ? engine_leaf_dist_q_s3[low] : DMAX;
      high_dist = above_ok[engine_leaf_index_q_s3][i] ? engine_leaf_dist_q_s3[high] : DMAX;
      flip_q_s3[i] = dist_min(low_dist, high_dist);
    end
  end

  // STAGE 4 REGISTERS
  dist_t [DIM_BITS-1:0] flip_i_s4, flip_q_s4;
  dist_t own_i_s4, own_q_s4, parent_s4, leaf_s4, radius_s4;

  always_ff @(posedge clk) begin
    if (engine_leaf_valid_s3) begin
      flip_i_s4 <= flip_i_s3;
      flip_q_s4 <= flip_q_s3;
      own_i_s4  <= engine_leaf_dist_i_s3[engine_leaf_index_i_s3];
      own_q_s4  <= engine_leaf_dist_q_s3[engine_leaf_index_q_s3];
      parent_s4 <= engine_leaf_parent_s3;
      leaf_s4   <= engine_leaf_dist_s3;
      radius_s4 <= add_sat(engine_leaf_dist_s3, engine_leaf_rclip_s3);
    end
  end

  // UPDATE
  dist_t [LEVEL_BITS-1:0] counter_s4;
  logic new_ml_s4;

  always_comb begin
    for (int i = 0; i < int'(DIM_BITS); i++) begin
      counter_s4[2*i]   = add3_sat(parent_s4, flip_i_s4[i], own_q_s4);
      counter_s4[2*i+1] = add3_sat(parent_s4, own_i_s4, flip_q_s4[i]);
    end
  end

  assign new_ml_s4 = leaf_s4 < engine_leaf_ml_dist_s4;
  assign leaf_engine_ml_dist_s4 = new_ml_s4 ? leaf_s4 : engine_leaf_ml_dist_s4;
  assign leaf_engine_ml_radius_s4 = new_ml_s4 ? radius_s4 : engine_leaf_ml_radius_s4;

  always_comb begin
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      for (int q = 0; q < int'(LEVEL_BITS); q++) begin
        logic  differs;
        dist_t lam;
        lam = engine_leaf_lam_s4[k][q];
        differs = engine_leaf_bits_s4[k][q] != engine_leaf_ml_bits_s4[k][q];
        leaf_engine_ml_bits_s4[k][q] = engine_leaf_ml_bits_s4[k][q];
        if (new_ml_s4 && engine_leaf_bit_valid_s4[k][q]) begin
          leaf_engine_ml_bits_s4[k][q] = engine_leaf_bits_s4[k][q];
        end
        if (!engine_leaf_bit_valid_s4[k][q]) begin
          leaf_engine_lam_s4[k][q] = lam;
        end else if (new_ml_s4) begin
          if (differs) lam = engine_leaf_ml_dist_s4;
          leaf_engine_lam_s4[k][q] = (k == 0) ? dist_min(lam, counter_s4[q]) : lam;
        end else if (differs) begin
          leaf_engine_lam_s4[k][q] = dist_min(lam, leaf_s4);
        end else begin
          leaf_engine_lam_s4[k][q] = (k == 0) ? dist_min(lam, counter_s4[q]) : lam;
        end
      end
    end
  end

endmodule
