// Handshake and occupancy assertions for the search engine.
module hsd_engine_chk
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic dispatch_engine_load_valid,
    input logic engine_dispatch_ready,
    input logic engine_llr_valid,
    input age_t engine_llr_age,
    input logic llr_engine_grant,
    input logic [NUM_CTX-1:0] record_held,
    input logic record_write,
    input logic [1:0] record_ctx,
    input eng_done_t engine_llr_done,
    input logic [NUM_CTX-1:0][1:0] mode_q,
    input nodes_t [NUM_CTX-1:0] nodes_q,
    input logic [NUM_CTX-1:0] unlimited,
    input nodes_t [NUM_CTX-1:0] grant,
    input budget_t [NUM_CTX-1:0] cap,
    input logic engine_dispatch_topup_req,
    input topup_t engine_dispatch_topup_need,
    input logic dispatch_engine_topup_valid,
    input topup_t dispatch_engine_topup_nodes,
    input logic [1:0] topup_ctx_q,
    input logic [NUM_CTX-1:0][1:0] level_q,
    input logic [NUM_CTX-1:0][2:0] layers,
    input logic select4,
    input logic pick_valid4,
    input logic pick_exists4,
    input logic first_turn3,
    input logic [1:0] first_level3,
    input logic first_none3,
    input dist_t [NUM_CTX-1:0] ml_dist,  // by context
    input logic [NUM_CTX-1:0][MAX_SPHERES-1:0] sphere_set,
    input dist_t [NUM_CTX-1:0][MAX_SPHERES-1:0] sphere_bound,
    input logic select3,  // enumeration
    input logic [CANDS-1:0] cand_live3,
    input logic [CANDS-1:0] cand_base3,
    input logic [CANDS-1:0] cand_own3,
    input logic skip4,
    input logic leaf3,
    input logic pass3,
    input logic cut1,
    input time_t ingest_now,
    input time_t now_copy,  // the engine's registered time base
    input logic leaf_commit3,  // leaf processor
    input logic leaf_first3,
    input dist_t leaf_dist3,
    input dist_t leaf_ml_dist3,
    input logic radius4,
    input logic radius_first4,
    input logic radius_new_ml4,
    input logic [MAX_SPHERES-1:0] radius_differs4,
    input logic [MAX_SPHERES-1:0] radius_armed4,
    input logic [MAX_SPHERES-1:0] radius_evidence4,
    input dist_t [MAX_SPHERES-1:0] radius_bound4,
    input dist_t radius_ml_dist4,
    input dist_t [CANDS-1:0] cand_inc3,
    input dist_t [CANDS-1:0] cand_bound3,
    input logic list_write4,
    input logic soft4,
    input logic first_select4,
    input logic setup4,
    input logic [NUM_CTX-1:0] skip_q,  // set-up above the leaf skipped
    input logic turn4,
    input logic skip_turn4,
    input logic finish4,
    input logic [1:0] target4,
    input logic job4,
    input dcost_t [SIDE_MAX-1:0] table_ci4,
    input dcost_t [SIDE_MAX-1:0] table_cq4,
    input logic leaf_soft3,
    input logic [3:0] leaf_qm3,
    input dist_t [LEVEL_BITS-1:0] leaf_counter3
);

  localparam logic [1:0] MODE_FREE = 2'd0;
  localparam logic [1:0] MODE_SETUP = 2'd1;
  localparam logic [1:0] MODE_RUN = 2'd2;
  localparam logic [1:0] MODE_FINISH = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // HANDSHAKES
  load_only_while_ready :
  assert property (dispatch_engine_load_valid |-> engine_dispatch_ready);

  // The offer stays until it is granted, and its age only moves to an older record's
  offer_held :
  assert property (engine_llr_valid && !llr_engine_grant |=> engine_llr_valid);

  offer_moves_older :
  assert property (engine_llr_valid && !llr_engine_grant |=> engine_llr_age == $past(
      engine_llr_age
  ) || age_older(
      engine_llr_age, $past(engine_llr_age)
  ));

  grant_to_offer :
  assert property (llr_engine_grant |-> engine_llr_valid);

  // The record of the cycle after a grant is the offered one or an older one
  completion_offered_age :
  assert property (llr_engine_grant |=> engine_llr_done.tag.seq[AGE_W-1:0] == $past(
      engine_llr_age
  ) || age_older(
      engine_llr_done.tag.seq[AGE_W-1:0], $past(engine_llr_age)
  ));

  completion_within_grant :
  assert property (llr_engine_grant |=> engine_llr_done.nodes <= engine_llr_done.grant);

  completion_one_ending :
  assert property (llr_engine_grant |=> $onehot0(
      {engine_llr_done.done, engine_llr_done.exh, engine_llr_done.cut, engine_llr_done.nlim}
  ));

  // An offer that moves to an older record before its grant
  older_offer_cover :
  cover property (engine_llr_valid && !llr_engine_grant ##1 engine_llr_age != $past(
      engine_llr_age
  ));

  // NODE COUNT
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_ctx
    nodes_within_grant :
    assert property (mode_q[c] != MODE_FREE |-> nodes_q[c] <= (unlimited[c] ? NODE_LIMIT : grant[c]));
  end

  // TOP-UPS
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_cap
    grant_within_cap :
    assert property (mode_q[c] != MODE_FREE && !unlimited[c] |-> grant[c] <= nodes_t'(cap[c]));
  end

  nodes_t topup_grant;
  nodes_t topup_room;

  assign topup_grant = grant[topup_ctx_q];
  assign topup_room  = nodes_t'(cap[topup_ctx_q]) - topup_grant;

  topup_to_requester :
  assert property (dispatch_engine_topup_valid |-> engine_dispatch_topup_req);

  topup_within_need :
  assert property (dispatch_engine_topup_valid |-> dispatch_engine_topup_nodes != '0 &&
      dispatch_engine_topup_nodes <= engine_dispatch_topup_need);

  // Twin of the pool proof's a_topup_cap, which holds the tracked RE alone
  a_topup_cap :
  assert property (dispatch_engine_topup_valid |-> topup_grant + nodes_t'(dispatch_engine_topup_nodes)
      <= nodes_t'(cap[topup_ctx_q]));

  topup_request_rule :
  assert property (engine_dispatch_topup_req |-> mode_q[topup_ctx_q] inside {MODE_SETUP, MODE_RUN}
      && !unlimited[topup_ctx_q] && topup_grant < nodes_t'(cap[topup_ctx_q]) &&
      topup_grant - nodes_q[topup_ctx_q] <= nodes_t'(TOPUP_AHEAD) && nodes_t'(
      engine_dispatch_topup_need
  ) <= ((topup_room > nodes_t'(TOPUP_MAX)) ? nodes_t'(TOPUP_MAX) : topup_room));

  // The tail checker holds the need and a waiting request to the top-up rule

  // TIME BASE
  time_base_exact :
  assert property (now_copy == ingest_now);

  // SEARCH
  for (genvar c = 0; c < NUM_CTX; c++) begin : g_level
    pending_level_in_tree :
    assert property (mode_q[c] == MODE_RUN |-> 3'(level_q[c]) < layers[c]);
  end

  // The picked symbol and the flags that the selection keeps agree
  pick_matches_flags :
  assert property (select4 |-> pick_valid4 == pick_exists4);

  // The first turn of an RE is the leaf of the first descent
  first_turn_at_leaf :
  assert property (first_turn3 |-> first_level3 == '0 && !first_none3);

  // SOFT INPUT
  // A bound takes the costs on top of its increment
  for (genvar c = 0; c < CANDS; c++) begin : g_bound
    bound_not_below_increment :
    assert property (select3 |-> cand_bound3[c] >= cand_inc3[c]);
  end

  // A hard RE writes zero cost tables
  hard_tables_zero :
  assert property (list_write4 && !soft4 |-> table_ci4 == '0 && table_cq4 == '0);

  // The first selections of a level run only in a soft RE's set-up
  first_select_in_soft_setup :
  assert property (first_select4 |-> soft4 && setup4);

  // SET-UP SKIP
  // A context that set up level 0 alone builds no other level in its set-up,
  // never asks for a top-up and ends at its first leaf.
  skip_setup_level_zero :
  assert property (setup4 && skip_turn4 && job4 |-> target4 == '0);

  skip_never_asks :
  assert property (engine_dispatch_topup_req |-> !skip_q[topup_ctx_q]);

  skip_ends_at_first_leaf :
  assert property (turn4 && skip_turn4 |-> finish4);

  skip_cover :
  cover property (turn4 && skip_turn4 && finish4);

  // A soft leaf has the smallest full cost of its level, so no counter-symbol is closer
  for (genvar q = 0; q < LEVEL_BITS; q++) begin : g_soft_leaf
    soft_leaf_nearest :
    assert property (leaf_commit3 && leaf_soft3 && q < int'(leaf_qm3) |-> leaf_counter3[q] >= leaf_dist3);
  end

  // RADIUS
  // A set sphere keeps a radius above zero, so a tie leaf never sets one.
  for (genvar e = 0; e < NUM_CTX; e++) begin : g_radius
    for (genvar s = 0; s < MAX_SPHERES; s++) begin : g_sphere
      sphere_above_ml :
      assert property (sphere_set[e][s] |-> sphere_bound[e][s] > ml_dist[e]);
    end
  end

  // SEARCH COVER
  // A selection passes over a column or row whose minimum fails both tests
  // while it still has symbols left.
  logic [CANDS-1:0] cand_passed3;

  assign cand_passed3 = cand_live3 & ~cand_base3 & ~cand_own3;

  column_skip_cover :
  cover property (select3 && |cand_passed3[SIDE_MAX-1:0]);

  row_skip_cover :
  cover property (select3 && |cand_passed3[CANDS-1:SIDE_MAX]);

  pending_skip_cover :
  cover property (skip4);

  failed_leaf_cover :
  cover property (leaf3 && !pass3);

  finish_by_cut_cover :
  cover property (cut1);

  distance_tie_cover :
  cover property (leaf_commit3 && !leaf_first3 && leaf_dist3 == leaf_ml_dist3);

  // RADIUS COVER
  // An armed sphere with a lowered counter distance is set by a bound above
  // the ML distance and stays armed at a bound equal to it.
  logic [MAX_SPHERES-1:0] babai_sets4, tie_keeps4;

  always_comb begin
    for (int s = 0; s < int'(MAX_SPHERES); s++) begin
      babai_sets4[s] = radius_armed4[s] && radius_evidence4[s]
          && radius_bound4[s] > radius_ml_dist4;
      tie_keeps4[s] = radius_armed4[s] && radius_evidence4[s]
          && radius_bound4[s] == radius_ml_dist4;
    end
  end

  first_leaf_arms_cover :
  cover property (radius4 && radius_first4);

  new_ml_sets_cover :
  cover property (radius4 && !radius_first4 && radius_new_ml4 && |radius_differs4);

  counter_babai_sets_cover :
  cover property (radius4 && !radius_first4 && !radius_new_ml4 && |babai_sets4);

  tie_leaf_stays_armed_cover :
  cover property (radius4 && !radius_first4 && !radius_new_ml4 && |tie_keeps4);

  // OCCUPANCY
  // Every accepted RE is in a context or in a held completion record until
  // its grant.
  logic [3:0] held_q;
  logic [3:0] busy;

  always_comb begin
    busy = '0;
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      busy = busy + 4'(mode_q[c] != MODE_FREE) + 4'(record_held[c]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + 4'(dispatch_engine_load_valid) - 4'(llr_engine_grant);
    end
  end

  no_context_lost :
  assert property (held_q == busy);

  // A held record is read out before its context writes the next one
  record_not_overwritten :
  assert property (record_write |-> !record_held[record_ctx]);

endmodule

bind hsd_engine hsd_engine_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .dispatch_engine_load_valid(dispatch_engine_load_valid),
    .engine_dispatch_ready(engine_dispatch_ready),
    .engine_llr_valid(engine_llr_valid),
    .engine_llr_age(engine_llr_age),
    .llr_engine_grant(llr_engine_grant),
    .engine_llr_done(engine_llr_done),
    .record_held(u_done.held_q),
    .record_write(u_done.u_records.we),
    .record_ctx(u_done.u_records.waddr),
    .mode_q(mode_q),
    .nodes_q(nodes_q),
    .unlimited({
      re_q[3].tag.cfg.unlimited,
      re_q[2].tag.cfg.unlimited,
      re_q[1].tag.cfg.unlimited,
      re_q[0].tag.cfg.unlimited
    }),
    .grant({re_q[3].grant, re_q[2].grant, re_q[1].grant, re_q[0].grant}),
    .cap({re_q[3].tag.cfg.cap, re_q[2].tag.cfg.cap, re_q[1].tag.cfg.cap, re_q[0].tag.cfg.cap}),
    .engine_dispatch_topup_req(engine_dispatch_topup_req),
    .engine_dispatch_topup_need(engine_dispatch_topup_need),
    .dispatch_engine_topup_valid(dispatch_engine_topup_valid),
    .dispatch_engine_topup_nodes(dispatch_engine_topup_nodes),
    .topup_ctx_q(topup_ctx_q),
    .level_q({pos_q[3].level, pos_q[2].level, pos_q[1].level, pos_q[0].level}),
    .layers({
      re_q[3].tag.cfg.layers, re_q[2].tag.cfg.layers, re_q[1].tag.cfg.layers, re_q[0].tag.cfg.layers
    }),
    .select4(u_turn.select),
    .pick_valid4(pick4.valid),
    .pick_exists4(pick_exists4),
    .first_turn3(turn3 && !pos3.started),
    .first_level3(pos3.level),
    .first_none3(pos3.none),
    .ml_dist({
      u_leaf.point_q[3].dml, u_leaf.point_q[2].dml, u_leaf.point_q[1].dml, u_leaf.point_q[0].dml
    }),
    .sphere_set(u_leaf.sphere_set_q),
    .sphere_bound(u_leaf.sphere_q),
    .select3(u_enum.valid_s3),
    .cand_live3(u_enum.live_s3),
    .cand_base3(u_enum.base_s3),
    .cand_own3(u_enum.own_s3),
    .skip4(u_turn.skip),
    .leaf3(leaf3),
    .pass3(pass3),
    .cut1(cut1),
    .ingest_now(ingest_now),
    .now_copy(now_q),
    .leaf_commit3(u_leaf.commit_s3),
    .leaf_first3(u_leaf.engine_leaf_first_s3),
    .leaf_dist3(u_leaf.leaf_s3),
    .leaf_ml_dist3(u_leaf.dml_s3),
    .radius4(u_leaf.radius_s4),
    .radius_first4(u_leaf.first_s4),
    .radius_new_ml4(u_leaf.new_ml_s4),
    .radius_differs4(u_leaf.sphere_differs_s4),
    .radius_armed4(u_leaf.armed_s4),
    .radius_evidence4(u_leaf.sphere_leaf_down_s4 | u_leaf.sphere_counter_down_s4),
    .radius_bound4(u_leaf.sphere_bound_s4),
    .radius_ml_dist4(u_leaf.dml_old_s4),
    .cand_inc3(u_enum.inc_s3),
    .cand_bound3(u_enum.bound_s3),
    .list_write4(list_write4),
    .soft4(cfg4.soft_en),
    .first_select4(first_select4),
    .setup4(setup4),
    .skip_q({pos_q[3].skip, pos_q[2].skip, pos_q[1].skip, pos_q[0].skip}),
    .turn4(turn4),
    .skip_turn4(pos4.skip),
    .finish4(finish4),
    .target4(target4),
    .job4(job4),
    .table_ci4(ci4),
    .table_cq4(cq4),
    .leaf_soft3(cfg3.soft_en),
    .leaf_qm3(cfg3.qm),
    .leaf_counter3(u_leaf.counter_s3)
);
