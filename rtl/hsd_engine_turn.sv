// Turn rules of stage 4: descend, leaf, skip or up, and the next search state of the context.
module hsd_engine_turn
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
#(
    localparam int unsigned ENUM_LEVELS = MAX_LAYERS - 1
) (
    // The turn and its test
    input logic                 engine_turn_valid,
    input logic                 engine_turn_setup,
    input logic                 engine_turn_job,           // lists built in this turn
    input logic   [LEVEL_W-1:0] engine_turn_target,        // their level
    input logic                 engine_turn_pass,
    input logic   [        2:0] engine_turn_layers,
    input nodes_t               engine_turn_limit,
    input nodes_t               engine_turn_nodes,
    input logic                 engine_turn_soft,
    input logic                 engine_turn_first_select,  // soft set-up step that selects a level
    input logic   [LEVEL_W-1:0] engine_turn_select_level,

    // Search state of the context
    input ctx_pos_t                      engine_turn_pos,
    input enum_state_t [ENUM_LEVELS-1:0] engine_turn_enum,  // entry l is level l + 1
    input node_t       [ENUM_LEVELS-1:0] engine_turn_next,

    // Selection of the pending level
    input index_t                     engine_turn_col_pick,
    input index_t                     engine_turn_row_pick,
    input index_t                     engine_turn_amp_i,
    input index_t                     engine_turn_amp_q,
    input dist_t                      engine_turn_pick_ped,
    input logic                       engine_turn_exists,
    input logic        [SIDE_MAX-1:0] engine_turn_col,
    input logic        [SIDE_MAX-1:0] engine_turn_row,
    input enum_state_t                engine_turn_start,

    // First two zigzag positions of the lists built in this turn
    input index_t [1:0] engine_turn_zi,
    input index_t [1:0] engine_turn_zq,
    input dist_t  [1:0] engine_turn_az,
    input dist_t  [1:0] engine_turn_bz,
    input scost_t       engine_turn_cost,

    // Next state
    output ctx_pos_t                      turn_engine_pos,
    output enum_state_t [ENUM_LEVELS-1:0] turn_engine_enum,
    output node_t       [ENUM_LEVELS-1:0] turn_engine_next,
    output nodes_t                        turn_engine_nodes,
    output logic                          turn_engine_finish,
    output logic                          turn_engine_done     // tree exhausted
);

  ctx_pos_t pos;
  logic [LEVEL_W-1:0] level;

  assign pos   = engine_turn_pos;
  assign level = pos.level;

  // FIRST CHILDREN
  // The slice of a new level, and the ready candidate of a level set up with
  // every counter distance at DMAX: column 0 row 1 against column 1 row 0,
  // ties to column 0. A saturated candidate is never picked, and the
  // selection at its level clears its flag later.
  dist_t child_ped, above_target, ped01, ped10;
  node_t first_next;
  enum_state_t first_state;

  always_comb begin
    logic [D_W+1:0] sum;
    sum = {2'b0, pos.pend_ped} + {2'b0, engine_turn_az[0]} + {2'b0, engine_turn_bz[0]}
        + (D_W + 2)'(engine_turn_cost);
    child_ped = (sum[D_W+1:D_W] != '0) ? DMAX : sum[D_W-1:0];
  end

  assign above_target = ped_above(pos.path_ped, engine_turn_layers, engine_turn_target);
  assign ped01 = add3_sat(above_target, engine_turn_az[0], engine_turn_bz[1]);
  assign ped10 = add3_sat(above_target, engine_turn_az[1], engine_turn_bz[0]);

  always_comb begin
    first_state = fresh_level();
    if (ped10 < ped01) begin
      first_next = '{
          valid: ped10 != DMAX,
          amp_i: engine_turn_zi[1],
          amp_q: engine_turn_zq[0],
          ped: ped10
      };
      first_state.count[1] = count_t'(1);
    end else begin
      first_next = '{
          valid: ped01 != DMAX,
          amp_i: engine_turn_zi[0],
          amp_q: engine_turn_zq[1],
          ped: ped01
      };
      first_state.count[0] = count_t'(2);
    end
  end

  // RULES
  logic select, descend, skip, up, top, builds_level;
  node_t up_next;

  assign top = int'(level) == int'(engine_turn_layers) - 1;
  assign select = engine_turn_valid && level != '0 && !pos.none;
  assign descend = select && engine_turn_pass;
  assign skip = select && !engine_turn_pass && engine_turn_exists;
  assign up = engine_turn_valid && !descend && !skip;
  assign builds_level = engine_turn_job && engine_turn_target != '0
      && (engine_turn_setup || !pos.started) && !engine_turn_soft;

  assign turn_engine_nodes = engine_turn_nodes + 1'b1;
  assign turn_engine_done = up && top;
  assign turn_engine_finish = engine_turn_valid
      && (turn_engine_done || turn_engine_nodes == engine_turn_limit);

  // The level above gives its ready candidate, and level 1 beside the first
  // leaf the one just formed.
  always_comb begin
    up_next = '0;
    for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
      if (!top && int'(level) == l) up_next = engine_turn_next[l];
    end
    if (level == '0 && builds_level) begin
      up_next = first_next;
    end
  end

  always_comb begin
    turn_engine_pos  = pos;
    turn_engine_enum = engine_turn_enum;
    turn_engine_next = engine_turn_next;
    if (builds_level) begin
      turn_engine_enum[engine_turn_target-1'b1] = first_state;
      turn_engine_next[engine_turn_target-1'b1] = first_next;
    end
    if (engine_turn_setup) begin
      turn_engine_pos.step = pos.step + 1'b1;
    end
    if (engine_turn_first_select) begin
      turn_engine_enum[engine_turn_select_level-1'b1] = engine_turn_start;
      turn_engine_enum[engine_turn_select_level-1'b1].col_valid = engine_turn_col;
      turn_engine_enum[engine_turn_select_level-1'b1].row_valid = engine_turn_row;
      if (engine_turn_exists) begin
        turn_engine_enum[engine_turn_select_level-1'b1].count[engine_turn_col_pick] =
            count_t'(engine_turn_row_pick) + 1'b1;
      end
      turn_engine_next[engine_turn_select_level-1'b1] = '{
          valid: engine_turn_exists,
          amp_i: engine_turn_amp_i,
          amp_q: engine_turn_amp_q,
          ped: engine_turn_pick_ped
      };
    end
    if (engine_turn_valid) begin
      turn_engine_pos.started = 1'b1;
    end
    if (select) begin
      turn_engine_enum[level-1'b1].col_valid = engine_turn_col;
      turn_engine_enum[level-1'b1].row_valid = engine_turn_row;
      if (engine_turn_exists) begin
        turn_engine_enum[level-1'b1].count[engine_turn_col_pick] = count_t'(engine_turn_row_pick) + 1'b1;
      end
      turn_engine_next[level-1'b1] = '{
          valid: engine_turn_exists,
          amp_i: engine_turn_amp_i,
          amp_q: engine_turn_amp_q,
          ped: engine_turn_pick_ped
      };
    end
    if (descend) begin
      turn_engine_pos.level = level - 1'b1;
      turn_engine_pos.path_i[level] = pos.pend_i;
      turn_engine_pos.path_q[level] = pos.pend_q;
      turn_engine_pos.path_ped[level] = pos.pend_ped;
      turn_engine_pos.pend_i = engine_turn_zi[0];
      turn_engine_pos.pend_q = engine_turn_zq[0];
      turn_engine_pos.pend_ped = child_ped;
      if (level != LEVEL_W'(1)) begin
        turn_engine_enum[level-2'd2] = fresh_level();
      end
    end else if (skip) begin
      turn_engine_pos.pend_i   = engine_turn_amp_i;
      turn_engine_pos.pend_q   = engine_turn_amp_q;
      turn_engine_pos.pend_ped = engine_turn_pick_ped;
    end else if (up && !top) begin
      turn_engine_pos.level = level + 1'b1;
      turn_engine_pos.none = !up_next.valid;
      turn_engine_pos.pend_i = up_next.amp_i;
      turn_engine_pos.pend_q = up_next.amp_q;
      turn_engine_pos.pend_ped = up_next.ped;
    end
  end

endmodule
