// Amplitude of smallest look-ahead metric in one dimension of one level, three register stages.
module hsd_lookahead_choose
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned PART = 0  // 0 in-phase, 1 quadrature
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         in_valid,
    input  logic        [LA_ALPHA_W-1:0] in_alpha,
    input  logic signed [ LA_BETA_W-1:0] in_beta,
    input  logic        [           3:0] in_qm,
    input  level_cost_t                  in_cost,
    input  logic        [LEVEL_BITS-1:0] in_prefer,
    output amp_t                         out_amp
);

  // Slot n holds amplitude 2n - 15, so the slots ascend and a tie keeps the
  // lower slot. A modulation below 256-QAM leaves its outer slots invalid.
  localparam int unsigned VALUE_W = LA_CHOICE_W + 2;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_SLOTS = NUM_AMPS / QUARTERS;

  typedef logic signed [VALUE_W-1:0] value_t;

  logic [2:1] valid_q;
  value_t [NUM_AMPS-1:0] value;
  value_t [NUM_AMPS-1:0] value_q;
  logic [NUM_AMPS-1:0] usable;
  logic [NUM_AMPS-1:0] usable_q;
  value_t [QUARTERS-1:0] best_q;
  logic [QUARTERS-1:0][AMP_POS_W-1:0] slot_q;
  logic [QUARTERS-1:0] found_q;
  value_t [QUARTERS-1:0] best;
  logic [QUARTERS-1:0][AMP_POS_W-1:0] slot;
  logic [QUARTERS-1:0] found;
  logic winner_found;
  value_t winner_value;
  logic [AMP_POS_W-1:0] winner_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1], in_valid};
    end
  end

  // METRIC OF EVERY AMPLITUDE
  for (genvar n = 0; n < NUM_AMPS; n++) begin : g_slot
    localparam int AMP = 2 * n - 15;

    assign usable[n] = (AMP < 0 ? -AMP : AMP) <= side_top(in_qm);
    assign value[n] = value_t'($signed(
        {1'b0, in_alpha}
    )) * value_t'(AMP * AMP) - value_t'(in_beta) * value_t'(2 * AMP) + (value_t'(dim_cost(
        in_qm, amp_t'(AMP), PART, in_cost, in_prefer
    )) <<< LA_COST_SHIFT);
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      value_q  <= value;
      usable_q <= usable;
    end
  end

  // SMALLEST OF EACH QUARTER
  always_comb begin
    for (int unsigned quarter = 0; quarter < QUARTERS; quarter++) begin
      found[quarter] = 1'b0;
      best[quarter]  = '0;
      slot[quarter]  = '0;
      for (int unsigned i = 0; i < QUARTER_SLOTS; i++) begin
        if (usable_q[quarter*QUARTER_SLOTS+i]
            && (!found[quarter] || value_q[quarter*QUARTER_SLOTS+i] < best[quarter])) begin
          found[quarter] = 1'b1;
          best[quarter]  = value_q[quarter*QUARTER_SLOTS+i];
          slot[quarter]  = AMP_POS_W'(quarter * QUARTER_SLOTS + i);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      found_q <= found;
      best_q  <= best;
      slot_q  <= slot;
    end
  end

  // SMALLEST OVERALL
  always_comb begin
    winner_found = 1'b0;
    winner_value = '0;
    winner_slot  = '0;
    for (int unsigned quarter = 0; quarter < QUARTERS; quarter++) begin
      if (found_q[quarter] && (!winner_found || best_q[quarter] < winner_value)) begin
        winner_found = 1'b1;
        winner_value = best_q[quarter];
        winner_slot  = slot_q[quarter];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      out_amp <= amp_t'({winner_slot, 1'b0}) - amp_t'(15);
    end
  end

endmodule
