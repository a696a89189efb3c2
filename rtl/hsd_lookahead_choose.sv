// Amplitude of smallest look-ahead metric in one dimension of one level, three register stages.
module hsd_lookahead_choose
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
  import hsd_lookahead_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      in_valid,
    input  la_metric_t [NUM_AMPS-1:0] in_metric,  // without the cross term
    input  la_cross_t                 in_cross,   // this dimension's part of N[k][k+1] s_(k+1)
    input  logic       [         3:0] in_qm,
    output amp_t                      out_amp
);

  // Slot n holds amplitude 2n - 15, so the slots ascend and a tie keeps the
  // lower slot. A modulation below 256-QAM leaves its outer slots unused.
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned QUARTER_SLOTS = NUM_AMPS / QUARTERS;

  logic [2:1] valid_q;
  la_metric_t [NUM_AMPS-1:0] value_q;
  logic [NUM_AMPS-1:0] usable;
  logic [NUM_AMPS-1:0] usable_q;
  la_metric_t [QUARTERS-1:0] best;
  logic [QUARTERS-1:0][AMP_POS_W-1:0] slot;
  logic [QUARTERS-1:0] found;
  la_metric_t [QUARTERS-1:0] best_q;
  logic [QUARTERS-1:0][AMP_POS_W-1:0] slot_q;
  logic [QUARTERS-1:0] found_q;
  logic winner_found;
  la_metric_t winner_value;
  logic [AMP_POS_W-1:0] winner_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1], in_valid};
    end
  end

  // CROSS TERM
  // beta_k = beta' - X, so the metric gains 2 t X.
  for (genvar n = 0; n < NUM_AMPS; n++) begin : g_slot
    localparam int AMP = 2 * n - 15;

    assign usable[n] = (AMP < 0 ? -AMP : AMP) <= side_top(in_qm);

    always_ff @(posedge clk) begin
      if (in_valid) begin
        value_q[n] <= in_metric[n] + la_metric_t'(in_cross) * la_metric_t'(2 * AMP);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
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
