// Amplitude of one dimension of an upper level by distance plus a priori cost, two register stages.
module hsd_rotate_choose
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
#(
    parameter int unsigned PART = 0  // 0 in-phase, 1 quadrature
) (
    input  logic                             clk,
    input  logic                             en,
    input  logic          [             3:0] qm,          // stage 0
    input  level_cost_t                      cost,        // stage 0
    input  logic          [  LEVEL_BITS-1:0] prefer,      // stage 0
    input  square_table_t                    square,      // stage 0
    input  logic          [      DIAG_W-1:0] diag,        // stage 0
    input  logic signed   [NUM_SCALED_W-1:0] num_scaled,  // stage 1, r e
    input  e_part_t                          num,         // stage 1
    output amp_t                             amp          // stage 2
);

  localparam int unsigned DIST_SHIFT = 16;
  localparam int unsigned METRIC_W = SQUARE_W + 1;  // r^2 t^2 + 2^16 c(t)
  localparam int unsigned FULL_W = NUM_SCALED_W + 6;  // the metric less 2 t r e
  localparam int unsigned DIFF_W = FULL_W + 1;
  localparam int unsigned MID_W = DIAG_W + 5;
  localparam int unsigned NUM_MIDS = 2 * NUM_AMPS - 1;  // r m for m = -15 to 15
  localparam int unsigned CMP_W = E_W + 1;
  localparam int unsigned GROUP = 4;  // candidates of one all-pairs contest
  localparam int unsigned NUM_GROUPS = NUM_AMPS / GROUP;
  localparam int unsigned NUM_PAIRS = GROUP * (GROUP - 1) / 2;

  typedef struct packed {
    logic valid;
    logic [AMP_POS_W-1:0] pos;
    logic [FULL_W-1:0] full;
  } cand_t;

  function automatic int amp_value(input int unsigned pos);
    return 2 * int'(pos) - int'(NUM_AMPS) + 1;
  endfunction

  function automatic int unsigned magnitude_index(input int unsigned pos);
    int unsigned index;
    if (pos >= NUM_AMPS / 2) begin
      index = pos - NUM_AMPS / 2;
    end else begin
      index = NUM_AMPS / 2 - 1 - pos;
    end
    return index;
  endfunction

  // Of two candidates, the lower amplitude wins when its metric is smaller,
  // and on a tie unless the center lies above the midpoint of the two,
  // because the zigzag order then visits the higher one first.
  function automatic logic low_wins(input logic signed [DIFF_W-1:0] diff, input logic above);
    logic result;
    if (above) begin
      result = diff < 0;
    end else begin
      result = diff <= 0;
    end
    return result;
  endfunction

  // Pairs run (0,1), (0,2), (0,3), (1,2), (1,3), (2,3)
  function automatic logic [GROUP-1:0] winners(input logic [GROUP-1:0] valid,
                                               input logic [NUM_PAIRS-1:0] low);
    logic [GROUP-1:0] result;
    int unsigned pair;
    result = valid;
    pair   = 0;
    for (int unsigned a = 0; a < GROUP; a++) begin
      for (int unsigned b = a + 1; b < GROUP; b++) begin
        if (valid[b] && !low[pair]) begin
          result[a] = 1'b0;
        end
        if (valid[a] && low[pair]) begin
          result[b] = 1'b0;
        end
        pair++;
      end
    end
    return result;
  endfunction

  logic [METRIC_W-1:0] metric_q1[NUM_AMPS];
  logic [NUM_AMPS-1:0] in_use_q1;
  logic signed [MID_W-1:0] mid_q1[1:NUM_AMPS-1];  // r m for m = 1 to 15
  logic [NUM_MIDS-1:0] above;  // num above r (i - 15)
  logic signed [FULL_W-1:0] full[NUM_AMPS];
  cand_t [NUM_GROUPS-1:0] cand;
  logic [NUM_MIDS-1:0] above_q2;
  cand_t [NUM_GROUPS-1:0] cand_q2;
  logic [NUM_PAIRS-1:0] final_low;
  logic [NUM_GROUPS-1:0] final_valid;
  logic [NUM_GROUPS-1:0] final_win;
  logic [AMP_POS_W-1:0] best_pos;

  // METRIC TABLE AND MULTIPLES OF R
  always_ff @(posedge clk) begin
    if (en) begin
      for (int unsigned n = 0; n < NUM_AMPS; n++) begin
        metric_q1[n] <= METRIC_W'(square[magnitude_index(
            n
        )]) + (METRIC_W'(dim_cost(
            qm, amp_t'(amp_value(n)), PART, cost, prefer
        )) << DIST_SHIFT);
        in_use_q1[n] <= amp_value(n) <= side_top(qm) && amp_value(n) >= -side_top(qm);
      end
      for (int unsigned m = 1; m < NUM_AMPS; m++) begin
        mid_q1[m] <= $signed(MID_W'(diag) * MID_W'(m));
      end
    end
  end

  // MIDPOINT COMPARES
  always_comb begin
    for (int unsigned i = 0; i < NUM_MIDS; i++) begin
      if (i < NUM_AMPS - 1) begin
        above[i] = CMP_W'(num) > -CMP_W'(mid_q1[NUM_AMPS-1-i]);
      end else if (i == NUM_AMPS - 1) begin
        above[i] = num > 0;
      end else begin
        above[i] = CMP_W'(num) > CMP_W'(mid_q1[i-NUM_AMPS+1]);
      end
    end
  end

  // FULL METRIC
  always_comb begin
    for (int unsigned n = 0; n < NUM_AMPS; n++) begin
      full[n] = FULL_W'($signed({1'b0, metric_q1[n]})) -
          FULL_W'(2 * amp_value(n)) * FULL_W'(num_scaled);
    end
  end

  // GROUPS OF FOUR
  // Every pair of a group is compared on the metric table and r e directly,
  // so the compares do not wait for the full metrics.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    logic [NUM_PAIRS-1:0] low;
    logic [GROUP-1:0] win;

    always_comb begin
      int unsigned pair;
      logic signed [DIFF_W-1:0] diff;
      pair = 0;
      for (int unsigned a = 0; a < GROUP; a++) begin
        for (int unsigned b = a + 1; b < GROUP; b++) begin
          diff = DIFF_W'($signed({1'b0, metric_q1[GROUP*g+a]})) -
              DIFF_W'($signed({1'b0, metric_q1[GROUP*g+b]})) +
              DIFF_W'(4 * int'(b - a)) * DIFF_W'(num_scaled);
          low[pair] = low_wins(diff, above[2*GROUP*g+a+b]);
          pair++;
        end
      end
    end

    assign win = winners(in_use_q1[GROUP*g+:GROUP], low);

    always_comb begin
      cand[g] = '0;
      for (int unsigned a = 0; a < GROUP; a++) begin
        if (win[a]) begin
          cand[g].valid = 1'b1;
          cand[g].pos   = AMP_POS_W'(GROUP * g + a);
          cand[g].full  = full[GROUP*g+a];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      above_q2 <= above;
      cand_q2  <= cand;
    end
  end

  // FINAL CONTEST
  // Groups hold ascending amplitudes, so the first of each pair is the lower.
  always_comb begin
    int unsigned pair;
    logic signed [DIFF_W-1:0] diff;
    pair = 0;
    for (int unsigned a = 0; a < NUM_GROUPS; a++) begin
      for (int unsigned b = a + 1; b < NUM_GROUPS; b++) begin
        diff = DIFF_W'($signed(cand_q2[a].full)) - DIFF_W'($signed(cand_q2[b].full));
        final_low[pair] =
            low_wins(diff, above_q2[(AMP_POS_W+1)'(cand_q2[a].pos)+(AMP_POS_W+1)'(cand_q2[b].pos)]);
        pair++;
      end
    end
  end

  always_comb begin
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      final_valid[g] = cand_q2[g].valid;
    end
  end

  assign final_win = winners(final_valid, final_low);

  always_comb begin
    best_pos = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      if (final_win[g]) begin
        best_pos = cand_q2[g].pos;
      end
    end
  end

  assign amp = amp_t'(amp_value(int'(best_pos)));

endmodule
