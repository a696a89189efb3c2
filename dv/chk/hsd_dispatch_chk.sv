// Assertions on the budget pool, the load bus and slot reservation.
module hsd_dispatch_chk
  import hsd_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           rotate_dispatch_valid,
    input logic                           dispatch_rotate_ready,
    input rot_out_t                       rotate_dispatch_re,
    input logic         [NUM_ENGINES-1:0] engine_dispatch_ready,
    input logic         [NUM_ENGINES-1:0] dispatch_engine_load_valid,
    input eng_load_t                      dispatch_engine_load,
    input logic         [NUM_ENGINES-1:0] engine_dispatch_topup_req,
    input topup_t       [NUM_ENGINES-1:0] engine_dispatch_topup_need,
    input logic         [NUM_ENGINES-1:0] dispatch_engine_topup_valid,
    input topup_t                         dispatch_engine_topup_nodes,
    input logic                           dispatch_llr_erase_valid,
    input logic                           llr_dispatch_erase_ready,
    input re_tag_t                        dispatch_llr_erase_tag,
    input logic                           egress_dispatch_free,
    input logic         [     POOL_W-1:0] ctrl_dispatch_pool_max,
    input logic                           ctrl_dispatch_pool_load,
    input logic         [     POOL_W-1:0] dispatch_ctrl_pool_free,
    input logic         [     POOL_W-1:0] dispatch_ctrl_pool_lent,
    input logic                           ingest_cap_valid,
    input budget_t                        ingest_cap,
    input logic                           llr_dispatch_credit_valid,
    input pool_credit_t                   llr_dispatch_credit,
    input logic                           dispatch_apr_wr_en,
    input logic         [     SLOT_W-1:0] dispatch_apr_wr_slot,
    input llr_bytes_t                     dispatch_apr_wr_bytes,
    input time_t                          ingest_now
);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  logic    loading;
  re_cfg_t load_cfg;

  assign loading  = |dispatch_engine_load_valid;
  assign load_cfg = dispatch_engine_load.rot.tag.cfg;

  // POOL
  // The ceiling is the value taken at the last reload, because the register
  // can change one cycle ahead of its reload pulse.
  logic              ceiling_init_q;
  logic [POOL_W-1:0] ceiling_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ceiling_init_q <= 1'b1;
      ceiling_q <= '0;
    end else begin
      ceiling_init_q <= 1'b0;
      if (ceiling_init_q || ctrl_dispatch_pool_load) begin
        ceiling_q <= ctrl_dispatch_pool_max;
      end
    end
  end

  a_pool_ceiling :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1 || ceiling_init_q) {1'b0, dispatch_ctrl_pool_free} + {1'b0, dispatch_ctrl_pool_lent} <=
      {1'b0, ceiling_q})
  else fail("a_pool_ceiling");

  // LOAD BUS
  a_load_one_hot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) $onehot0(
      dispatch_engine_load_valid
  ))
  else fail("a_load_one_hot");

  a_load_to_ready :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) (dispatch_engine_load_valid & ~engine_dispatch_ready) == '0)
  else fail("a_load_to_ready");

  a_load_not_erased :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) loading |-> !dispatch_engine_load.rot.tag.erased)
  else fail("a_load_not_erased");

  a_grant_cap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) loading &&
      !load_cfg.unlimited |-> dispatch_engine_load.grant <= nodes_t'(load_cfg.cap))
  else fail("a_grant_cap");

  a_grant_layers :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) loading |-> dispatch_engine_load.grant >= nodes_t'(load_cfg.layers))
  else fail("a_grant_layers");

  a_grant_unlimited :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) loading && load_cfg.unlimited |-> dispatch_engine_load.grant == NODE_LIMIT)
  else fail("a_grant_unlimited");

  a_cap_eff :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) loading && !load_cfg.unlimited |-> dispatch_engine_load.cap_eff <= load_cfg.cap)
  else fail("a_cap_eff");

  a_erase_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) dispatch_llr_erase_valid &&
      !llr_dispatch_erase_ready |=> dispatch_llr_erase_valid && $stable(
      dispatch_llr_erase_tag
  ))
  else fail("a_erase_held");

  // REORDER SLOTS
  // Slots are freed in slot order, so a pointer stands for egress.
  logic [ROB_SLOTS-1:0] reserved_q;
  logic [   SLOT_W-1:0] free_ptr_q;
  logic [   SLOT_W-1:0] take_slot;
  logic                 taking;

  assign taking    = rotate_dispatch_valid && dispatch_rotate_ready;
  assign take_slot = rotate_dispatch_re.tag.seq[SLOT_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
      free_ptr_q <= '0;
    end else begin
      if (egress_dispatch_free) begin
        reserved_q[free_ptr_q] <= 1'b0;
        free_ptr_q <= free_ptr_q + SLOT_W'(1);
      end
      if (taking) begin
        reserved_q[take_slot] <= 1'b1;
      end
    end
  end

  a_slot_once :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1)
      taking |-> !reserved_q[take_slot] || (egress_dispatch_free && free_ptr_q == take_slot))
  else fail("a_slot_once");

  a_free_reserved :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) egress_dispatch_free |-> reserved_q[free_ptr_q])
  else fail("a_free_reserved");

  a_input_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) rotate_dispatch_valid && !dispatch_rotate_ready |=> rotate_dispatch_valid && $stable(
      rotate_dispatch_re
  ))
  else fail("a_input_held");

  // POOL ACCOUNTING
  // Budgeted REs loaded but not yet credited, and the sum of their lent parts
  localparam int unsigned CAP_MAX = 512;
  localparam int unsigned POOL_MAX_MIN = 512;

  function automatic logic [POOL_W-1:0] over_avg(input nodes_t value, input budget_t avg);
    return (value > nodes_t'(avg)) ? POOL_W'(value - nodes_t'(avg)) : '0;
  endfunction

  logic              load_budgeted;
  logic              credit_budgeted;
  logic              topup_served;
  logic [POOL_W-1:0] topup_lent;
  logic [POOL_W-1:0] credit_over;
  logic [       1:0] inside_q;
  logic [  SLOT_W:0] loaded_q;
  logic [  POOL_W:0] loaded_over_q;
  logic              credit_q;
  logic [POOL_W-1:0] credit_over_q;
  logic [POOL_W-1:0] credit_return_q;
  logic              idle;

  assign load_budgeted = loading && !load_cfg.unlimited;
  assign credit_budgeted = llr_dispatch_credit_valid && !llr_dispatch_credit.unlimited;
  assign credit_over = over_avg(llr_dispatch_credit.grant, llr_dispatch_credit.avg);
  assign idle = inside_q == '0 && loaded_q == '0 && !credit_q;
  assign topup_served = |dispatch_engine_topup_valid;
  assign topup_lent = topup_served ? POOL_W'(dispatch_engine_topup_nodes) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inside_q <= '0;
      loaded_q <= '0;
      loaded_over_q <= '0;
      credit_q <= 1'b0;
    end else begin
      inside_q <= inside_q + 2'(taking)
                  - 2'(loading || (dispatch_llr_erase_valid && llr_dispatch_erase_ready));
      loaded_q <= loaded_q + (SLOT_W + 1)'(load_budgeted) - (SLOT_W + 1)'(credit_budgeted);
      loaded_over_q <= loaded_over_q + (load_budgeted ? (POOL_W + 1)'(over_avg(
          dispatch_engine_load.grant, load_cfg.avg
      )) : '0) + (POOL_W + 1)'(topup_lent) - (credit_budgeted ? (POOL_W + 1)'(credit_over) : '0);
      credit_q <= credit_budgeted;
    end
  end

  always_ff @(posedge clk) begin
    credit_over_q   <= credit_over;
    credit_return_q <= POOL_W'(llr_dispatch_credit.grant - llr_dispatch_credit.nodes);
  end

  // Descriptors keep L <= AVG <= CAP <= 512, credits come only for budgeted
  // REs still out, and POOL_MAX moves only while nothing is in flight. An
  // engine asks for 1 to 32 nodes, and only for an RE not yet credited.
  logic topup_need_ok;

  always_comb begin
    topup_need_ok = 1'b1;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_dispatch_topup_req[engine] && !(engine_dispatch_topup_need[engine]
                                                 inside {[topup_t'(1) : topup_t'(TOPUP_MAX)]})) begin
        topup_need_ok = 1'b0;
      end
    end
  end

  a_input_cfg :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) rotate_dispatch_valid |-> rotate_dispatch_re.tag.cfg.layers
      inside {[3'd1 : 3'(MAX_LAYERS)]} && budget_t'(rotate_dispatch_re.tag.cfg.layers) <=
      rotate_dispatch_re.tag.cfg.avg && rotate_dispatch_re.tag.cfg.avg <=
      rotate_dispatch_re.tag.cfg.cap && rotate_dispatch_re.tag.cfg.cap <= budget_t'(CAP_MAX))
  else fail("a_input_cfg");

  a_cap_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) ingest_cap_valid |-> ingest_cap inside {[budget_t'(1) : budget_t'(CAP_MAX)]})
  else fail("a_cap_range");

  a_credit_known :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) credit_budgeted |-> loaded_q != '0 && (POOL_W + 1)'(credit_over) <= loaded_over_q &&
      (loaded_q != (SLOT_W + 1)'(1) || (POOL_W + 1)'(credit_over) == loaded_over_q) &&
      llr_dispatch_credit.grant <= nodes_t'(CAP_MAX) &&
      llr_dispatch_credit.nodes <= llr_dispatch_credit.grant)
  else fail("a_credit_known");

  a_reload_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) ctrl_dispatch_pool_load |-> idle)
  else fail("a_reload_idle");

  a_topup_need :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) topup_need_ok)
  else fail("a_topup_need");

  a_topup_live :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) engine_dispatch_topup_req != '0 |-> loaded_q > (SLOT_W + 1)'(credit_budgeted))
  else fail("a_topup_live");

  a_max_range :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) ctrl_dispatch_pool_max >= POOL_W'(POOL_MAX_MIN))
  else fail("a_max_range");

  a_max_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) ctrl_dispatch_pool_max != $past(
      ctrl_dispatch_pool_max
  ) |-> idle)
  else fail("a_max_idle");

  // TRIM
  // The grant counts the turns that start before the finish-by time, the
  // first up to four cycles after the load, with the time base taken as its
  // value of the cycle before plus one. Set-up turns count no node, and an RE
  // at the floor of L nodes sets up level 0 alone.
  time_t now_before_q;

  always_ff @(posedge clk) begin
    now_before_q <= ingest_now;
  end

  function automatic nodes_t trim_expect(input re_cfg_t cfg, input time_t finish_by, input time_t now);
    int left;
    int turns;
    int setup;
    int nodes;
    left = int'($signed(finish_by - now));
    turns = (left < 1) ? 0 : (left - 1) / 4;
    setup = cfg.soft_en ? int'(cfg.layers) : (cfg.layers > 3'd1) ? int'(cfg.layers) - 1 : 1;
    nodes = int'(cfg.layers) - 1 + ((turns - setup > 1) ? turns - setup : 1);
    return (nodes < int'(cfg.avg)) ? nodes_t'(nodes) : nodes_t'(cfg.avg);
  endfunction

  // Pool step: the completion, then the dispatch, which lends nothing and
  // gives the rest of A of a trimmed grant to P, then a top-up of
  // min(32, need, P)
  logic                reload;
  logic                dispatching;
  logic                trimmed;
  logic   [  POOL_W:0] lent_credited;
  logic   [  POOL_W:0] free_credited;
  logic   [  POOL_W:0] free_room;
  logic   [POOL_W+1:0] free_returned;
  logic   [  POOL_W:0] free_dispatched;
  nodes_t              grant_expect;
  logic                topup_due;
  topup_t              need_served;
  logic   [  POOL_W:0] topup_expect;
  logic   [  POOL_W:0] topup_moved;
  logic                step_q;
  logic   [  POOL_W:0] free_expect_q;
  logic   [  POOL_W:0] lent_expect_q;

  assign reload = ceiling_init_q || ctrl_dispatch_pool_load;
  assign dispatching = load_budgeted;
  assign lent_credited = credit_q ? {1'b0, dispatch_ctrl_pool_lent} - {1'b0, credit_over_q}
                                  : {1'b0, dispatch_ctrl_pool_lent};
  assign free_room = {1'b0, ctrl_dispatch_pool_max} - lent_credited;
  assign free_credited = !credit_q ? {1'b0, dispatch_ctrl_pool_free}
      : ({1'b0, dispatch_ctrl_pool_free} + {1'b0, credit_return_q} < free_room)
      ? {1'b0, dispatch_ctrl_pool_free} + {1'b0, credit_return_q} : free_room;
  assign grant_expect = trim_expect(load_cfg, dispatch_engine_load.finish_by, now_before_q + time_t'(1));
  assign trimmed = dispatching && grant_expect < nodes_t'(load_cfg.avg);
  assign free_returned = {1'b0, free_credited} + (POOL_W + 2)'(nodes_t'(load_cfg.avg) - grant_expect);
  assign free_dispatched = !trimmed ? free_credited
      : (free_returned < {1'b0, free_room}) ? free_returned[POOL_W:0] : free_room;

  always_comb begin
    need_served = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (dispatch_engine_topup_valid[engine]) begin
        need_served = engine_dispatch_topup_need[engine];
      end
    end
  end

  assign topup_due = engine_dispatch_topup_req != '0 && !reload && free_dispatched != '0;

  always_comb begin
    topup_expect = (POOL_W + 1)'(TOPUP_MAX);
    if ((POOL_W + 1)'(need_served) < topup_expect) topup_expect = (POOL_W + 1)'(need_served);
    if (free_dispatched < topup_expect) topup_expect = free_dispatched;
  end

  assign topup_moved = topup_due ? topup_expect : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
    end else begin
      step_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (reload) begin
      free_expect_q <= {1'b0, ctrl_dispatch_pool_max} - lent_credited;
      lent_expect_q <= lent_credited;
    end else begin
      free_expect_q <= free_dispatched - topup_moved;
      lent_expect_q <= lent_credited + topup_moved;
    end
  end

  a_pool_step :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) step_q |-> {1'b0, dispatch_ctrl_pool_free} == free_expect_q &&
      {1'b0, dispatch_ctrl_pool_lent} == lent_expect_q)
  else fail("a_pool_step");

  // Pool shortfall: nodes that P + B lacks of the ceiling. A completion adds
  // n - min(g, A), a trimmed dispatch takes A - g off, and the clamp at the
  // ceiling keeps the count at 0 or more.
  logic [POOL_W+1:0] short_plus;
  logic [POOL_W+1:0] short_minus;
  logic [  POOL_W:0] short_q;

  assign short_plus = {1'b0, short_q} + (credit_q ? (POOL_W + 2)'(credit_over_q) : '0);
  assign short_minus = (credit_q ? (POOL_W + 2)'(credit_return_q) : '0)
      + (trimmed ? (POOL_W + 2)'(nodes_t'(load_cfg.avg) - grant_expect) : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      short_q <= '0;
    end else if (reload) begin
      short_q <= '0;
    end else begin
      short_q <= (short_plus > short_minus) ? (POOL_W + 1)'(short_plus - short_minus) : '0;
    end
  end

  a_pool_total :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1 || ceiling_init_q) (POOL_W + 2)'(dispatch_ctrl_pool_free) +
      (POOL_W + 2)'(dispatch_ctrl_pool_lent) + (POOL_W + 2)'(short_q) == (POOL_W + 2)'(ceiling_q))
  else fail("a_pool_total");

  a_pool_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1 || ceiling_init_q) idle |-> dispatch_ctrl_pool_lent == '0 &&
      (POOL_W + 2)'(dispatch_ctrl_pool_free) + (POOL_W + 2)'(short_q) == (POOL_W + 2)'(ceiling_q))
  else fail("a_pool_idle");

  a_grant_first :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) dispatching |-> dispatch_engine_load.grant == grant_expect)
  else fail("a_grant_first");

  // A broadcast that lowers the C' of the RE in the load register holds its
  // load, so the engine never lowers the finish-by time under a new grant.
  a_load_not_lowered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) dispatching |-> !ingest_cap_valid || ingest_cap >= dispatch_engine_load.cap_eff)
  else fail("a_load_not_lowered");

  a_lent_no_wrap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) (!credit_q || credit_over_q <= dispatch_ctrl_pool_lent) &&
      lent_credited + (POOL_W + 1)'(topup_lent) <= {1'b0, ceiling_q})
  else fail("a_lent_no_wrap");

  a_free_no_wrap :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) lent_credited <= {1'b0, ctrl_dispatch_pool_max} &&
      (reload || (POOL_W + 1)'(topup_lent) <= free_dispatched))
  else fail("a_free_no_wrap");

  a_lent_sum :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) (POOL_W + 2)'(dispatch_ctrl_pool_lent) ==
      (POOL_W + 2)'(loaded_over_q) + (credit_q ? (POOL_W + 2)'(credit_over_q) : '0))
  else fail("a_lent_sum");


  // TOP-UPS
  a_topup_one_hot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) $onehot0(
      dispatch_engine_topup_valid
  ))
  else fail("a_topup_one_hot");

  a_topup_to_requester :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) (dispatch_engine_topup_valid & ~engine_dispatch_topup_req) == '0)
  else fail("a_topup_to_requester");

  a_topup_waits_on_empty :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) topup_served == topup_due)
  else fail("a_topup_waits_on_empty");

  a_topup_amount :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) topup_served |-> (POOL_W + 1)'(dispatch_engine_topup_nodes) == topup_expect)
  else fail("a_topup_amount");

  // The ports do not say which context asks, so a top-up is held to the need
  // of its engine, which is min(32, C - g) of the asking RE.
  a_topup_within_need :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) topup_served |-> dispatch_engine_topup_nodes <= need_served)
  else fail("a_topup_within_need");

  // COVER POINTS
  // An RE stays in its engine for its set-up turns, its first leaf and its
  // completion turn, so a rank-4 RE is still searching 16 cycles after its load.
  localparam int unsigned RANK4_HELD = 4 * MAX_LAYERS;
  localparam int unsigned SINCE_W = $clog2(RANK4_HELD + 1);

  logic [SINCE_W-1:0] since_rank4_q;
  logic [        3:0] rank4_qm_q;
  logic [   SLOT_W:0] slots_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_rank4_q <= SINCE_W'(RANK4_HELD);
      rank4_qm_q <= '0;
      slots_held_q <= '0;
    end else begin
      if (loading && load_cfg.layers == 3'(MAX_LAYERS)) begin
        since_rank4_q <= '0;
        rank4_qm_q <= load_cfg.qm;
      end else if (since_rank4_q != SINCE_W'(RANK4_HELD)) begin
        since_rank4_q <= since_rank4_q + SINCE_W'(1);
      end
      slots_held_q <= slots_held_q + (SLOT_W + 1)'(taking) - (SLOT_W + 1)'(egress_dispatch_free);
    end
  end

  // Egress frees only the slot of an RE that has left the dispatcher and,
  // if budgeted, been credited
  a_free_after_credit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1)
      egress_dispatch_free |-> {1'b0, slots_held_q} > (SLOT_W + 2)'(inside_q) + {1'b0, loaded_q})
  else fail("a_free_after_credit");

  // Requirements' corner cases
  c_rank1_during_rank4 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      loading && load_cfg.layers == 3'd1 && since_rank4_q != SINCE_W'(RANK4_HELD));

  c_rank2_during_rank4 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      loading && load_cfg.layers == 3'd2 && since_rank4_q != SINCE_W'(RANK4_HELD));

  c_qm_change_during_rank4 :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      loading && since_rank4_q != SINCE_W'(RANK4_HELD) && load_cfg.qm != rank4_qm_q);

  c_slots_all_reserved :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      slots_held_q == (SLOT_W + 1)'(ROB_SLOTS) && rotate_dispatch_valid && !dispatch_rotate_ready);

  // Pool
  c_topup_short :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      topup_served && dispatch_engine_topup_nodes < need_served);

  c_credit_dispatch_topup :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      llr_dispatch_credit_valid && loading && topup_served);

  // Requests that meet
  c_cap_broadcast_at_load :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) ingest_cap_valid && loading);

  c_erase_passed :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dispatch_llr_erase_valid && llr_dispatch_erase_ready);

  // COVER
  c_topup_refused_empty :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) engine_dispatch_topup_req != '0 && !reload && free_dispatched == '0);

  c_idle_short :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) idle && short_q != '0);

  c_short_clamp :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) short_q != '0 && short_minus > short_plus);

  // A PRIORI WRITES
  // Every reservation writes its slot's entry in the next cycle, and the
  // slots of consecutive writes are consecutive, so they alternate banks.
  logic              reserve_q;
  logic [SLOT_W-1:0] reserve_slot_q;
  logic              written_q;
  logic [SLOT_W-1:0] written_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= 1'b0;
      written_q <= 1'b0;
    end else begin
      reserve_q <= rotate_dispatch_valid && dispatch_rotate_ready;
      written_q <= written_q || dispatch_apr_wr_en;
    end
  end

  llr_bytes_t reserve_bytes_q;  // the bytes the entry must get

  always_ff @(posedge clk) begin
    reserve_slot_q <= rotate_dispatch_re.tag.seq[SLOT_W-1:0];
    reserve_bytes_q <= rotate_dispatch_re.tag.erased ? '0 : rotate_dispatch_re.la;
    if (dispatch_apr_wr_en) begin
      written_slot_q <= dispatch_apr_wr_slot;
    end
  end

  a_apr_write_reserved :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      dispatch_apr_wr_en == reserve_q)
  else fail("a_apr_write_reserved");

  a_apr_write_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      dispatch_apr_wr_en |-> dispatch_apr_wr_slot == reserve_slot_q)
  else fail("a_apr_write_slot");

  // An erased RE leaves zeros in the a priori RAM
  a_apr_write_bytes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      dispatch_apr_wr_en |-> dispatch_apr_wr_bytes == reserve_bytes_q)
  else fail("a_apr_write_bytes");

  a_apr_slots_in_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      dispatch_apr_wr_en && written_q |-> dispatch_apr_wr_slot == written_slot_q + SLOT_W'(1))
  else fail("a_apr_slots_in_order");

  c_grant_trimmed :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) trimmed);

endmodule

bind hsd_dispatch hsd_dispatch_chk u_hsd_dispatch_chk (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .rotate_dispatch_valid      (rotate_dispatch_valid),
    .dispatch_rotate_ready      (dispatch_rotate_ready),
    .rotate_dispatch_re         (rotate_dispatch_re),
    .engine_dispatch_ready      (engine_dispatch_ready),
    .dispatch_engine_load_valid (dispatch_engine_load_valid),
    .dispatch_engine_load       (dispatch_engine_load),
    .engine_dispatch_topup_req  (engine_dispatch_topup_req),
    .engine_dispatch_topup_need (engine_dispatch_topup_need),
    .dispatch_engine_topup_valid(dispatch_engine_topup_valid),
    .dispatch_engine_topup_nodes(dispatch_engine_topup_nodes),
    .dispatch_llr_erase_valid   (dispatch_llr_erase_valid),
    .llr_dispatch_erase_ready   (llr_dispatch_erase_ready),
    .dispatch_llr_erase_tag     (dispatch_llr_erase_tag),
    .egress_dispatch_free       (egress_dispatch_free),
    .ctrl_dispatch_pool_max     (ctrl_dispatch_pool_max),
    .ctrl_dispatch_pool_load    (ctrl_dispatch_pool_load),
    .dispatch_ctrl_pool_free    (dispatch_ctrl_pool_free),
    .dispatch_ctrl_pool_lent    (dispatch_ctrl_pool_lent),
    .ingest_cap_valid           (ingest_cap_valid),
    .ingest_cap                 (ingest_cap),
    .llr_dispatch_credit_valid  (llr_dispatch_credit_valid),
    .llr_dispatch_credit        (llr_dispatch_credit),
    .dispatch_apr_wr_en         (dispatch_apr_wr_en),
    .dispatch_apr_wr_slot       (dispatch_apr_wr_slot),
    .dispatch_apr_wr_bytes      (dispatch_apr_wr_bytes),
    .ingest_now                 (ingest_now)
);
