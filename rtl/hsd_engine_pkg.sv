// Records and label tables shared by the search engine's submodules.
package hsd_engine_pkg;
  import hsd_pkg::*;

  // SIZES
  localparam int unsigned SIDE_MAX = 16;
  localparam int unsigned AMP_INDEX_W = 4;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned LEVEL_BITS = 8;
  localparam int unsigned DIM_BITS = 4;
  localparam int unsigned CTX_W = 2;
  localparam int unsigned LEVEL_W = 2;
  localparam int unsigned NARROW_W = 25;  // squared offset part
  localparam int unsigned MULT_W = 22;  // r times 15
  localparam int unsigned DIAG_W = 18;  // r of a level
  localparam int unsigned ODD_MULTS = 7;  // r times 3, 5, ..., 15
  localparam int unsigned GROUPS = 2 * MAX_LAYERS;  // bits of one level and one dimension
  localparam int unsigned CANDS = 2 * SIDE_MAX;  // column minima, then row minima
  localparam int unsigned SETUP_W = 2;
  localparam int unsigned DCOST_W = COST_W + 2;  // costs of one dimension, up to four bits
  localparam int unsigned SCOST_W = COST_W + 3;  // cost of a symbol

  typedef logic [AMP_INDEX_W-1:0] index_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [MAX_LAYERS-1:0][LEVEL_BITS-1:0] level_bits_t;
  typedef dist_t [MAX_LAYERS-1:0][LEVEL_BITS-1:0] level_dist_t;
  typedef cost_t [MAX_LAYERS-1:0][LEVEL_BITS-1:0] level_cost_t;
  typedef logic [DCOST_W-1:0] dcost_t;
  typedef logic [SCOST_W-1:0] scost_t;

  // Squared offset operand: the low part of x - r t and whether it fits
  typedef struct packed {
    logic fits;
    logic signed [NARROW_W-1:0] value;
  } narrow_t;

  // Lists of one level, one register file entry
  typedef struct packed {
    dcost_t [SIDE_MAX-1:0] cq_low;  // smallest quadrature cost from each zigzag position on
    dcost_t [SIDE_MAX-1:0] cq;  // costs at each zigzag position
    dcost_t [SIDE_MAX-1:0] ci;
    index_t [LEVEL_BITS-1:0] flip;  // zigzag position of the nearest flipped label
    index_t [SIDE_MAX-1:0] zq;  // amplitude index at each zigzag position
    index_t [SIDE_MAX-1:0] zi;
    dist_t [SIDE_MAX-1:0] bz;
    dist_t [SIDE_MAX-1:0] az;
  } level_entry_t;

  // Enumeration flags of one level
  typedef struct packed {
    logic ex_valid;  // symbol of the first descent taken out
    index_t ex_col;
    index_t ex_row;
    count_t [SIDE_MAX-1:0] count;  // first row not given out, per column
    logic [SIDE_MAX-1:0] col_valid;
    logic [SIDE_MAX-1:0] row_valid;
  } enum_state_t;

  // A symbol picked by a selection
  typedef struct packed {
    logic   valid;
    dist_t  inc;
    scost_t cost;
    index_t col;
    index_t row;
    index_t amp_i;
    index_t amp_q;
  } pick_t;

  // A symbol with its partial distance
  typedef struct packed {
    logic   valid;
    index_t amp_i;
    index_t amp_q;
    dist_t  ped;
  } node_t;

  // Per-RE data kept for the whole search; R holds its upper triangle
  typedef struct packed {
    re_tag_t tag;
    order_t order;
    logic [MAX_LAYERS-1:0] zdiag;
    yh_cplx_t [MAX_LAYERS-1:0] yh;
    logic [MAX_LAYERS-1:0][DIAG_W-1:0] diag;
    r_cplx_t [MAX_LAYERS*(MAX_LAYERS-1)/2-1:0] off;
    logic [INVN_W-1:0] invn;
    logic signed [LSH_W-1:0] lsh;
    dist_t rclip;
    nodes_t grant;
    level_cost_t cost;
    level_bits_t prefer;
  } ctx_re_t;

  // Search position of one context
  typedef struct packed {
    logic [LEVEL_W-1:0] level;  // level of the pending node
    logic none;  // no pending symbol
    index_t pend_i;
    index_t pend_q;
    dist_t pend_ped;
    index_t [MAX_LAYERS-1:1] path_i;  // path above the pending level
    index_t [MAX_LAYERS-1:1] path_q;
    dist_t [MAX_LAYERS-1:1] path_ped;
    logic started;  // first leaf taken
    logic [SETUP_W-1:0] step;
    logic skip;  // levels above the leaf left without set-up
  } ctx_pos_t;

  // FUNCTIONS
  // Functions with branches set a result and return it once, because the
  // coverage tool counts no arm that ends in a return.

  // NR Gray label of an amplitude index, the dimension's first bit in the MSB in use
  function automatic logic [DIM_BITS-1:0] amp_label(input logic [3:0] qm, input index_t index);
    logic [15:0][DIM_BITS-1:0] table16;
    logic [7:0][DIM_BITS-1:0] table8;
    logic [3:0][DIM_BITS-1:0] table4;
    logic [DIM_BITS-1:0] label;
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
      4'd2: label = (index == '0) ? 4'd1 : 4'd0;
      4'd4: label = table4[index[1:0]];
      4'd6: label = table8[index[2:0]];
      default: label = table16[index];
    endcase
    return label;
  endfunction

  // Dimension bit d (0 is b0 or b1) of an amplitude index
  function automatic logic dim_bit(input logic [3:0] qm, input index_t index, input int d);
    logic [DIM_BITS-1:0] label;
    logic value;
    label = amp_label(qm, index);
    case (qm)
      4'd2: value = (d == 0) ? label[0] : 1'b0;
      4'd4: value = (d < 2) ? label[1-d] : 1'b0;
      4'd6: value = (d < 3) ? label[2-d] : 1'b0;
      default: value = label[3-d];
    endcase
    return value;
  endfunction

  // Coded bits of one symbol, level bit q at position q
  function automatic logic [LEVEL_BITS-1:0] symbol_bits(input logic [3:0] qm, input index_t index_i,
                                                        input index_t index_q);
    logic [LEVEL_BITS-1:0] bits;
    for (int d = 0; d < int'(DIM_BITS); d++) begin
      bits[2*d]   = dim_bit(qm, index_i, d);
      bits[2*d+1] = dim_bit(qm, index_q, d);
    end
    return bits;
  endfunction



  function automatic amp_t amp_of_index(input index_t index, input logic [3:0] qm);
    return amp_t'(2 * int'(index) - side_top(qm));
  endfunction

  // The offset of an odd amplitude is even and below 32.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of_amp(input amp_t amp, input logic [3:0] qm);
    logic [AMP_W:0] offset;
    offset = (AMP_W + 1)'(amp) + (AMP_W + 1)'(side_top(qm));
    return offset[AMP_INDEX_W:1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic dist_t dist_min(input dist_t a, input dist_t b);
    return (b < a) ? b : a;
  endfunction

  // a - b, or 0 when b is not below a
  function automatic dist_t dist_above(input dist_t a, input dist_t b);
    return (a > b) ? a - b : '0;
  endfunction

  // Sphere of level bit q at level k for a radius mode
  function automatic logic [2:0] sphere_of(input logic [2:0] mode, input int k, input int q);
    logic [2:0] sphere;
    case (mode)
      3'd2, 3'd3: sphere = 3'd0;
      3'd4, 3'd5: sphere = 3'(k);
      default: sphere = 3'(2 * k + (q % 2));
    endcase
    return sphere;
  endfunction

  // Level whose lists a setup step builds: the top levels down to 2, then 0
  function automatic logic [LEVEL_W-1:0] setup_level(input logic [SETUP_W-1:0] step,
                                                     input logic [2:0] layers);
    logic [LEVEL_W-1:0] level;
    if (layers < 3'd2 || int'(step) == int'(layers) - 2) begin
      level = '0;
    end else begin
      level = LEVEL_W'(int'(layers) - 1 - int'(step));
    end
    return level;
  endfunction

  function automatic logic setup_last(input logic [SETUP_W-1:0] step, input logic [2:0] layers);
    return layers < 3'd2 || int'(step) == int'(layers) - 2;
  endfunction

  function automatic level_bits_t path_bits(input index_t [MAX_LAYERS-1:1] path_i,
                                            input index_t [MAX_LAYERS-1:1] path_q,
                                            input logic [3:0] qm);
    level_bits_t bits;
    bits[0] = '0;
    for (int k = 1; k < int'(MAX_LAYERS); k++) begin
      bits[k] = symbol_bits(qm, path_i[k], path_q[k]);
    end
    return bits;
  endfunction

  // Partial distance above level k
  function automatic dist_t ped_above(input dist_t [MAX_LAYERS-1:1] path_ped,
                                      input logic [2:0] layers, input logic [LEVEL_W-1:0] k);
    dist_t ped;
    if (int'(k) + 1 >= int'(layers)) begin
      ped = '0;
    end else begin
      case (k)
        2'd0: ped = path_ped[1];
        2'd1: ped = path_ped[2];
        default: ped = path_ped[3];
      endcase
    end
    return ped;
  endfunction

  // Flags of a level whose slice has been taken out
  function automatic enum_state_t fresh_level();
    enum_state_t state;
    state.ex_valid = 1'b0;
    state.ex_col = '0;
    state.ex_row = '0;
    state.count = '0;
    state.count[0] = count_t'(1);
    state.col_valid = '1;
    state.row_valid = '1;
    return state;
  endfunction

  // Level whose lists a soft set-up step builds: the top level down to 0
  function automatic logic [LEVEL_W-1:0] soft_setup_level(input logic [SETUP_W-1:0] step,
                                                          input logic [2:0] layers);
    return LEVEL_W'(int'(layers) - 1 - int'(step));
  endfunction

  // Set-up step of a context that sets up level 0 alone
  function automatic logic [SETUP_W-1:0] skip_step(input logic [2:0] layers, input logic soft_en);
    logic [SETUP_W-1:0] step;
    step = '0;
    if (soft_en) begin
      step = SETUP_W'(int'(layers) - 1);
    end else if (layers >= 3'd2) begin
      step = SETUP_W'(int'(layers) - 2);
    end
    return step;
  endfunction

  function automatic logic soft_setup_last(input logic [SETUP_W-1:0] step,
                                           input logic [2:0] layers);
    return int'(step) == int'(layers) - 1;
  endfunction

  // A priori cost of one amplitude over the bits of one dimension of a level
  function automatic dcost_t amp_cost(input logic [3:0] qm, input index_t index,
                                      input cost_t [LEVEL_BITS-1:0] cost,
                                      input logic [LEVEL_BITS-1:0] prefer, input int dim);
    dcost_t sum;
    sum = '0;
    for (int d = 0; d < int'(DIM_BITS); d++) begin
      if (2 * d + dim < int'(qm) && dim_bit(qm, index, d) != prefer[2*d+dim]) begin
        sum = sum + dcost_t'(cost[2*d+dim]);
      end
    end
    return sum;
  endfunction

  function automatic dist_t add_cost_sat(input dist_t a, input scost_t b);
    return add_sat(a, dist_t'(b));
  endfunction

  // Sphere of one bit of a soft RE with extrinsic output, D + rho moved up by
  // the bit's cost where the ML bit is the preferred one and down otherwise.
  // A sphere at DMAX has rho at DMAX, which only the move down brings below.
  function automatic dist_t soft_sphere(input dist_t dml, input dist_t sphere, input cost_t cost,
                                        input logic agree);
    dist_t moved;
    if (agree) begin
      moved = add_sat(sphere, dist_t'(cost));
    end else if (sphere == DMAX) begin
      moved = (dml >= dist_t'(cost)) ? DMAX : DMAX - (dist_t'(cost) - dml);
    end else begin
      moved = (dist_above(sphere, dist_t'(cost)) > dml) ? sphere - dist_t'(cost) : dml;
    end
    return moved;
  endfunction

  // Clip of one bit of a soft RE with extrinsic output, moved as the sphere
  function automatic dist_t soft_clip(input dist_t dml, input dist_t clip, input dist_t rclip,
                                      input dist_t sphere, input logic adaptive, input cost_t cost,
                                      input logic agree);
    dist_t fixed, round;
    fixed = agree ? add_sat(clip, dist_t'(cost)) : add_sat(dml, dist_above(rclip, dist_t'(cost)));
    round = adaptive ? soft_sphere(dml, sphere, cost, agree) : DMAX;
    return dist_min(fixed, round);
  endfunction

  // Off-diagonal entry of R, row k and column j above it
  function automatic int off_index(input int k, input int j);
    return k * (2 * int'(MAX_LAYERS) - k - 1) / 2 + (j - k - 1);
  endfunction

endpackage
