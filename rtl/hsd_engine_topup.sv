// Top-up requests of an engine's contexts, one request held at a time.
module hsd_engine_topup
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Contexts
    input logic    [NUM_CTX-1:0] engine_topup_live,
    input logic    [NUM_CTX-1:0] engine_topup_ending,
    input logic    [NUM_CTX-1:0] engine_topup_unlimited,
    input budget_t [NUM_CTX-1:0] engine_topup_avg,
    input budget_t [NUM_CTX-1:0] engine_topup_cap,
    input nodes_t  [NUM_CTX-1:0] engine_topup_grant,
    input nodes_t  [NUM_CTX-1:0] engine_topup_nodes,

    // Dispatcher
    output logic               engine_dispatch_topup_req,
    output topup_t             engine_dispatch_topup_need,
    input  logic               dispatch_engine_topup_valid,
    output logic   [CTX_W-1:0] topup_engine_ctx,
    output logic               topup_engine_take
);

  logic   [NUM_CTX-1:0] topup_want;
  logic   [NUM_CTX-1:0] topup_cand;
  topup_t [NUM_CTX-1:0] topup_room;
  logic                 topup_req_q;
  logic   [  CTX_W-1:0] topup_ctx_q;
  logic   [  CTX_W-1:0] topup_last_q;
  topup_t               topup_need_q;
  logic                 topup_hold;
  logic                 topup_found;
  logic   [  CTX_W-1:0] topup_next_ctx;

  assign topup_engine_take = topup_req_q && dispatch_engine_topup_valid;

  // A context asks when its own budget is spent down to TOPUP_AHEAD nodes. A
  // trimmed grant below the average budget never asks, because the pool takes
  // back only the part of a grant above that budget.
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      nodes_t left;
      nodes_t room;
      left = engine_topup_grant[c] - engine_topup_nodes[c];
      room = nodes_t'(engine_topup_cap[c]) - engine_topup_grant[c];
      topup_want[c] = engine_topup_live[c] && !engine_topup_unlimited[c]
          && engine_topup_grant[c] >= nodes_t'(engine_topup_avg[c])
          && engine_topup_grant[c] < nodes_t'(engine_topup_cap[c])
          && left <= nodes_t'(TOPUP_AHEAD);
      topup_room[c] = (room > nodes_t'(TOPUP_MAX)) ? topup_t'(TOPUP_MAX) : topup_t'(room);
    end
  end

  assign topup_cand = topup_want & ~engine_topup_ending
      & ~(topup_engine_take ? NUM_CTX'(1) << topup_ctx_q : '0);
  assign topup_hold = topup_req_q && topup_cand[topup_ctx_q];

  always_comb begin
    topup_found = topup_hold;
    topup_next_ctx = topup_ctx_q;
    if (!topup_hold) begin
      for (int step = int'(NUM_CTX); step >= 1; step--) begin
        if (topup_cand[topup_last_q+CTX_W'(step)]) begin
          topup_found = 1'b1;
          topup_next_ctx = topup_last_q + CTX_W'(step);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topup_req_q  <= 1'b0;
      topup_ctx_q  <= '0;
      topup_last_q <= CTX_W'(NUM_CTX - 1);
      topup_need_q <= '0;
    end else begin
      topup_req_q <= topup_found;
      topup_ctx_q <= topup_next_ctx;
      if (topup_found && !topup_hold) begin
        topup_last_q <= topup_next_ctx;
        topup_need_q <= topup_room[topup_next_ctx];
      end
    end
  end

  assign engine_dispatch_topup_req = topup_req_q;
  assign engine_dispatch_topup_need = topup_need_q;
  assign topup_engine_ctx = topup_ctx_q;

endmodule
