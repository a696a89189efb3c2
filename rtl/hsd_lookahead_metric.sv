// Look-ahead metric of every amplitude of one dimension of one level, without a cross term.
module hsd_lookahead_metric
  import hsd_pkg::*;
  import hsd_rotate_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned PART = 0  // 0 in-phase, 1 quadrature
) (
    input  logic        [LA_ALPHA_W-1:0] alpha,
    input  logic signed [ LA_BETA_W-1:0] beta,
    input  logic        [           3:0] qm,
    input  level_cost_t                  cost,
    input  logic        [LEVEL_BITS-1:0] prefer,
    output la_metric_t  [  NUM_AMPS-1:0] metric   // slot n holds amplitude 2n - 15
);

  // alpha t^2 - 2 beta t + 16 c(t), with t odd and at most 15 in magnitude,
  // so the products reduce to shifts and adds.
  for (genvar n = 0; n < NUM_AMPS; n++) begin : g_slot
    localparam int AMP = 2 * n - 15;

    assign metric[n] = la_metric_t'($signed(
        {1'b0, alpha}
    )) * la_metric_t'(AMP * AMP) - la_metric_t'(beta) * la_metric_t'(2 * AMP) +
        (la_metric_t'(dim_cost(
        qm, amp_t'(AMP), PART, cost, prefer
    )) <<< LA_COST_SHIFT);
  end

endmodule
