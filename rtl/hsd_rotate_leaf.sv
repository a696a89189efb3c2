// Leaf amplitude of one dimension by distance plus a priori cost, four register stages.
module hsd_rotate_leaf
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
#(
    parameter int unsigned PART = 0,  // 0 in-phase, 1 quadrature
    localparam int unsigned THR_HALF = 7,
    localparam int unsigned THR_W = R_W + 4,
    localparam int unsigned FULL_W = D_W + 1
) (
    input  logic                                    clk,
    input  logic                                    en,
    input  e_part_t                                 num,      // stage 0
    input  r_part_t                                 diag,     // stage 0
    input  logic        [  THR_HALF-1:0][THR_W-1:0] thr,      // stage 0, thr[m] = r (2m + 2)
    input  logic        [           3:0]            qm,       // stage 0
    input  level_cost_t                             cost,     // stage 1
    input  logic        [LEVEL_BITS-1:0]            prefer,   // stage 1
    output amp_t                                    amp,
    output logic        [    FULL_W-1:0]            full_min
);

  localparam int unsigned DIFF_W = E_W + 1;
  localparam int unsigned SPLIT = 12;
  localparam int unsigned KEEP_W = 2 * SPLIT + 1;
  localparam int unsigned HIGH_W = KEEP_W - SPLIT;
  localparam int unsigned SUM_W = 2 * KEEP_W + 1;
  localparam int unsigned DIST_SHIFT = 16;
  localparam int unsigned NUM_MIDS = 2 * NUM_AMPS - 1;  // r m for m = -15 to 15
  localparam int unsigned CMP_W = E_W + 1;
  localparam int unsigned TREE_SPLIT = 2;  // candidates between the tree's stage and the output
  localparam int unsigned TREE_GROUP = NUM_AMPS / TREE_SPLIT;

  typedef struct packed {
    logic valid;
    logic [AMP_POS_W-1:0] pos;
    logic [FULL_W-1:0] full;
  } cand_t;

  function automatic amp_t amp_at(input int unsigned pos);
    return amp_t'(2 * int'(pos) - int'(NUM_AMPS) + 1);
  endfunction

  // Of two candidates, the higher amplitude wins a tie in the full cost
  // only when the center lies above the midpoint of the two, because the
  // zigzag order visits the nearer one first and the lower one on a tie.
  function automatic cand_t pick(input cand_t low, input cand_t high,
                                 input logic [NUM_MIDS-1:0] above);
    logic  high_wins;
    cand_t result;
    high_wins = !low.valid || (high.valid && (high.full < low.full
        || (high.full == low.full && above[(AMP_POS_W+1)'(low.pos)+(AMP_POS_W+1)'(high.pos)])));
    result = high_wins ? high : low;
    return result;
  endfunction

  logic signed [DIFF_W-1:0] diff_q1[NUM_AMPS];
  logic [THR_HALF*2:0] above_even_q1;  // num above r m for even m, -14 to 14
  logic [3:0] qm_q1;
  logic [NUM_AMPS-1:0] in_use_q1;
  logic [NUM_MIDS-1:0] above_q2;
  logic [NUM_AMPS-1:0] in_use_q2;
  logic in_range_q2[NUM_AMPS];
  logic signed [2*HIGH_W-1:0] high_high_q2[NUM_AMPS];
  logic signed [HIGH_W+SPLIT:0] high_low_q2[NUM_AMPS];
  logic [2*SPLIT-1:0] low_low_q2[NUM_AMPS];
  logic [DIM_COST_W-1:0] table_q2[NUM_AMPS];
  logic [NUM_MIDS-1:0] above_q3;
  cand_t [NUM_AMPS-1:0] cand_q3;
  logic [NUM_MIDS-1:0] above_q4;
  cand_t [TREE_SPLIT-1:0] cand_q4;
  // Some amplitude is always in use, so the winner's valid flag is not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  cand_t best;
  /* verilator lint_on UNUSEDSIGNAL */

  // DIFFERENCES AND MIDPOINT COMPARES
  always_ff @(posedge clk) begin
    if (en) begin
      for (int unsigned n = 0; n < NUM_AMPS; n++) begin
        diff_q1[n]   <= DIFF_W'(num) - DIFF_W'(diag) * DIFF_W'(amp_at(n));
        in_use_q1[n] <= amp_at(n) <= amp_t'(side_top(qm)) && amp_at(n) >= -amp_t'(side_top(qm));
      end
      for (int unsigned m = 0; m < THR_HALF; m++) begin
        above_even_q1[THR_HALF-1-m] <= CMP_W'(num) > -CMP_W'($signed(thr[m]));
        above_even_q1[THR_HALF+1+m] <= CMP_W'(num) > CMP_W'($signed(thr[m]));
      end
      above_even_q1[THR_HALF] <= num > 0;
      qm_q1 <= qm;
    end
  end

  // PARTIAL SQUARES AND COST TABLE
  always_ff @(posedge clk) begin
    if (en) begin
      for (int unsigned n = 0; n < NUM_AMPS; n++) begin
        in_range_q2[n] <= (diff_q1[n] >= -(DIFF_W'(1) <<< (KEEP_W - 1)))
            && (diff_q1[n] < (DIFF_W'(1) <<< (KEEP_W - 1)));
        high_high_q2[n] <= (2 * HIGH_W)'($signed(
            diff_q1[n][KEEP_W-1:SPLIT]
        )) * (2 * HIGH_W)'($signed(
            diff_q1[n][KEEP_W-1:SPLIT]
        ));
        high_low_q2[n] <= (HIGH_W + SPLIT + 1)'($signed(
            diff_q1[n][KEEP_W-1:SPLIT]
        )) * (HIGH_W + SPLIT + 1)'($signed(
            {1'b0, diff_q1[n][SPLIT-1:0]}
        ));
        low_low_q2[n] <= (2 * SPLIT)'(diff_q1[n][SPLIT-1:0]) * (2 * SPLIT)'(diff_q1[n][SPLIT-1:0]);
        table_q2[n] <= dim_cost(qm_q1, amp_at(n), PART, cost, prefer);
      end

      // Odd midpoints are the amplitudes themselves
      for (int unsigned m = 0; m < NUM_MIDS; m++) begin
        if (m % 2 == 0) begin
          above_q2[m] <= diff_q1[m/2] > 0;
        end else begin
          above_q2[m] <= above_even_q1[m/2];
        end
      end
      in_use_q2 <= in_use_q1;
    end
  end

  // DISTANCE PLUS COST
  // The cost joins the square before the carry-propagate add. A distance
  // that saturates still adds its cost to DMAX, as the specification's sum
  // of the saturated A(t) and the cost does.
  for (genvar n = 0; n < NUM_AMPS; n++) begin : g_full
    // Only the overflow bits of the bare square and the distance bits of the
    // sum are used.
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [SUM_W-1:0] square;
    logic signed [SUM_W-1:0] with_cost;
    /* verilator lint_on UNUSEDSIGNAL */
    logic overflow;

    assign square = (SUM_W'(high_high_q2[n]) <<< (2 * SPLIT))
        + (SUM_W'(high_low_q2[n]) <<< (SPLIT + 1)) + $signed(
        SUM_W'(low_low_q2[n])
    );
    assign with_cost = (SUM_W'(high_high_q2[n]) <<< (2 * SPLIT))
        + (SUM_W'(high_low_q2[n]) <<< (SPLIT + 1)) + $signed(
        SUM_W'(low_low_q2[n])
    ) + $signed(
        SUM_W'(table_q2[n]) << DIST_SHIFT
    );
    assign overflow = !in_range_q2[n] || square[SUM_W-2:D_W+DIST_SHIFT] != '0;

    always_ff @(posedge clk) begin
      if (en) begin
        cand_q3[n].valid <= in_use_q2[n];
        cand_q3[n].pos   <= AMP_POS_W'(n);
        if (overflow) begin
          cand_q3[n].full <= FULL_W'(DMAX) + FULL_W'(table_q2[n]);
        end else begin
          cand_q3[n].full <= with_cost[D_W+DIST_SHIFT:DIST_SHIFT];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (en) begin
      above_q3 <= above_q2;
      above_q4 <= above_q3;
    end
  end

  // MINIMUM TREE
  // Candidates stay in amplitude order, so every pick has the lower
  // amplitude on its left. The last pick feeds the caller's adder.
  for (genvar g = 0; g < TREE_SPLIT; g++) begin : g_tree
    cand_t [TREE_GROUP/2-1:0] round1;
    cand_t [TREE_GROUP/4-1:0] round2;

    always_comb begin
      for (int unsigned n = 0; n < TREE_GROUP / 2; n++) begin
        round1[n] = pick(cand_q3[TREE_GROUP*g+2*n], cand_q3[TREE_GROUP*g+2*n+1], above_q3);
      end
      for (int unsigned n = 0; n < TREE_GROUP / 4; n++) begin
        round2[n] = pick(round1[2*n], round1[2*n+1], above_q3);
      end
    end

    always_ff @(posedge clk) begin
      if (en) begin
        cand_q4[g] <= pick(round2[0], round2[1], above_q3);
      end
    end
  end

  assign best = pick(cand_q4[0], cand_q4[1], above_q4);
  assign amp = amp_at(int'(best.pos));
  assign full_min = best.full;

endmodule
