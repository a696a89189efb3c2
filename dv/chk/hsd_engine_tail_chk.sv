// Assertions and cover points of the tail rule in the search engine.
module hsd_engine_tail_chk
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic llr_engine_grant,
    input eng_done_t engine_llr_done,
    input logic [CTX_W-1:0] ctx1,
    input nodes_t [NUM_CTX-1:0] nodes_q,
    input logic [NUM_CTX-1:0] unlimited,
    input budget_t [NUM_CTX-1:0] avg,
    input logic [NUM_CTX-1:0][2:0] layers,
    input logic engine_dispatch_topup_req,
    input logic [CTX_W-1:0] topup_ctx_q,
    input logic dispatch_engine_topup_valid,
    input logic [NUM_CTX-1:0] live,
    input logic [NUM_CTX-1:0] setup,
    input logic [NUM_CTX-1:0][SETUP_W-1:0] step,
    input logic [NUM_CTX-1:0] soft_re,  // a soft RE sets up one level more
    input nodes_t [NUM_CTX-1:0] grant,  // with every top-up served
    input budget_t [NUM_CTX-1:0] cap,
    input time_t [NUM_CTX-1:0] finish_by,
    input time_t now,
    input logic topup_found,  // a new request is chosen
    input topup_t engine_dispatch_topup_need,
    input logic bound_valid_s1,
    input logic [MAX_LAYERS-1:0] bound_above_s1,
    input logic bound_tail_s1,
    input dist_t bound_ml_dist_s1,
    input dist_t bound_ped_s2,
    input logic bound_pass_s3,
    input dist_t bound_rel_base_s3,
    input dist_t [1:0] bound_rel_clip_s3,
    input dist_t bound_above_s2,
    input dist_t bound_base_s2  // before the clip to D
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // SWITCH
  // A budgeted RE is in its tail from the turn that starts with n >= A, and
  // D replaces its counter distances above the leaf level.
  logic tail1, switch1;

  assign tail1 = bound_valid_s1 && !unlimited[ctx1] && nodes_q[ctx1] >= nodes_t'(avg[ctx1])
      && !bound_above_s1[1];
  assign switch1 = bound_valid_s1 && !unlimited[ctx1] && nodes_q[ctx1] == nodes_t'(avg[ctx1]);

  tail_flag_of_context :
  assert property (bound_valid_s1 |-> bound_tail_s1 == tail1);

  // The turn's own test and thresholds, two stages on
  logic valid2, valid3, tail2, tail3;
  dist_t ml_dist2, ml_dist3, ped3, rel_ml3, base3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid2 <= 1'b0;
      valid3 <= 1'b0;
    end else begin
      valid2 <= bound_valid_s1;
      valid3 <= valid2;
    end
  end

  always_ff @(posedge clk) begin
    if (bound_valid_s1) begin
      tail2 <= tail1;
      ml_dist2 <= bound_ml_dist_s1;
    end
    if (valid2) begin
      tail3 <= tail2;
      ml_dist3 <= ml_dist2;
      ped3 <= bound_ped_s2;
      rel_ml3 <= dist_above(ml_dist2, bound_above_s2);
      base3 <= bound_base_s2;
    end
  end

  // A node passes exactly when it lies below D, and the selection keeps
  // only candidates below D, because D is every threshold it compares with.
  a_tail_pass_below_ml :
  assert property (valid3 && tail3 |-> bound_pass_s3 == (ped3 < ml_dist3));

  a_tail_base_at_ml :
  assert property (valid3 && tail3 |-> bound_rel_base_s3 == rel_ml3);

  a_tail_clip_at_ml :
  assert property (valid3 && tail3 |-> bound_rel_clip_s3[0] == rel_ml3
                   && bound_rel_clip_s3[1] == rel_ml3);

  // TOP-UP RULE
  // A context asks with L >= 2, A <= g < C, g - n <= 8 and g below its reach,
  // the count after every turn that starts before the finish-by time from the
  // start of its turn in flight, less its set-up turns still to come. The
  // need is min(32, C - g, reach - g) when the request is chosen.
  logic [NUM_CTX-1:0] ask_c, ask_q;
  logic found_q;
  topup_t [NUM_CTX-1:0] need_c, need_q;

  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      int before_finish, turns, reach, room;
      logic [CTX_W-1:0] phase;  // cycles since the turn in flight started
      phase = ctx1 - CTX_W'(c);
      before_finish = int'($signed(finish_by[c] - now)) + int'(phase);
      turns = (before_finish > 0) ? (before_finish + 3) / 4 : 0;
      reach = int'(nodes_q[c]) + turns
          - (setup[c] ? int'(layers[c]) - 1 + int'(soft_re[c]) - int'(step[c]) : 0);
      room = int'(cap[c]) - int'(grant[c]);
      if (reach - int'(grant[c]) < room) room = reach - int'(grant[c]);
      if (room > int'(TOPUP_MAX)) room = int'(TOPUP_MAX);
      ask_c[c] = live[c] && !unlimited[c] && layers[c] >= 3'd2 && grant[c] >= nodes_t'(avg[c])
          && grant[c] < nodes_t'(cap[c]) && grant[c] - nodes_q[c] <= nodes_t'(TOPUP_AHEAD)
          && int'(grant[c]) < reach;
      need_c[c] = (room > 0) ? topup_t'(room) : '0;
    end
  end

  always_ff @(posedge clk) begin
    ask_q   <= ask_c;
    need_q  <= need_c;
    found_q <= topup_found;
  end

  a_topup_ask_rule :
  assert property (engine_dispatch_topup_req |-> ask_q[topup_ctx_q]);

  // A request left unserved stays up until its RE ends or the rule stops it,
  // as a cap broadcast that moves the finish-by time can
  logic [CTX_W-1:0] asked_ctx_q;

  always_ff @(posedge clk) begin
    if (engine_dispatch_topup_req) begin
      asked_ctx_q <= topup_ctx_q;
    end
  end

  a_topup_held :
  assert property (engine_dispatch_topup_req && !dispatch_engine_topup_valid ##1
                   !engine_dispatch_topup_req |-> ##[0:1] (!live[asked_ctx_q] || !ask_q[asked_ctx_q]));

  a_topup_need_stable :
  assert property (engine_dispatch_topup_req && !dispatch_engine_topup_valid ##1
                   engine_dispatch_topup_req && topup_ctx_q == asked_ctx_q |->
                   $stable(
      engine_dispatch_topup_need
  ));

  a_topup_need_rule :
  assert property (engine_dispatch_topup_req && found_q |->
                   engine_dispatch_topup_need == need_q[topup_ctx_q]);

  // CAP AND FLAG
  // The record is on the port in the cycle after its grant
  completion_within_cap :
  assert property (llr_engine_grant ##1 !engine_llr_done.tag.cfg.unlimited |->
                   engine_llr_done.nodes <= engine_llr_done.grant
                   && engine_llr_done.grant <= engine_llr_done.held
                   && engine_llr_done.held <= nodes_t'(engine_llr_done.tag.cfg.cap));

  completion_tail_flag :
  assert property (llr_engine_grant |=> engine_llr_done.tail == (!engine_llr_done.tag.cfg.unlimited
                   && engine_llr_done.nodes > nodes_t'(engine_llr_done.tag.cfg.avg)));

  // COVER
  tail_switch_cover :
  cover property (switch1);

  tail_switch_first_leaf_cover :
  cover property (switch1 && nodes_t'(avg[ctx1]) == nodes_t'(layers[ctx1]));

  tail_switch_topup_asked_cover :
  cover property (switch1 && engine_dispatch_topup_req && topup_ctx_q == ctx1
                  && !dispatch_engine_topup_valid);

  // A node under the base that the tail turns away
  tail_failed_node_cover :
  cover property (valid3 && tail3 && !bound_pass_s3 && ped3 < base3);

endmodule

bind hsd_engine hsd_engine_tail_chk u_tail_chk (
    .clk(clk),
    .rst_n(rst_n),
    .llr_engine_grant(llr_engine_grant),
    .engine_llr_done(engine_llr_done),
    .ctx1(ctx1),
    .nodes_q(nodes_q),
    .unlimited({
      re_q[3].tag.cfg.unlimited,
      re_q[2].tag.cfg.unlimited,
      re_q[1].tag.cfg.unlimited,
      re_q[0].tag.cfg.unlimited
    }),
    .avg({re_q[3].tag.cfg.avg, re_q[2].tag.cfg.avg, re_q[1].tag.cfg.avg, re_q[0].tag.cfg.avg}),
    .layers({
      re_q[3].tag.cfg.layers, re_q[2].tag.cfg.layers, re_q[1].tag.cfg.layers, re_q[0].tag.cfg.layers
    }),
    .engine_dispatch_topup_req(engine_dispatch_topup_req),
    .topup_ctx_q(topup_ctx_q),
    .dispatch_engine_topup_valid(dispatch_engine_topup_valid),
    .live({
      mode_q[3] inside {CTX_SETUP, CTX_RUN},
      mode_q[2] inside {CTX_SETUP, CTX_RUN},
      mode_q[1] inside {CTX_SETUP, CTX_RUN},
      mode_q[0] inside {CTX_SETUP, CTX_RUN}
    }),
    .setup({
      mode_q[3] == CTX_SETUP, mode_q[2] == CTX_SETUP, mode_q[1] == CTX_SETUP, mode_q[0] == CTX_SETUP
    }),
    .step({pos_q[3].step, pos_q[2].step, pos_q[1].step, pos_q[0].step}),
    .soft_re({
      re_q[3].tag.cfg.soft_en,
      re_q[2].tag.cfg.soft_en,
      re_q[1].tag.cfg.soft_en,
      re_q[0].tag.cfg.soft_en
    }),
    .grant({re_q[3].grant, re_q[2].grant, re_q[1].grant, re_q[0].grant}),
    .cap({re_q[3].tag.cfg.cap, re_q[2].tag.cfg.cap, re_q[1].tag.cfg.cap, re_q[0].tag.cfg.cap}),
    .finish_by(finish_by_q),
    .now(ingest_now),
    .topup_found(u_topup.topup_found && !u_topup.topup_hold),
    .engine_dispatch_topup_need(engine_dispatch_topup_need),
    .bound_valid_s1(u_bound.engine_bound_valid_s1),
    .bound_above_s1(u_bound.engine_bound_above_s1),
    .bound_tail_s1(u_bound.tail_s1),
    .bound_ml_dist_s1(u_bound.leaf_bound_ml_dist_s1),
    .bound_ped_s2(u_bound.engine_bound_ped_s2),
    .bound_pass_s3(u_bound.bound_engine_pass_s3),
    .bound_rel_base_s3(u_bound.bound_engine_rel_base_s3),
    .bound_rel_clip_s3(u_bound.bound_engine_rel_clip_s3),
    .bound_above_s2(u_bound.engine_bound_above_s2),
    .bound_base_s2(u_bound.base_s2)
);
