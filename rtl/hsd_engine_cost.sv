// A priori cost tables of a level in zigzag order, built when its lists are written.
module hsd_engine_cost
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input  logic   [           3:0] cost_qm,
    input  cost_t  [LEVEL_BITS-1:0] cost_bit,
    input  logic   [LEVEL_BITS-1:0] cost_prefer,
    input  index_t [  SIDE_MAX-1:0] cost_zi,
    input  index_t [  SIDE_MAX-1:0] cost_zq,
    output dcost_t [  SIDE_MAX-1:0] cost_ci,
    output dcost_t [  SIDE_MAX-1:0] cost_cq,
    output dcost_t [  SIDE_MAX-1:0] cost_cq_low
);

  // COSTS BY POSITION
  always_comb begin
    for (int p = 0; p < int'(SIDE_MAX); p++) begin
      cost_ci[p] = amp_cost(cost_qm, cost_zi[p], cost_bit, cost_prefer, 0);
      cost_cq[p] = amp_cost(cost_qm, cost_zq[p], cost_bit, cost_prefer, 1);
    end
  end

  // SUFFIX MINIMA
  // Positions past the constellation hold the largest cost, so they never win
  always_comb begin
    dcost_t [SIDE_MAX-1:0] low;
    int top;
    top = side_top(cost_qm);
    for (int p = 0; p < int'(SIDE_MAX); p++) begin
      low[p] = (p <= top) ? cost_cq[p] : '1;
    end
    for (int step = 1; step < int'(SIDE_MAX); step = step * 2) begin
      for (int p = 0; p < int'(SIDE_MAX); p++) begin
        if (p + step < int'(SIDE_MAX) && low[p+step] < low[p]) begin
          low[p] = low[p+step];
        end
      end
    end
    cost_cq_low = low;
  end

endmodule
