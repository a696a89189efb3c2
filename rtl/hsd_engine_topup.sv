// Grants of an engine's turns and its contexts' top-up requests, one request held at a time.
module hsd_engine_topup
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Contexts
    input logic engine_topup_load,
    input logic [CTX_W-1:0] engine_topup_load_ctx,
    input nodes_t engine_topup_load_grant,
    input logic engine_topup_turn,  // a turn starts in stage 1
    input logic [CTX_W-1:0] engine_topup_turn_ctx,
    input logic [NUM_CTX-1:0] engine_topup_live,
    input logic [NUM_CTX-1:0] engine_topup_setup,
    input logic [NUM_CTX-1:0] engine_topup_ending,
    input logic [NUM_CTX-1:0] engine_topup_unlimited,
    input logic [NUM_CTX-1:0][2:0] engine_topup_layers,
    input logic [NUM_CTX-1:0][SETUP_W-1:0] engine_topup_step,  // set-up turns taken
    input logic [NUM_CTX-1:0] engine_topup_soft,  // one more set-up turn
    input budget_t [NUM_CTX-1:0] engine_topup_avg,
    input budget_t [NUM_CTX-1:0] engine_topup_cap,
    input nodes_t [NUM_CTX-1:0] engine_topup_grant,  // with every top-up served
    input nodes_t [NUM_CTX-1:0] engine_topup_nodes,
    input time_t [NUM_CTX-1:0] engine_topup_finish_by,
    input time_t engine_topup_now,
    output nodes_t [NUM_CTX-1:0] topup_engine_turn_grant,  // held at the start of the turn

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

  // GRANT OF A TURN
  // A turn ends the search when it reaches the grant held at its start, so a
  // top-up that lands while the turn is in flight counts from the next one.
  nodes_t [NUM_CTX-1:0] turn_grant_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (engine_topup_load && engine_topup_load_ctx == CTX_W'(c)) begin
        turn_grant_q[c] <= engine_topup_load_grant;
      end else if (engine_topup_turn && engine_topup_turn_ctx == CTX_W'(c)) begin
        turn_grant_q[c] <= engine_topup_grant[c];
      end
    end
  end

  assign topup_engine_turn_grant = turn_grant_q;

  // REQUESTS
  // A context asks when its own budget is spent down to TOPUP_AHEAD nodes and
  // its grant is below the count that it reaches with every turn that starts
  // before its finish-by time. A trimmed grant below the average budget never
  // asks, because the pool takes back only the part of a grant above that
  // budget, and a single layer ends after its first leaf.
  //
  // The context's turn in flight started in stage 1 phase cycles ago, so its
  // count plus the turns from that start to the finish-by time, less the
  // set-up turns still to come, stays the same from turn to turn. A waiting
  // request therefore keeps its need until a cap broadcast moves the time.
  localparam int unsigned REACH_W = TIME_W + 1;

  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      nodes_t left;
      nodes_t room;
      logic [CTX_W-1:0] phase;
      logic signed [TIME_W:0] since_start;  // finish-by time less the turn's start
      logic [REACH_W-1:0] turns, setup_left, reach, reach_room;
      left = engine_topup_grant[c] - engine_topup_nodes[c];
      room = nodes_t'(engine_topup_cap[c]) - engine_topup_grant[c];
      phase = engine_topup_turn_ctx - CTX_W'(c);
      since_start = (TIME_W + 1)'($signed(engine_topup_finish_by[c] - engine_topup_now)) +
          (TIME_W + 1)'($signed({1'b0, phase}));
      turns = '0;
      if (since_start > 0) begin
        turns = REACH_W'((since_start + (TIME_W + 1)'(3)) >>> 2);
      end
      setup_left = '0;
      if (engine_topup_setup[c]) begin
        setup_left = REACH_W'(engine_topup_layers[c]) - REACH_W'(!engine_topup_soft[c])
            - REACH_W'(engine_topup_step[c]);
      end
      reach = REACH_W'(engine_topup_nodes[c]) + turns;
      reach_room = (reach > REACH_W'(engine_topup_grant[c]) + setup_left)
          ? reach - setup_left - REACH_W'(engine_topup_grant[c]) : '0;
      topup_want[c] = engine_topup_live[c] && !engine_topup_unlimited[c]
          && engine_topup_layers[c] >= 3'd2
          && engine_topup_grant[c] >= nodes_t'(engine_topup_avg[c])
          && engine_topup_grant[c] < nodes_t'(engine_topup_cap[c])
          && left <= nodes_t'(TOPUP_AHEAD) && reach_room != '0;
      topup_room[c] = (room > nodes_t'(TOPUP_MAX)) ? topup_t'(TOPUP_MAX) : topup_t'(room);
      if (reach_room < REACH_W'(topup_room[c])) begin
        topup_room[c] = topup_t'(reach_room);
      end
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
