// Formal harness of the budget pool inside the dispatcher.
module hsd_dispatch_formal
  import hsd_pkg::*;
(
    input logic                           clk,
    input logic                           rotate_dispatch_valid,
    input rot_out_t                       rotate_dispatch_re,
    input rentry_t                        rstore_dispatch_rd_data,
    input logic         [NUM_ENGINES-1:0] engine_dispatch_ready,
    input logic         [NUM_ENGINES-1:0] engine_dispatch_topup_req,
    input topup_t       [NUM_ENGINES-1:0] engine_dispatch_topup_need,
    input logic                           llr_dispatch_erase_ready,
    input logic                           llr_dispatch_credit_valid,
    input pool_credit_t                   llr_dispatch_credit,
    input logic                           egress_dispatch_free,
    input time_t                          ingest_now,
    input logic                           ingest_cap_valid,
    input budget_t                        ingest_cap,
    input logic         [      SEQ_W-1:0] ingest_cap_seq,
    input logic         [     POOL_W-1:0] ctrl_dispatch_pool_max,
    input logic                           ctrl_dispatch_pool_load,
    input logic                           track_load,
    input logic                           track_asks,
    input logic                           track_credit
);

  localparam int unsigned LOADED_W = SLOT_W + 1;
  localparam int unsigned ENG_W = $clog2(NUM_ENGINES);
  localparam int unsigned CAP_MAX = 512;
  localparam int unsigned POOL_MAX_MIN = 512;

  // RESET
  logic rst_n = 1'b0;
  logic first_q;

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    first_q <= !rst_n;
  end

  logic                        dispatch_rotate_ready;
  logic                        dispatch_rstore_rd_en;
  logic      [      GRP_W-1:0] dispatch_rstore_rd_grp;
  logic                        dispatch_rstore_release;
  logic      [      GRP_W-1:0] dispatch_rstore_release_grp;
  logic      [NUM_ENGINES-1:0] dispatch_engine_load_valid;
  eng_load_t                   dispatch_engine_load;
  logic      [NUM_ENGINES-1:0] dispatch_engine_topup_valid;
  topup_t                      dispatch_engine_topup_nodes;
  logic                        dispatch_apr_wr_en;
  logic      [     SLOT_W-1:0] dispatch_apr_wr_slot;
  llr_bytes_t                  dispatch_apr_wr_bytes;
  logic                        dispatch_llr_erase_valid;
  re_tag_t                     dispatch_llr_erase_tag;
  logic                        dispatch_ingest_taken;
  logic      [     POOL_W-1:0] pool_free;
  logic      [     POOL_W-1:0] pool_lent;

  hsd_dispatch u_dut (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .rotate_dispatch_valid      (rotate_dispatch_valid),
      .dispatch_rotate_ready      (dispatch_rotate_ready),
      .rotate_dispatch_re         (rotate_dispatch_re),
      .dispatch_rstore_rd_en      (dispatch_rstore_rd_en),
      .dispatch_rstore_rd_grp     (dispatch_rstore_rd_grp),
      .rstore_dispatch_rd_data    (rstore_dispatch_rd_data),
      .dispatch_rstore_release    (dispatch_rstore_release),
      .dispatch_rstore_release_grp(dispatch_rstore_release_grp),
      .engine_dispatch_ready      (engine_dispatch_ready),
      .dispatch_engine_load_valid (dispatch_engine_load_valid),
      .dispatch_engine_load       (dispatch_engine_load),
      .engine_dispatch_topup_req  (engine_dispatch_topup_req),
      .engine_dispatch_topup_need (engine_dispatch_topup_need),
      .dispatch_engine_topup_valid(dispatch_engine_topup_valid),
      .dispatch_engine_topup_nodes(dispatch_engine_topup_nodes),
      .dispatch_apr_wr_en         (dispatch_apr_wr_en),
      .dispatch_apr_wr_slot       (dispatch_apr_wr_slot),
      .dispatch_apr_wr_bytes      (dispatch_apr_wr_bytes),
      .dispatch_llr_erase_valid   (dispatch_llr_erase_valid),
      .llr_dispatch_erase_ready   (llr_dispatch_erase_ready),
      .dispatch_llr_erase_tag     (dispatch_llr_erase_tag),
      .llr_dispatch_credit_valid  (llr_dispatch_credit_valid),
      .llr_dispatch_credit        (llr_dispatch_credit),
      .egress_dispatch_free       (egress_dispatch_free),
      .dispatch_ingest_taken      (dispatch_ingest_taken),
      .ingest_now                 (ingest_now),
      .ingest_cap_valid           (ingest_cap_valid),
      .ingest_cap                 (ingest_cap),
      .ingest_cap_seq             (ingest_cap_seq),
      .ctrl_dispatch_pool_max     (ctrl_dispatch_pool_max),
      .ctrl_dispatch_pool_load    (ctrl_dispatch_pool_load),
      .dispatch_ctrl_pool_free    (pool_free),
      .dispatch_ctrl_pool_lent    (pool_lent)
  );

  function automatic logic cfg_ok(input re_cfg_t cfg);
    return cfg.layers >= 3'd1 && cfg.layers <= 3'(MAX_LAYERS) && budget_t'(cfg.layers) <= cfg.avg
           && cfg.avg <= cfg.cap && cfg.cap <= budget_t'(CAP_MAX);
  endfunction

  function automatic logic [POOL_W-1:0] over_avg(input nodes_t grant, input budget_t avg);
    return (grant > nodes_t'(avg)) ? POOL_W'(grant - nodes_t'(avg)) : '0;
  endfunction

  // OUTSTANDING WORK
  // REs inside the dispatcher, budgeted REs loaded but not yet credited with
  // the sum of their lent parts, and reorder slots held.
  re_cfg_t              load_cfg;
  logic                 taking;
  logic                 loading;
  logic                 erasing;
  logic                 load_budgeted;
  logic                 credit_budgeted;
  logic    [POOL_W-1:0] credit_over;
  logic    [POOL_W-1:0] topup_lent;
  logic    [       1:0] inside_q;
  logic    [LOADED_W-1:0] loaded_q;
  logic    [  POOL_W:0] loaded_over_q;
  logic    [LOADED_W-1:0] held_q;

  assign load_cfg = dispatch_engine_load.rot.tag.cfg;
  assign taking = rotate_dispatch_valid && dispatch_rotate_ready;
  assign loading = |dispatch_engine_load_valid;
  assign erasing = dispatch_llr_erase_valid && llr_dispatch_erase_ready;
  assign load_budgeted = loading && !load_cfg.unlimited;
  assign credit_budgeted = llr_dispatch_credit_valid && !llr_dispatch_credit.unlimited;
  assign credit_over = over_avg(llr_dispatch_credit.grant, llr_dispatch_credit.avg);
  assign topup_lent = (|dispatch_engine_topup_valid) ? POOL_W'(dispatch_engine_topup_nodes) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inside_q <= '0;
      loaded_q <= '0;
      loaded_over_q <= '0;
      held_q <= '0;
    end else begin
      inside_q <= inside_q + 2'(taking) - 2'(loading || erasing);
      loaded_q <= loaded_q + LOADED_W'(load_budgeted) - LOADED_W'(credit_budgeted);
      held_q <= held_q + LOADED_W'(taking) - LOADED_W'(egress_dispatch_free);
      loaded_over_q <= loaded_over_q + (load_budgeted ? (POOL_W + 1)'(over_avg(
          dispatch_engine_load.grant, load_cfg.avg
      )) : '0) + (POOL_W + 1)'(topup_lent) - (credit_budgeted ? (POOL_W + 1)'(credit_over) : '0);
    end
  end

  // Credit as the pool sees it one cycle later
  logic              credit_q;
  logic [POOL_W-1:0] credit_over_q;
  logic [POOL_W-1:0] credit_return_q;

  always_ff @(posedge clk) begin
    credit_q <= rst_n && credit_budgeted;
    credit_over_q <= credit_over;
    credit_return_q <= POOL_W'(llr_dispatch_credit.grant - llr_dispatch_credit.nodes);
  end

  // POOL_MAX and its reload pulse rise together, and the pool follows a
  // cycle later, so the ceiling in force is the value at the last reload.
  logic [POOL_W-1:0] pool_max_q;
  logic [POOL_W-1:0] ceiling_q;

  always_ff @(posedge clk) pool_max_q <= ctrl_dispatch_pool_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ceiling_q <= '0;
    end else if (first_q || ctrl_dispatch_pool_load) begin
      ceiling_q <= ctrl_dispatch_pool_max;
    end
  end

  // TRACKED RE
  // One budgeted RE, picked freely at its load, is kept with its grant and
  // cap. Its engine may ask for it while it lives, with the need an engine
  // gives, min(32, C - g), and its credit carries its final grant.
  logic    [ ENG_W-1:0] load_engine;
  logic                 track_valid_q;
  logic    [ ENG_W-1:0] track_engine_q;
  budget_t              track_avg_q;
  budget_t              track_cap_q;
  nodes_t               track_grant_q;
  nodes_t               track_room;
  topup_t               track_need;
  logic    [POOL_W-1:0] track_over;
  logic                 track_start;
  logic                 track_served;
  logic                 track_end;

  always_comb begin
    load_engine = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (dispatch_engine_load_valid[engine]) begin
        load_engine = ENG_W'(engine);
      end
    end
  end

  assign track_start = track_load && load_budgeted && !track_valid_q;
  assign track_served = track_valid_q && track_asks && dispatch_engine_topup_valid[track_engine_q];
  assign track_end = track_valid_q && track_credit;
  assign track_room = nodes_t'(track_cap_q) - track_grant_q;
  assign track_need = (track_room > nodes_t'(TOPUP_MAX)) ? topup_t'(TOPUP_MAX) : topup_t'(track_room);
  assign track_over = over_avg(track_grant_q, track_avg_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_valid_q <= 1'b0;
    end else if (track_start) begin
      track_valid_q <= 1'b1;
    end else if (track_end) begin
      track_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (track_start) begin
      track_engine_q <= load_engine;
      track_avg_q    <= load_cfg.avg;
      track_cap_q    <= load_cfg.cap;
      track_grant_q  <= dispatch_engine_load.grant;
    end else if (track_served) begin
      track_grant_q <= track_grant_q + nodes_t'(dispatch_engine_topup_nodes);
    end
  end

  // ENVIRONMENT
  // Descriptors keep L <= AVG <= CAP <= 512. A credit names a budgeted RE
  // still out, through the count and the sum of lent parts only, which admits
  // more orders than the LLR unit can give. POOL_MAX keeps to the register's
  // range of 512 to 4,095, which holds the reset value of 1,024, and changes
  // only with its reload pulse, both only while nothing is in flight.
  //
  // Top-up requests and their needs are free in every cycle, so a request may
  // be held, changed or withdrawn at will. A need is 1 to 32, and an asking
  // engine holds a budgeted RE that is not credited in the same cycle. Only
  // the tracked RE below ties a need to its own grant and cap.
  //
  // Egress frees a reorder slot only once an RE that holds one has left the
  // dispatcher and, if budgeted, been credited. Engines may offer a context
  // while their finished REs still wait for the LLR unit, so the count of
  // REs out is bounded by the slots and not by the contexts.
  logic idle;

  assign idle = inside_q == '0 && loaded_q == '0 && !credit_q;

  always_comb begin
    if (rotate_dispatch_valid) begin
      assume (cfg_ok(rotate_dispatch_re.tag.cfg));
    end
    if (ingest_cap_valid) begin
      assume (ingest_cap >= budget_t'(1) && ingest_cap <= budget_t'(CAP_MAX));
    end
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_dispatch_topup_req[engine]) begin
        assume (engine_dispatch_topup_need[engine] >= topup_t'(1)
                && engine_dispatch_topup_need[engine] <= topup_t'(TOPUP_MAX));
      end
    end
    assume (ctrl_dispatch_pool_max >= POOL_W'(POOL_MAX_MIN));
    if (rst_n) begin
      assume (ctrl_dispatch_pool_max == pool_max_q || ctrl_dispatch_pool_load);
      assume (!ctrl_dispatch_pool_load || idle);
      if (credit_budgeted) begin
        assume (loaded_q != '0);
        assume ((POOL_W + 1)'(credit_over) <= loaded_over_q);
        assume (loaded_q != LOADED_W'(1) || (POOL_W + 1)'(credit_over) == loaded_over_q);
        assume (llr_dispatch_credit.grant <= nodes_t'(CAP_MAX));
        assume (llr_dispatch_credit.nodes <= llr_dispatch_credit.grant);
      end
      if (engine_dispatch_topup_req != '0) begin
        assume (loaded_q > LOADED_W'(credit_budgeted));
      end
      if (track_asks) begin
        assume (track_valid_q && engine_dispatch_topup_req[track_engine_q]);
        assume (track_grant_q >= nodes_t'(track_avg_q) && track_grant_q < nodes_t'(track_cap_q));
        assume (engine_dispatch_topup_need[track_engine_q] == track_need);
      end
      if (track_credit) begin
        assume (track_valid_q && credit_budgeted && !track_asks);
        assume (llr_dispatch_credit.avg == track_avg_q && llr_dispatch_credit.grant == track_grant_q);
      end
      if (track_valid_q && credit_budgeted && !track_credit) begin
        assume (loaded_q > LOADED_W'(1));
        assume ((POOL_W + 1)'(credit_over) + (POOL_W + 1)'(track_over) <= loaded_over_q);
      end
      if (egress_dispatch_free) begin
        assume ({1'b0, held_q} > (LOADED_W + 1)'(inside_q) + {1'b0, loaded_q});
      end
    end
  end

  // POOL MODEL
  // A completion first, then the dispatch, which lends nothing and gives the
  // rest of A of a trimmed grant to P, then a top-up of d = min(32, need, P).
  logic    [  POOL_W:0] lent_credited;
  logic    [  POOL_W:0] free_credited;
  logic    [  POOL_W:0] free_room;
  logic                 trimmed;
  logic    [POOL_W+1:0] free_returned;
  logic    [  POOL_W:0] free_dispatched;
  logic                 reload;
  logic                 dispatching;
  nodes_t               grant_expect;
  logic                 topup_asked;
  logic                 topup_served;
  logic                 topup_due;
  topup_t               need_served;
  logic    [  POOL_W:0] topup_expect;
  logic    [  POOL_W:0] topup_moved;

  assign lent_credited = credit_q ? {1'b0, pool_lent} - {1'b0, credit_over_q} : {1'b0, pool_lent};
  assign free_room = {1'b0, ctrl_dispatch_pool_max} - lent_credited;
  assign free_credited = !credit_q ? {1'b0, pool_free}
      : ({1'b0, pool_free} + {1'b0, credit_return_q} < free_room)
      ? {1'b0, pool_free} + {1'b0, credit_return_q} : free_room;
  assign reload = first_q || ctrl_dispatch_pool_load;
  assign dispatching = load_budgeted;
  assign grant_expect = (u_dut.s2_limit_q < load_cfg.avg) ? nodes_t'(u_dut.s2_limit_q)
                                                          : nodes_t'(load_cfg.avg);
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

  assign topup_asked = engine_dispatch_topup_req != '0;
  assign topup_served = dispatch_engine_topup_valid != '0;
  assign topup_due = topup_asked && !reload && free_dispatched != '0;

  always_comb begin
    topup_expect = (POOL_W + 1)'(TOPUP_MAX);
    if ((POOL_W + 1)'(need_served) < topup_expect) topup_expect = (POOL_W + 1)'(need_served);
    if (free_dispatched < topup_expect) topup_expect = free_dispatched;
  end

  assign topup_moved = topup_due ? topup_expect : '0;

  logic            step_q = 1'b0;
  logic [POOL_W:0] free_expect_q;
  logic [POOL_W:0] lent_expect_q;

  always_ff @(posedge clk) begin
    step_q <= rst_n;
    if (reload) begin
      free_expect_q <= {1'b0, ctrl_dispatch_pool_max} - lent_credited;
      lent_expect_q <= lent_credited;
    end else begin
      free_expect_q <= free_dispatched - topup_moved;
      lent_expect_q <= lent_credited + topup_moved;
    end
  end

  // POOL SHORTFALL
  // Nodes that P + B lacks of the ceiling. A completion adds n - min(g, A),
  // a trimmed dispatch takes A - g off, and the clamp at the ceiling keeps
  // the count at 0 or more. A reload clears it.
  logic [POOL_W+1:0] short_plus;
  logic [POOL_W+1:0] short_minus;
  logic [  POOL_W:0] short_next;
  logic [  POOL_W:0] short_q;

  assign short_plus = {1'b0, short_q} + (credit_q ? (POOL_W + 2)'(credit_over_q) : '0);
  assign short_minus = (credit_q ? (POOL_W + 2)'(credit_return_q) : '0)
      + (trimmed ? (POOL_W + 2)'(nodes_t'(load_cfg.avg) - grant_expect) : '0);
  assign short_next = (short_plus > short_minus) ? (POOL_W + 1)'(short_plus - short_minus) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || reload) begin
      short_q <= '0;
    end else begin
      short_q <= short_next;
    end
  end

  // PROPERTIES
  // The run of the total assumes every property that the main run proves.
`ifdef POOL_TOTAL
`define PROVED assume
`else
`define PROVED assert
`endif

  always_comb begin
    if (rst_n) begin
      a_pool_ceiling : `PROVED ({1'b0, pool_free} + {1'b0, pool_lent} <= {1'b0, ceiling_q});
      a_lent_no_wrap :
      `PROVED ((!credit_q || credit_over_q <= pool_lent)
               && lent_credited + (POOL_W + 1)'(topup_lent) <= {1'b0, ceiling_q});
      a_free_no_wrap :
      `PROVED (lent_credited <= {1'b0, ctrl_dispatch_pool_max}
               && (reload || (POOL_W + 1)'(topup_lent) <= free_dispatched));
      a_lent_sum :
      `PROVED ((POOL_W + 2)'(pool_lent) == (POOL_W + 2)'(loaded_over_q)
               + (credit_q ? (POOL_W + 2)'(credit_over_q) : '0));
      a_grant_first : `PROVED (!dispatching || dispatch_engine_load.grant == grant_expect);
      a_grant_cap : `PROVED (!load_budgeted || dispatch_engine_load.grant <= nodes_t'(load_cfg.cap));
      a_grant_layers : `PROVED (!loading || dispatch_engine_load.grant >= nodes_t'(load_cfg.layers));
      a_topup_one_hot :
      `PROVED ((dispatch_engine_topup_valid & (dispatch_engine_topup_valid - 1'b1)) == '0);
      a_topup_to_requester :
      `PROVED ((dispatch_engine_topup_valid & ~engine_dispatch_topup_req) == '0);
      a_topup_waits_on_empty : `PROVED (topup_served == topup_due);
      a_topup_amount :
      `PROVED (!topup_served || (POOL_W + 1)'(dispatch_engine_topup_nodes) == topup_expect);
      a_topup_within_need : `PROVED (!topup_served || dispatch_engine_topup_nodes <= need_served);
      a_topup_cap :
      `PROVED (!track_served
               || track_grant_q + nodes_t'(dispatch_engine_topup_nodes) <= nodes_t'(track_cap_q));
    end
`ifdef POOL_TOTAL
    if (rst_n) begin
      a_pool_total :
      assert ((POOL_W + 2)'(pool_free) + (POOL_W + 2)'(pool_lent) + (POOL_W + 2)'(short_q)
              == (POOL_W + 2)'(ceiling_q));
      a_pool_idle :
      assert (!idle || (pool_lent == '0 && (POOL_W + 2)'(pool_free) + (POOL_W + 2)'(short_q)
                                             == (POOL_W + 2)'(ceiling_q)));
    end
`endif
    if (step_q) begin
      a_pool_step :
      `PROVED ({1'b0, pool_free} == free_expect_q && {1'b0, pool_lent} == lent_expect_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_topup : cover (topup_served);
      c_topup_full : cover (topup_served && topup_lent == POOL_W'(TOPUP_MAX));
      c_topup_short :
      cover (topup_served && topup_lent < POOL_W'(need_served) && topup_lent == free_dispatched);
      c_topup_wait : cover (topup_asked && !reload && free_dispatched == '0);
      c_topup_turn :
      cover (topup_served && (engine_dispatch_topup_req & ~dispatch_engine_topup_valid) != '0);
      c_credit_and_topup : cover (credit_q && topup_served && topup_lent > pool_free);
      c_credit_dispatch_topup : cover (credit_q && dispatching && topup_served);
      c_credit_clamp : cover (credit_q && {1'b0, pool_free} + {1'b0, credit_return_q} > free_room);
      c_trimmed : cover (dispatching && u_dut.s2_short_q);
      c_trimmed_clamp : cover (trimmed && free_returned > {1'b0, free_room});
      c_credit_trimmed_topup : cover (credit_q && trimmed && topup_served);
      c_track_topup : cover (track_served);
      c_track_to_cap :
      cover (track_served && track_need < topup_t'(TOPUP_MAX)
             && track_grant_q + nodes_t'(dispatch_engine_topup_nodes) == nodes_t'(track_cap_q));
      c_track_credit : cover (track_end && track_grant_q > nodes_t'(track_avg_q));
      c_reload : cover (ctrl_dispatch_pool_load && ctrl_dispatch_pool_max != pool_max_q);
      c_idle_short : cover (idle && short_q != '0);
      c_short_clamp : cover (short_q != '0 && short_minus > short_plus);
    end
  end

  // Invariants that the induction needs
  re_cfg_t s2_cfg;

  assign s2_cfg = u_dut.s2_re_q.tag.cfg;

  always_comb begin
    if (rst_n) begin
      h_init : `PROVED (first_q == u_dut.pool_init_q);
      h_inside : `PROVED (inside_q == 2'(u_dut.s1_valid_q) + 2'(u_dut.s2_valid_q));
      h_settled : `PROVED (!u_dut.s1_settled_q || u_dut.s1_valid_q);
      h_s1_cfg : `PROVED (!u_dut.s1_valid_q || cfg_ok(u_dut.s1_re_q.tag.cfg));
      h_s2_cfg : `PROVED (!u_dut.s2_valid_q || cfg_ok(s2_cfg));
      h_s2_trim :
      `PROVED (!u_dut.s2_valid_q || u_dut.s2_erased || s2_cfg.unlimited
               || (u_dut.s2_limit_q >= budget_t'(s2_cfg.layers)
                   && u_dut.s2_short_q == (u_dut.s2_limit_q < s2_cfg.avg)
                   && (!u_dut.s2_short_q || u_dut.s2_rest_q == s2_cfg.avg - u_dut.s2_limit_q)));
      h_loaded : `PROVED (loaded_q != '0 || loaded_over_q == '0);
      h_slots :
      `PROVED (held_q == u_dut.slots_used_q && held_q <= LOADED_W'(ROB_SLOTS)
               && (LOADED_W + 1)'(inside_q) + {1'b0, loaded_q} <= {1'b0, held_q});
      h_ceiling : `PROVED (first_q || ceiling_q == pool_max_q);
      h_track :
      `PROVED (!track_valid_q || (track_avg_q <= track_cap_q && track_cap_q <= budget_t'(CAP_MAX)
                                  && track_grant_q <= nodes_t'(track_cap_q) && loaded_q != '0
                                  && (POOL_W + 1)'(track_over) <= loaded_over_q));
    end
  end

endmodule
