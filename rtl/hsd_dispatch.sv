// In-order dispatch of REs to engine contexts with the budget pool.
module hsd_dispatch
  import hsd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    // Rotation
    input  logic                           rotate_dispatch_valid,
    output logic                           dispatch_rotate_ready,
    input  rot_out_t                       rotate_dispatch_re,
    // R store
    output logic                           dispatch_rstore_rd_en,
    output logic         [      GRP_W-1:0] dispatch_rstore_rd_grp,
    input  rentry_t                        rstore_dispatch_rd_data,
    output logic                           dispatch_rstore_release,
    output logic         [      GRP_W-1:0] dispatch_rstore_release_grp,
    // Engines
    input  logic         [NUM_ENGINES-1:0] engine_dispatch_ready,
    output logic         [NUM_ENGINES-1:0] dispatch_engine_load_valid,
    output eng_load_t                      dispatch_engine_load,
    input  logic         [NUM_ENGINES-1:0] engine_dispatch_topup_req,
    input  topup_t       [NUM_ENGINES-1:0] engine_dispatch_topup_need,
    output logic         [NUM_ENGINES-1:0] dispatch_engine_topup_valid,
    output topup_t                         dispatch_engine_topup_nodes,
    // A priori RAM
    output logic                           dispatch_apr_wr_en,
    output logic         [     SLOT_W-1:0] dispatch_apr_wr_slot,
    output llr_bytes_t                     dispatch_apr_wr_bytes,
    // Erasures to the LLR unit
    output logic                           dispatch_llr_erase_valid,
    input  logic                           llr_dispatch_erase_ready,
    output re_tag_t                        dispatch_llr_erase_tag,
    // Pool credit from the LLR unit
    input  logic                           llr_dispatch_credit_valid,
    input  pool_credit_t                   llr_dispatch_credit,
    // Reorder slots freed by egress
    input  logic                           egress_dispatch_free,
    // Ingest
    output logic                           dispatch_ingest_taken,
    input  time_t                          ingest_now,
    input  logic                           ingest_cap_valid,
    input  budget_t                        ingest_cap,
    input  logic         [      SEQ_W-1:0] ingest_cap_seq,
    // Allocation control
    input  logic         [     POOL_W-1:0] ctrl_dispatch_pool_max,
    input  logic                           ctrl_dispatch_pool_load,
    output logic         [     POOL_W-1:0] dispatch_ctrl_pool_free,
    output logic         [     POOL_W-1:0] dispatch_ctrl_pool_lent
);

  localparam int unsigned CAP_DEPTH = 8;  // cap broadcasts kept for queued REs
  localparam int unsigned ENG_W = $clog2(NUM_ENGINES);
  localparam int unsigned USED_W = SLOT_W + 1;
  localparam int unsigned TURNS_W = TIME_W - 3;

  typedef struct packed {
    logic valid;
    logic [SEQ_W-1:0] seq;  // first RE the broadcast misses
    budget_t cap_min;  // smallest cap of this broadcast and every later one
  } cap_entry_t;

  function automatic budget_t min_budget(input budget_t a, input budget_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic time_t finish_time(input time_t base, input budget_t cap);
    return base + (time_t'(cap) << 2);
  endfunction

  typedef struct packed {
    budget_t limit;
    logic below_avg;  // limit below A
    budget_t rest;  // A less the limit when below A
  } trim_t;

  // Grant of a load in the cycle after now. The context's first turn starts
  // at most four cycles after the load, and a turn is taken while it starts
  // before the finish-by time. Hard REs of two or more layers spend L - 1
  // set-up turns, so A nodes take A turns, and soft REs and single layers
  // take one turn more. At the floor the RE sets up level 0 alone.
  function automatic trim_t trim_grant(input logic [2:0] cfg_layers, input logic soft_en,
                                       input budget_t avg, input time_t finish_by,
                                       input time_t now);
    time_t left;
    logic [TURNS_W-1:0] turns;
    logic extra;
    budget_t layers;
    budget_t need;
    trim_t trim;
    left   = finish_by - now - time_t'(2);
    turns  = left[TIME_W-1] ? '0 : left[TIME_W-2:2];
    extra  = soft_en || (cfg_layers == 3'd1);
    layers = budget_t'(cfg_layers);
    need   = avg + budget_t'(extra);
    if (turns >= TURNS_W'(need)) begin
      trim.limit = avg;
      trim.below_avg = 1'b0;
      trim.rest = '0;
    end else if (turns <= TURNS_W'(layers + budget_t'(extra))) begin
      trim.limit = layers;
      trim.below_avg = layers < avg;
      trim.rest = avg - layers;
    end else begin
      trim.limit = budget_t'(turns) - budget_t'(extra);
      trim.below_avg = 1'b1;
      trim.rest = need - budget_t'(turns);
    end
    return trim;
  endfunction

  // INPUT STAGE
  logic                  s1_valid_q;
  logic                  s1_settled_q;
  rot_out_t              s1_re_q;
  budget_t               s1_cap_eff_q;
  time_t                 s1_base_q;
  logic                  s1_move;

  logic                  s2_valid_q;
  logic                  s2_leave;

  logic     [USED_W-1:0] slots_used_q;
  logic                  slot_free;
  logic                  in_take;
  logic                  pool_init_q;

  assign slot_free = (slots_used_q < USED_W'(ROB_SLOTS));
  assign s1_move = s1_valid_q && s1_settled_q && (!s2_valid_q || s2_leave);
  assign dispatch_rotate_ready = (!s1_valid_q || s1_move) && slot_free && !pool_init_q;
  assign in_take = rotate_dispatch_valid && dispatch_rotate_ready;

  // REORDER SLOTS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_used_q <= '0;
    end else begin
      slots_used_q <= slots_used_q + USED_W'(in_take) - USED_W'(egress_dispatch_free);
    end
  end

  // A PRIORI BYTES
  // The slot's entry is written from the input register in the cycle after
  // the reservation, which keeps the RAM off the handshake path.
  logic apr_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_write_q <= 1'b0;
    end else begin
      apr_write_q <= in_take;
    end
  end

  assign dispatch_apr_wr_en = apr_write_q;
  assign dispatch_apr_wr_slot = s1_re_q.tag.seq[SLOT_W-1:0];
  assign dispatch_apr_wr_bytes = s1_re_q.tag.erased ? '0 : s1_re_q.la;

  // CAP BROADCASTS
  // Every broadcast made after an RE was tagged lowers its C'. The table keeps
  // the recent broadcasts, newest first, with the smallest cap from each one
  // on.
  cap_entry_t [CAP_DEPTH-1:0] cap_table_q;
  logic       [CAP_DEPTH-1:0] cap_after_in;
  logic       [CAP_DEPTH-1:0] cap_after_s1;
  logic       [CAP_DEPTH-1:0] cap_oldest_in;
  budget_t                    cap_table_min;
  budget_t                    in_cap_eff;

  always_comb begin
    for (int entry = 0; entry < CAP_DEPTH; entry++) begin
      logic [SEQ_W-1:0] ahead_in;
      logic [SEQ_W-1:0] ahead_s1;
      ahead_in = rotate_dispatch_re.tag.seq - cap_table_q[entry].seq;
      ahead_s1 = s1_re_q.tag.seq - cap_table_q[entry].seq;
      cap_after_in[entry] = cap_table_q[entry].valid && ahead_in[SEQ_W-1];
      cap_after_s1[entry] = cap_table_q[entry].valid && ahead_s1[SEQ_W-1];
    end
  end

  // Broadcasts after an RE form a run from entry 0, so the last entry
  // of the run already holds the smallest cap of all of them.
  assign cap_oldest_in = cap_after_in & ~(cap_after_in >> 1);

  always_comb begin
    cap_table_min = '1;
    for (int entry = 0; entry < CAP_DEPTH; entry++) begin
      if (cap_oldest_in[entry]) begin
        cap_table_min = cap_table_q[entry].cap_min;
      end
    end
  end

  always_comb begin
    in_cap_eff = rotate_dispatch_re.tag.cfg.cap;
    if (!rotate_dispatch_re.tag.cfg.unlimited) begin
      in_cap_eff = min_budget(in_cap_eff, cap_table_min);
    end
    if (ingest_cap_valid && !rotate_dispatch_re.tag.cfg.unlimited) begin
      in_cap_eff = min_budget(in_cap_eff, ingest_cap);
    end
  end

  // A full table folds its two oldest entries under the newer entry's
  // sequence number, which can only shorten C'
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_table_q <= '0;
    end else begin
      for (int entry = 0; entry < CAP_DEPTH; entry++) begin
        if (s1_move && !cap_after_s1[entry]) begin
          cap_table_q[entry].valid <= 1'b0;
        end
      end
      if (ingest_cap_valid) begin
        cap_table_q[0].valid   <= 1'b1;
        cap_table_q[0].seq     <= ingest_cap_seq;
        cap_table_q[0].cap_min <= ingest_cap;
        for (int entry = 1; entry < CAP_DEPTH; entry++) begin
          cap_table_q[entry].valid <= cap_table_q[entry-1].valid
                                      && !(s1_move && !cap_after_s1[entry-1]);
          cap_table_q[entry].seq <= cap_table_q[entry-1].seq;
          if ((entry < CAP_DEPTH - 1) || !cap_table_q[CAP_DEPTH-1].valid) begin
            cap_table_q[entry].cap_min <= min_budget(cap_table_q[entry-1].cap_min, ingest_cap);
          end else begin
            cap_table_q[entry].cap_min <= min_budget(cap_table_q[entry].cap_min, ingest_cap);
          end
        end
      end
    end
  end

  // INPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q   <= 1'b0;
      s1_settled_q <= 1'b0;
    end else begin
      s1_valid_q   <= in_take || (s1_valid_q && !s1_move);
      s1_settled_q <= !in_take && s1_valid_q && !s1_move;
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      s1_re_q   <= rotate_dispatch_re;
      s1_base_q <= rotate_dispatch_re.tag.arrival + time_t'(FINISH_MARGIN);
    end
  end

  always_ff @(posedge clk) begin
    if (in_take) begin
      s1_cap_eff_q <= in_cap_eff;
    end else if (s1_valid_q && ingest_cap_valid && !s1_re_q.tag.cfg.unlimited) begin
      s1_cap_eff_q <= min_budget(s1_cap_eff_q, ingest_cap);
    end
  end

  // POOL CREDIT
  logic              credit_valid_q;
  logic [POOL_W-1:0] credit_return_q;
  logic [POOL_W-1:0] credit_borrowed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_valid_q <= 1'b0;
    end else begin
      credit_valid_q <= llr_dispatch_credit_valid && !llr_dispatch_credit.unlimited;
    end
  end

  always_ff @(posedge clk) begin
    if (llr_dispatch_credit_valid) begin
      credit_return_q <= (llr_dispatch_credit.grant > llr_dispatch_credit.nodes)
                         ? POOL_W'(llr_dispatch_credit.grant - llr_dispatch_credit.nodes) : '0;
      credit_borrowed_q <= (llr_dispatch_credit.grant > NODE_W'(llr_dispatch_credit.avg))
                           ? POOL_W'(llr_dispatch_credit.grant - NODE_W'(llr_dispatch_credit.avg)) : '0;
    end
  end

  // POOL
  // A completion, a dispatch and a top-up of one cycle apply in that order. A
  // dispatch lends nothing, and a trimmed one gives the rest of A to P.
  logic    [POOL_W-1:0] pool_free_q;
  logic    [POOL_W-1:0] pool_lent_q;
  logic    [POOL_W-1:0] lent_after_credit;
  logic    [POOL_W-1:0] free_after_dispatch;
  logic    [POOL_W+1:0] free_plus_return;
  logic    [POOL_W-1:0] free_room;
  logic    [POOL_W-1:0] credit_nodes;
  logic    [POOL_W-1:0] rest_nodes;
  logic                 dispatch_trimmed;
  logic                 pool_reload;
  logic                 s2_load;
  logic                 s2_unlimited;
  logic                 s2_short_q;
  budget_t              s2_rest_q;

  assign pool_reload = pool_init_q || ctrl_dispatch_pool_load;
  assign dispatch_trimmed = s2_load && s2_short_q && !s2_unlimited;
  assign credit_nodes = credit_valid_q ? credit_return_q : '0;
  assign rest_nodes = dispatch_trimmed ? POOL_W'(s2_rest_q) : '0;

  always_comb begin
    lent_after_credit = pool_lent_q;
    if (credit_valid_q) begin
      lent_after_credit = (pool_lent_q > credit_borrowed_q) ? pool_lent_q - credit_borrowed_q : '0;
    end
  end

  // The completion and the dispatch share one clamp. B does not change
  // between them, so this equals clamping after each.
  assign free_room = ctrl_dispatch_pool_max - lent_after_credit;
  assign free_plus_return = {2'b00, pool_free_q} + {2'b00, credit_nodes} + {2'b00, rest_nodes};
  assign free_after_dispatch = ((credit_valid_q || dispatch_trimmed)
                                && (free_plus_return > {2'b00, free_room}))
                               ? free_room : free_plus_return[POOL_W-1:0];

  // TOP-UPS
  // One request is served per cycle, engines in turn. With no free nodes
  // every request waits.
  logic   [NUM_ENGINES-1:0] topup_above;
  logic   [NUM_ENGINES-1:0] topup_pick;
  logic   [      ENG_W-1:0] topup_pick_index;
  logic   [      ENG_W-1:0] topup_last_q;
  topup_t                   topup_need;
  topup_t                   topup_nodes;
  logic                     topup_go;

  assign topup_above = engine_dispatch_topup_req
                       & ~((NUM_ENGINES'(2) << topup_last_q) - NUM_ENGINES'(1));
  assign topup_pick = (|topup_above)
                      ? (topup_above & (~topup_above + NUM_ENGINES'(1)))
                      : (engine_dispatch_topup_req & (~engine_dispatch_topup_req + NUM_ENGINES'(1)));

  always_comb begin
    topup_pick_index = '0;
    topup_need = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (topup_pick[engine]) begin
        topup_pick_index = ENG_W'(engine);
        topup_need = engine_dispatch_topup_need[engine];
      end
    end
  end

  assign topup_nodes = (POOL_W'(topup_need) < free_after_dispatch) ? topup_need
                                                                   : topup_t'(free_after_dispatch);
  assign topup_go = (|engine_dispatch_topup_req) && !pool_reload && free_after_dispatch != '0;
  assign dispatch_engine_topup_valid = topup_go ? topup_pick : '0;
  assign dispatch_engine_topup_nodes = topup_nodes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      topup_last_q <= ENG_W'(NUM_ENGINES - 1);
    end else if (topup_go) begin
      topup_last_q <= topup_pick_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pool_init_q <= 1'b1;
      pool_free_q <= '0;
      pool_lent_q <= '0;
    end else begin
      pool_init_q <= 1'b0;
      if (pool_reload) begin
        pool_free_q <= ctrl_dispatch_pool_max - lent_after_credit;
        pool_lent_q <= lent_after_credit;
      end else if (topup_go) begin
        pool_free_q <= free_after_dispatch - POOL_W'(topup_nodes);
        pool_lent_q <= lent_after_credit + POOL_W'(topup_nodes);
      end else begin
        pool_free_q <= free_after_dispatch;
        pool_lent_q <= lent_after_credit;
      end
    end
  end

  assign dispatch_ctrl_pool_free = pool_free_q;
  assign dispatch_ctrl_pool_lent = pool_lent_q;

  // R STORE READ
  // The entry is read for whichever RE sits in the input register next cycle,
  // so its data is current whenever that RE moves on.
  always_comb begin
    if (in_take) begin
      dispatch_rstore_rd_en  = !rotate_dispatch_re.tag.erased;
      dispatch_rstore_rd_grp = rotate_dispatch_re.tag.grp;
    end else begin
      dispatch_rstore_rd_en  = s1_valid_q && !s1_move && !s1_re_q.tag.erased;
      dispatch_rstore_rd_grp = s1_re_q.tag.grp;
    end
  end

  // LOAD REGISTER
  rot_out_t s2_re_q;
  rentry_t  s2_rent_q;
  budget_t  s2_cap_eff_q;
  time_t    s2_finish_by_q;
  time_t    s2_base_q;
  logic     s2_erased;
  budget_t  s1_cap_now;
  logic     s1_cap_lower;
  logic     s2_cap_lower;

  assign s2_erased = s2_re_q.tag.erased;
  assign s2_unlimited = s2_re_q.tag.cfg.unlimited;
  assign s1_cap_now = (ingest_cap_valid && !s1_re_q.tag.cfg.unlimited) ? min_budget(
      s1_cap_eff_q, ingest_cap
  ) : s1_cap_eff_q;
  assign s1_cap_lower = ingest_cap_valid && !s1_re_q.tag.cfg.unlimited && (ingest_cap < s1_cap_eff_q);
  assign s2_cap_lower = ingest_cap_valid && !s2_unlimited && (ingest_cap < s2_cap_eff_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_move || (s2_valid_q && !s2_leave);
    end
  end

  always_ff @(posedge clk) begin
    if (s1_move) begin
      s2_re_q <= s1_re_q;
      s2_rent_q <= rstore_dispatch_rd_data;
      s2_cap_eff_q <= s1_cap_now;
      s2_finish_by_q <= finish_time(s1_base_q, s1_cap_now);
      s2_base_q <= s1_base_q;
    end else if (s2_valid_q && s2_cap_lower) begin
      s2_cap_eff_q   <= ingest_cap;
      s2_finish_by_q <= finish_time(s2_base_q, ingest_cap);
    end
  end

  // GRANT TRIM
  // The trim is formed every cycle for the RE that the load register holds
  // in the next one, from the time base plus one, so a waiting RE always
  // carries a grant for its own load cycle. The trims of both candidates are
  // formed side by side to keep the load handshake off the subtractions.
  trim_t s1_trim;
  trim_t s2_trim;
  trim_t trim_next;
  budget_t s2_limit_q;
  logic trim_stale_q;  // a broadcast lowered C' after the trim was formed

  assign s1_trim = trim_grant(
      s1_re_q.tag.cfg.layers,
      s1_re_q.tag.cfg.soft_en,
      s1_re_q.tag.cfg.avg,
      finish_time(
          s1_base_q, s1_cap_eff_q
      ),
      ingest_now
  );
  assign s2_trim = trim_grant(
      s2_re_q.tag.cfg.layers,
      s2_re_q.tag.cfg.soft_en,
      s2_re_q.tag.cfg.avg,
      s2_finish_by_q,
      ingest_now
  );
  assign trim_next = s1_move ? s1_trim : s2_trim;

  always_ff @(posedge clk) begin
    if (s1_move || s2_valid_q) begin
      s2_limit_q <= trim_next.limit;
      s2_short_q <= trim_next.below_avg;
      s2_rest_q  <= trim_next.rest;
    end
  end

  // A broadcast that lowers the C' of the RE holds its load until a trim
  // formed from the lowered finish-by time is in place, one or two cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trim_stale_q <= 1'b0;
    end else begin
      trim_stale_q <= s1_move ? s1_cap_lower : s2_cap_lower;
    end
  end

  // The a priori bytes went to the a priori RAM, so the engine gets none
  always_comb begin
    dispatch_engine_load.rot = s2_re_q;
    dispatch_engine_load.rot.la = '0;
    dispatch_engine_load.rent = s2_rent_q;
    dispatch_engine_load.cap_eff = s2_cap_eff_q;
    dispatch_engine_load.finish_by = s2_finish_by_q;
    if (s2_unlimited) begin
      dispatch_engine_load.grant = NODE_LIMIT;
    end else if (s2_short_q) begin
      dispatch_engine_load.grant = nodes_t'(s2_limit_q);
    end else begin
      dispatch_engine_load.grant = nodes_t'(s2_re_q.tag.cfg.avg);
    end
  end

  // ENGINE CHOICE
  logic [NUM_ENGINES-1:0] engine_above;
  logic [NUM_ENGINES-1:0] engine_pick;
  logic [      ENG_W-1:0] engine_pick_index;
  logic [      ENG_W-1:0] engine_last_q;

  assign engine_above = engine_dispatch_ready
                        & ~((NUM_ENGINES'(2) << engine_last_q) - NUM_ENGINES'(1));
  assign engine_pick = (|engine_above)
                       ? (engine_above & (~engine_above + NUM_ENGINES'(1)))
                       : (engine_dispatch_ready & (~engine_dispatch_ready + NUM_ENGINES'(1)));
  assign dispatch_engine_load_valid = (s2_valid_q && !s2_erased && !trim_stale_q && !s2_cap_lower)
                                      ? engine_pick : '0;
  assign s2_load = |dispatch_engine_load_valid;

  always_comb begin
    engine_pick_index = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (engine_pick[engine]) begin
        engine_pick_index = ENG_W'(engine);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_last_q <= ENG_W'(NUM_ENGINES - 1);
    end else if (s2_load) begin
      engine_last_q <= engine_pick_index;
    end
  end

  // ERASURES
  assign dispatch_llr_erase_valid = s2_valid_q && s2_erased;
  assign dispatch_llr_erase_tag = s2_re_q.tag;
  assign s2_leave = s2_load || (dispatch_llr_erase_valid && llr_dispatch_erase_ready);

  // R STORE RELEASE
  // Only REs of a group that reached QR carry last_in_group, searched or erased.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_rstore_release <= 1'b0;
      dispatch_rstore_release_grp <= '0;
      dispatch_ingest_taken <= 1'b0;
    end else begin
      dispatch_rstore_release <= s2_leave && s2_re_q.tag.last_in_group;
      if (s2_leave) begin
        dispatch_rstore_release_grp <= s2_re_q.tag.grp;
      end
      dispatch_ingest_taken <= s2_leave;
    end
  end

endmodule
