// Handshake and occupancy assertions for the search engine.
module hsd_engine_chk
  import hsd_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         dispatch_engine_load_valid,
    input logic                         engine_dispatch_ready,
    input logic                         engine_llr_valid,
    input logic                         llr_engine_ready,
    input eng_done_t                    engine_llr_done,
    input logic      [NUM_CTX-1:0][1:0] mode_q,
    input nodes_t    [NUM_CTX-1:0]      nodes_q,
    input logic      [NUM_CTX-1:0]      unlimited,
    input nodes_t    [NUM_CTX-1:0]      grant
);

  localparam logic [1:0] MODE_FREE = 2'd0;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1);

  // HANDSHAKES
  load_only_while_ready :
  assert property (dispatch_engine_load_valid |-> engine_dispatch_ready);

  completion_held :
  assert property (engine_llr_valid && !llr_engine_ready |=> engine_llr_valid && $stable(
      engine_llr_done
  ));

  completion_within_grant :
  assert property (engine_llr_valid |-> engine_llr_done.nodes <= engine_llr_done.grant);

  completion_one_ending :
  assert property (engine_llr_valid |-> $onehot0(
      {engine_llr_done.done, engine_llr_done.exh, engine_llr_done.cut, engine_llr_done.nlim}
  ));

  // NODE COUNT
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    nodes_within_grant :
    assert property (mode_q[c] != MODE_FREE |-> nodes_q[c] <= (unlimited[c] ? NODE_LIMIT : grant[c]));
  end

  // OCCUPANCY
  // Every accepted RE is either in a context or in the completion register
  // until the LLR unit takes it.
  logic [3:0] held_q;
  logic [3:0] busy;

  always_comb begin
    busy = 4'(engine_llr_valid);
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      busy = busy + 4'(mode_q[c] != MODE_FREE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 4'(dispatch_engine_load_valid) - 4'(engine_llr_valid && llr_engine_ready);
    end
  end

  no_context_lost :
  assert property (held_q == busy);

  ready_matches_free :
  assert property (engine_dispatch_ready == (held_q - 4'(engine_llr_valid) < 4'(NUM_CTX)));

endmodule

bind hsd_engine hsd_engine_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_engine_load_valid(dispatch_engine_load_valid),
    .engine_dispatch_ready(engine_dispatch_ready),
    .engine_llr_valid(engine_llr_valid),
    .llr_engine_ready(llr_engine_ready),
    .engine_llr_done(engine_llr_done),
    .mode_q(mode_q),
    .nodes_q(nodes_q),
    .unlimited({
      re_q[3].tag.cfg.unlimited,
      re_q[2].tag.cfg.unlimited,
      re_q[1].tag.cfg.unlimited,
      re_q[0].tag.cfg.unlimited
    }),
    .grant({re_q[3].grant, re_q[2].grant, re_q[1].grant, re_q[0].grant})
);
