// Depth-first search engine, four contexts on a four-stage node pipeline.
module hsd_engine
  import hsd_pkg::*;
  import hsd_engine_pkg::*;
#(
    localparam int unsigned ENUM_LEVELS = MAX_LAYERS - 1,
    localparam int unsigned TERMS = MAX_LAYERS - 1,
    localparam int unsigned ENTRIES = NUM_CTX * MAX_LAYERS
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      dispatch_engine_load_valid,
    input  eng_load_t dispatch_engine_load,
    output logic      engine_dispatch_ready,
    output logic      engine_dispatch_topup_req,
    output topup_t    engine_dispatch_topup_need,
    input  logic      dispatch_engine_topup_valid,
    input  topup_t    dispatch_engine_topup_nodes,
    input  logic      ingest_cap_valid,
    input  budget_t   ingest_cap,
    input  time_t     ingest_now,
    input  logic      ingest_now_step,
    output logic      engine_llr_valid,
    output age_t      engine_llr_age,
    input  logic      llr_engine_grant,
    output eng_done_t engine_llr_done
);

  typedef enum logic [1:0] {
    CTX_FREE,
    CTX_SETUP,
    CTX_RUN,
    CTX_FINISH
  } ctx_mode_e;

  // CONTEXT STATE
  ctx_mode_e [NUM_CTX-1:0] mode_q;
  ctx_pos_t [NUM_CTX-1:0] pos_q;
  ctx_re_t [NUM_CTX-1:0] re_q;
  enum_state_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] enum_q;  // entry l is level l + 1
  node_t [NUM_CTX-1:0][ENUM_LEVELS-1:0] next_q;  // ready candidate of each level
  nodes_t [NUM_CTX-1:0] nodes_q;
  nodes_t [NUM_CTX-1:0] turn_grant;  // held at the start of each turn, in u_topup
  logic [NUM_CTX-1:0] exh_q, capl_q, cut_q, nlim_q, done_q;
  budget_t [NUM_CTX-1:0] cap_eff_q;
  time_t [NUM_CTX-1:0] finish_by_q;
  time_t now_q;  // ingest_now of this cycle, registered at the engine

  logic [CTX_W-1:0] slot_q;
  logic [CTX_W-1:0] ctx1, ctx2, ctx3, ctx4;
  logic flush_ready1;

  // Contexts follow a fixed rotation through the stages
  assign ctx1 = slot_q;
  assign ctx2 = slot_q - CTX_W'(1);
  assign ctx3 = slot_q - CTX_W'(2);
  assign ctx4 = slot_q - CTX_W'(3);

  // LOAD
  logic [NUM_CTX-1:0] free;
  logic [CTX_W-1:0] load_ctx;
  logic load_take;
  // Each stage reads only the record fields it needs.
  /* verilator lint_off UNUSEDSIGNAL */
  re_cfg_t load_cfg;
  /* verilator lint_on UNUSEDSIGNAL */
  budget_t load_cap;
  time_t load_finish_by;
  ctx_pos_t load_pos;
  ctx_re_t load_re;
  logic load_skip;

  always_comb begin
    load_ctx = '0;
    for (int c = int'(NUM_CTX) - 1; c >= 0; c--) begin
      free[c] = mode_q[c] == CTX_FREE;
      if (free[c]) load_ctx = CTX_W'(c);
    end
  end

  assign engine_dispatch_ready = |free;
  assign load_take = dispatch_engine_load_valid && engine_dispatch_ready;
  assign load_cfg = dispatch_engine_load.rot.tag.cfg;

  // An RE loaded with the grant L ends at its first leaf unless a top-up
  // raises the grant, and no top-up is asked below A or at the cap. Such an
  // RE sets up level 0 alone, because no later turn enumerates a level.
  assign load_skip = dispatch_engine_load.grant == nodes_t'(load_cfg.layers)
      && (budget_t'(load_cfg.layers) < load_cfg.avg || budget_t'(load_cfg.layers) == load_cfg.cap);

  always_comb begin
    load_pos = '0;
    load_pos.pend_i = index_of_amp(dispatch_engine_load.rot.babai[0].i, load_cfg.qm);
    load_pos.pend_q = index_of_amp(dispatch_engine_load.rot.babai[0].q, load_cfg.qm);
    load_pos.pend_ped = dispatch_engine_load.rot.ped[0];
    load_pos.skip = load_skip;
    if (load_skip) begin
      load_pos.step = skip_step(load_cfg.layers, load_cfg.soft_en);
    end
    for (int k = 1; k < int'(MAX_LAYERS); k++) begin
      load_pos.path_i[k]   = index_of_amp(dispatch_engine_load.rot.babai[k].i, load_cfg.qm);
      load_pos.path_q[k]   = index_of_amp(dispatch_engine_load.rot.babai[k].q, load_cfg.qm);
      load_pos.path_ped[k] = dispatch_engine_load.rot.ped[k];
    end
    load_re.tag = dispatch_engine_load.rot.tag;
    load_re.order = dispatch_engine_load.rent.order;
    load_re.zdiag = dispatch_engine_load.rent.zdiag;
    load_re.yh = dispatch_engine_load.rot.yh;
    for (int k = 0; k < int'(MAX_LAYERS); k++) begin
      load_re.diag[k] = DIAG_W'(dispatch_engine_load.rent.r[k][k].re);
      for (int j = k + 1; j < int'(MAX_LAYERS); j++) begin
        load_re.off[off_index(k, j)] = dispatch_engine_load.rent.r[k][j];
      end
    end
    load_re.invn = dispatch_engine_load.rot.invn;
    load_re.lsh = dispatch_engine_load.rot.lsh;
    load_re.rclip = dispatch_engine_load.rot.rclip;
    load_re.grant = dispatch_engine_load.grant;
    load_re.cost = '0;
    load_re.prefer = '0;
    if (load_cfg.soft_en) begin
      for (int k = 0; k < int'(MAX_LAYERS); k++) begin
        for (int q = 0; q < int'(LEVEL_BITS); q++) begin
          // Each modulation takes constant bit positions, which stay inside the record
          for (int width = 2; width <= int'(LEVEL_BITS); width += 2) begin
            if (int'(load_cfg.qm) == width && k < int'(load_cfg.layers) && q < width) begin
              load_re.cost[k][q]   = dispatch_engine_load.rot.cost[k*width+q];
              load_re.prefer[k][q] = dispatch_engine_load.rot.prefer[k*width+q];
            end
          end
        end
      end
    end
  end

  // A broadcast in the load cycle applies to the new RE too
  always_comb begin
    load_cap = dispatch_engine_load.cap_eff;
    load_finish_by = dispatch_engine_load.finish_by;
    if (ingest_cap_valid && ingest_cap < dispatch_engine_load.cap_eff) begin
      load_cap = ingest_cap;
      load_finish_by = dispatch_engine_load.rot.tag.arrival + (time_t'(ingest_cap) << 2)
          + time_t'(FINISH_MARGIN);
    end
  end

  // LEAF STATE
  logic [NUM_CTX-1:0] load_stage;
  level_dist_t leaf_lam1, leaf_lam2;
  level_bits_t leaf_ml_bits1, leaf_ml_bits2;
  dist_t leaf_ml_dist1, leaf_clip1;
  dist_t [MAX_SPHERES-1:0] leaf_sphere1;

  assign load_stage = {
    load_take && load_ctx == ctx4,
    load_take && load_ctx == ctx3,
    load_take && load_ctx == ctx2,
    load_take && load_ctx == ctx1
  };

  // STAGE 1
  // Each stage reads only the record fields it needs. The position and the
  // configuration are picked in the cycle ahead.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t  re1;
  re_cfg_t  cfg1;
  ctx_pos_t pos1;
  /* verilator lint_on UNUSEDSIGNAL */
  level_bits_t path_bits1, bit_valid1;
  logic [MAX_LAYERS-1:0] below1, above1;
  logic run1, setup1, finish1, cut1, turn1, flush1, late1, job1, select1;
  logic first_select1;  // soft set-up step that also selects the level above
  logic [LEVEL_W-1:0] read_level1;
  time_t late_by1;
  logic [LEVEL_W-1:0] target1;

  // Operands picked in the cycle ahead
  yh_cplx_t row_yh1;
  r_cplx_t [TERMS-1:0] term_r1;
  amp_t [TERMS-1:0] term_t1, term_u1;
  logic [DIAG_W-1:0] diag1;

  assign re1 = re_q[ctx1];
  assign run1 = mode_q[ctx1] == CTX_RUN;
  assign setup1 = mode_q[ctx1] == CTX_SETUP;
  assign finish1 = mode_q[ctx1] == CTX_FINISH;
  assign late_by1 = now_q - finish_by_q[ctx1];
  assign late1 = !late_by1[TIME_W-1];

  // The first leaf is always searched, so a cut RE still has an ML point
  assign cut1 = run1 && pos1.started && !cfg1.unlimited && late1;
  assign turn1 = run1 && !cut1;
  assign flush1 = finish1 && flush_ready1;

  // The list pipeline builds the level below a pending symbol, a setup level,
  // or level 1 beside the first leaf.
  always_comb begin
    job1 = 1'b0;
    target1 = '0;
    if (setup1) begin
      job1 = 1'b1;
      target1 = cfg1.soft_en ? soft_setup_level(pos1.step, cfg1.layers) :
          setup_level(pos1.step, cfg1.layers);
    end else if (turn1 && pos1.level != '0 && !pos1.none) begin
      job1 = 1'b1;
      target1 = pos1.level - 1'b1;
    end else if (turn1 && pos1.level == '0 && !pos1.started && cfg1.layers > 3'd1 && !cfg1.soft_en) begin
      job1 = 1'b1;
      target1 = LEVEL_W'(1);
    end
  end

  assign select1 = turn1 && pos1.level != '0 && !pos1.none;

  // A soft RE sets up one level more and runs the first selection of each
  // level of the descent in the step after the one that builds it.
  assign first_select1 = setup1 && cfg1.soft_en && pos1.step != '0 && !pos1.skip;
  assign read_level1 = first_select1 ? target1 + 1'b1 : pos1.level;

  // Enumeration flags of the pending level
  enum_state_t enum_state2;

  always_ff @(posedge clk) begin
    if (select1) begin
      for (int l = 0; l < int'(ENUM_LEVELS); l++) begin
        if (int'(pos1.level) == l + 1) enum_state2 <= enum_q[ctx1][l];
      end
    end
  end

  // LISTS OF THE LEVEL BELOW
  logic [LEVEL_W-1:0] target3, target4;
  cost_t [LEVEL_BITS-1:0] level_cost3, level_cost4;  // bit costs of the level being built
  logic [LEVEL_BITS-1:0] level_prefer3, level_prefer4;
  logic [3:0] level_qm4;

  assign level_cost3   = re_q[ctx3].cost[target3];
  assign level_prefer3 = re_q[ctx3].prefer[target3];
  // The level leaves the cost tables of its entry at zero
  /* verilator lint_off UNUSEDSIGNAL */
  level_entry_t entry_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  scost_t slice_cost4;
  index_t [1:0] first_zi4, first_zq4;
  dist_t [1:0] first_az4, first_bz4;

  hsd_engine_level u_level (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .engine_level_valid_s1 (job1),
      .engine_level_qm_s1    (cfg1.qm),
      .engine_level_yh_s1    (row_yh1),
      .engine_level_term_r_s1(term_r1),
      .engine_level_term_t_s1(term_t1),
      .engine_level_term_u_s1(term_u1),
      .engine_level_diag_s1  (diag1),
      .level_engine_entry_s3 (entry_s3),
      .engine_level_cost_s3  (level_cost3),
      .engine_level_prefer_s3(level_prefer3),
      .level_engine_zi_s4    (first_zi4),
      .level_engine_zq_s4    (first_zq4),
      .level_engine_az_s4    (first_az4),
      .level_engine_bz_s4    (first_bz4),
      .level_engine_cost_s4  (slice_cost4)
  );

  // REGISTER FILE OF LEVEL LISTS
  // Entry {context, level}. A turn reads its own level in stage 1, and the
  // lists of a new level are written in stage 4 of the turn that builds them.
  // The write is taken from registers so that the squares of stage 3 end at
  // flops rather than at the macro pins. The context's next turn reads the
  // entry a cycle after the write.
  logic list_write3, list_write4;
  level_entry_t entry2, list_wdata4;
  dist_t [SIDE_MAX-1:0] az4, bz4;
  index_t [SIDE_MAX-1:0] zi4, zq4;
  index_t [LEVEL_BITS-1:0] flip4;

  hsd_ram_1r1w #(
      .WIDTH($bits(level_entry_t)),
      .DEPTH(ENTRIES)
  ) u_lists (
      .clk  (clk),
      .we   (list_write4),
      .waddr({ctx4, target4}),
      .wdata(list_wdata4),
      .re   (turn1 || first_select1),
      .raddr({ctx1, read_level1}),
      .rdata(entry2)
  );

  // Stage 1 to 2
  logic turn2, setup2, cut2, job2, first_select2;
  logic [LEVEL_W-1:0] target2;

  // Stage-2 fields of a turn, taken from the context state in stage 1
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_pos_t pos_turn1;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEVEL_W-1:0] level2;
  logic none2;
  logic [3:0] qm2;
  dist_t above2, parent2, pend_ped2;
  logic [LEVEL_BITS-1:0] pend_bits2;
  logic soft2;
  index_t ex_i2, ex_q2;  // symbol of the first descent at the selected level

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn2  <= 1'b0;
      setup2 <= 1'b0;
      cut2   <= 1'b0;
      job2   <= 1'b0;
    end else begin
      turn2  <= turn1;
      setup2 <= setup1;
      cut2   <= cut1;
      job2   <= job1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_select2 <= 1'b0;
    end else begin
      first_select2 <= first_select1;
    end
  end

  always_ff @(posedge clk) begin
    if (job1) begin
      target2 <= target1;
    end
  end

  assign pos_turn1 = pos_q[ctx1];

  always_ff @(posedge clk) begin
    if (turn1 || first_select1) begin
      level2 <= read_level1;
      none2 <= pos_turn1.none;
      qm2 <= re1.tag.cfg.qm;
      soft2 <= re1.tag.cfg.soft_en;
      above2 <= ped_above(pos_turn1.path_ped, re1.tag.cfg.layers, read_level1);
      for (int k = 1; k < int'(MAX_LAYERS); k++) begin
        if (int'(read_level1) == k) begin
          ex_i2 <= pos_turn1.path_i[k];
          ex_q2 <= pos_turn1.path_q[k];
        end
      end
      parent2 <= ped_above(pos_turn1.path_ped, re1.tag.cfg.layers, '0);
      pend_ped2 <= pos_turn1.pend_ped;
      pend_bits2 <= symbol_bits(re1.tag.cfg.qm, pos_turn1.pend_i, pos_turn1.pend_q);
    end
  end

  // THRESHOLDS
  dist_t [LEVEL_BITS-1:0] rel_bit3;
  dist_t [1:0] rel_clip3;
  dist_t rel_base3;
  logic [LEVEL_BITS-1:0] ml_level3;
  logic bound_pass3;
  dist_t base3;
  dist_t leaf_clip2;
  dist_t [MAX_SPHERES-1:0] leaf_sphere2;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t re2;
  /* verilator lint_on UNUSEDSIGNAL */

  assign re2 = re_q[ctx2];

  hsd_engine_bound u_bound (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .leaf_bound_lam_s1        (leaf_lam1),
      .leaf_bound_ml_bits_s1    (leaf_ml_bits1),
      .leaf_bound_ml_dist_s1    (leaf_ml_dist1),
      .leaf_bound_clip_s1       (leaf_clip1),
      .leaf_bound_sphere_s1     (leaf_sphere1),
      .engine_bound_valid_s1    (turn1 || first_select1),
      .engine_bound_unlimited_s1(cfg1.unlimited),
      .engine_bound_avg_s1      (cfg1.avg),
      .engine_bound_nodes_s1    (nodes_q[ctx1]),
      .engine_bound_below_s1    (below1),
      .engine_bound_above_s1    (above1),
      .engine_bound_bit_valid_s1(bit_valid1),
      .engine_bound_mode_s1     (cfg1.radius_mode),
      .engine_bound_path_bits_s1(path_bits1),
      .engine_bound_soft_s1     (cfg1.soft_en && !cfg1.post && cfg1.radius_mode != RADIUS_NONE),
      .engine_bound_cost_s1     (re1.cost),
      .engine_bound_prefer_s1   (re1.prefer),
      .engine_bound_rclip_s1    (re1.rclip),
      .leaf_bound_lam_s2        (leaf_lam2),
      .leaf_bound_ml_bits_s2    (leaf_ml_bits2),
      .leaf_bound_clip_s2       (leaf_clip2),
      .leaf_bound_sphere_s2     (leaf_sphere2),
      .engine_bound_level_s2    (level2),
      .engine_bound_qm_s2       (qm2),
      .engine_bound_above_s2    (above2),
      .engine_bound_ped_s2      (pend_ped2),
      .engine_bound_pend_bits_s2(pend_bits2),
      .engine_bound_cost_s2     (re2.cost[level2]),
      .engine_bound_prefer_s2   (re2.prefer[level2]),
      .bound_engine_rel_bit_s3  (rel_bit3),
      .bound_engine_rel_clip_s3 (rel_clip3),
      .bound_engine_rel_base_s3 (rel_base3),
      .bound_engine_ml_bits_s3  (ml_level3),
      .bound_engine_pass_s3     (bound_pass3),
      .bound_engine_base_s3     (base3)
  );

  // SELECTION
  dist_t pick_ped4;
  logic  pick_exists4;
  logic [SIDE_MAX-1:0] col_valid4, row_valid4;
  enum_state_t start4;
  logic first_select4;
  logic [LEVEL_W-1:0] select_level4;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t re4;
  re_cfg_t cfg4;
  pick_t pick4;
  ctx_pos_t pos4;
  /* verilator lint_on UNUSEDSIGNAL */

  assign re4  = re_q[ctx4];
  assign cfg4 = re4.tag.cfg;
  assign pos4 = pos_q[ctx4];

  hsd_engine_enum u_enum (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .engine_enum_valid_s2    ((turn2 && level2 != '0 && !none2) || first_select2),
      .engine_enum_soft_s2     (soft2),
      .engine_enum_qm_s2       (qm2),
      .engine_enum_az_s2       (entry2.az),
      .engine_enum_bz_s2       (entry2.bz),
      .engine_enum_zi_s2       (entry2.zi),
      .engine_enum_zq_s2       (entry2.zq),
      .engine_enum_state_s2    (enum_state2),
      .engine_enum_ci_s2       (entry2.ci),
      .engine_enum_cq_s2       (entry2.cq),
      .engine_enum_cq_low_s2   (entry2.cq_low),
      .engine_enum_start_s2    (first_select2),
      .engine_enum_ex_i_s2     (ex_i2),
      .engine_enum_ex_q_s2     (ex_q2),
      .engine_enum_rel_bit_s3  (rel_bit3),
      .engine_enum_rel_clip_s3 (rel_clip3),
      .engine_enum_rel_base_s3 (rel_base3),
      .engine_enum_ml_bits_s3  (ml_level3),
      .engine_enum_above_s4    (ped_above(pos4.path_ped, cfg4.layers, select_level4)),
      .enum_engine_pick_s4     (pick4),
      .enum_engine_ped_s4      (pick_ped4),
      .enum_engine_exists_s4   (pick_exists4),
      .enum_engine_col_valid_s4(col_valid4),
      .enum_engine_row_valid_s4(row_valid4),
      .enum_engine_start_s4    (start4)
  );

  // Stage 2 to 3
  logic turn3, setup3, cut3, job3, first_select3;
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_pos_t pos2_pick, pos3;
  re_cfg_t cfg2_pick, cfg3;
  /* verilator lint_on UNUSEDSIGNAL */
  dist_t rclip3;
  logic pass3, leaf3;
  level_bits_t leaf_bits2, leaf_bits3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn3  <= 1'b0;
      setup3 <= 1'b0;
      cut3   <= 1'b0;
      job3   <= 1'b0;
    end else begin
      turn3  <= turn2;
      setup3 <= setup2;
      cut3   <= cut2;
      job3   <= job2;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_select3 <= 1'b0;
    end else begin
      first_select3 <= first_select2;
    end
  end

  always_ff @(posedge clk) begin
    if (job2) begin
      target3 <= target2;
    end
  end

  // Stage 3 takes its context's fields from registers, picked in stage 2.
  // Only stage 4 and a load write them, and a load lands on a free context,
  // whose stage 3 holds no turn.
  assign pos2_pick = pos_q[ctx2];
  assign cfg2_pick = re_q[ctx2].tag.cfg;

  always_comb begin
    leaf_bits2 = path_bits(pos2_pick.path_i, pos2_pick.path_q, cfg2_pick.qm);
    leaf_bits2[0] = pend_bits2;
  end

  always_ff @(posedge clk) begin
    if (turn2) begin
      pos3 <= pos2_pick;
      cfg3 <= cfg2_pick;
      rclip3 <= re_q[ctx2].rclip;
      leaf_bits3 <= leaf_bits2;
    end
  end

  // The first turn is the first leaf, which always passes. A soft leaf is
  // chosen by the leaf processor in stage 2 and tested on its own distance.
  index_t soft_leaf_i3, soft_leaf_q3;
  dist_t soft_leaf_dist3, leaf_dist3;
  level_bits_t leaf_bits_used3;

  assign pass3 = !pos3.started || (!pos3.none
      && ((cfg3.soft_en && pos3.level == '0) ? soft_leaf_dist3 < base3 : bound_pass3));
  assign leaf3 = turn3 && pos3.level == '0;

  always_comb begin
    leaf_bits_used3 = leaf_bits3;
    leaf_dist3 = pos3.pend_ped;
    if (cfg3.soft_en) begin
      leaf_bits_used3[0] = symbol_bits(cfg3.qm, soft_leaf_i3, soft_leaf_q3);
      leaf_dist3 = soft_leaf_dist3;
    end
  end

  // A descent writes the new level's lists, a setup step or the first leaf
  // the level that they build.
  assign list_write3 = job3 && (setup3 || !pos3.started || pass3);

  // LEAF PROCESSOR
  hsd_leaf u_leaf (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .engine_leaf_ctx_s1      (ctx1),
      .engine_leaf_load_stage  (load_stage),
      .engine_leaf_valid_s2    (turn2 && level2 == '0),
      .engine_leaf_az_s2       (entry2.az),
      .engine_leaf_bz_s2       (entry2.bz),
      .engine_leaf_flip_s2     (entry2.flip),
      .engine_leaf_parent_s2   (parent2),
      .engine_leaf_soft_s2     (soft2),
      .engine_leaf_qm_s2       (qm2),
      .engine_leaf_zi_s2       (entry2.zi),
      .engine_leaf_zq_s2       (entry2.zq),
      .leaf_engine_soft_i_s3   (soft_leaf_i3),
      .leaf_engine_soft_q_s3   (soft_leaf_q3),
      .leaf_engine_soft_dist_s3(soft_leaf_dist3),
      .engine_leaf_valid_s3    (leaf3),
      .engine_leaf_pass_s3     (pass3),
      .engine_leaf_first_s3    (!pos3.started),
      .engine_leaf_bits_s3     (leaf_bits_used3),
      .engine_leaf_dist_s3     (leaf_dist3),
      .engine_leaf_layers_s3   (cfg3.layers),
      .engine_leaf_qm_s3       (cfg3.qm),
      .engine_leaf_mode_s3     (cfg3.radius_mode),
      .engine_leaf_rclip_s3    (rclip3),
      .leaf_engine_lam_s1      (leaf_lam1),
      .leaf_engine_ml_bits_s1  (leaf_ml_bits1),
      .leaf_engine_ml_dist_s1  (leaf_ml_dist1),
      .leaf_engine_clip_s1     (leaf_clip1),
      .leaf_engine_sphere_s1   (leaf_sphere1),
      .leaf_engine_lam_s2      (leaf_lam2),
      .leaf_engine_ml_bits_s2  (leaf_ml_bits2),
      .leaf_engine_clip_s2     (leaf_clip2),
      .leaf_engine_sphere_s2   (leaf_sphere2)
  );

  // Stage 3 to 4
  logic turn4, setup4, cut4, job4, pass4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn4  <= 1'b0;
      setup4 <= 1'b0;
      cut4   <= 1'b0;
      job4   <= 1'b0;
    end else begin
      turn4  <= turn3;
      setup4 <= setup3;
      cut4   <= cut3;
      job4   <= job3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_select4 <= 1'b0;
    end else begin
      first_select4 <= first_select3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_write4 <= 1'b0;
    end else begin
      list_write4 <= list_write3;
    end
  end

  always_ff @(posedge clk) begin
    if (job3) begin
      target4 <= target3;
    end
    if (list_write3) begin
      az4 <= entry_s3.az;
      bz4 <= entry_s3.bz;
      zi4 <= entry_s3.zi;
      zq4 <= entry_s3.zq;
      flip4 <= entry_s3.flip;
      level_cost4 <= level_cost3;
      level_prefer4 <= level_prefer3;
      level_qm4 <= re_q[ctx3].tag.cfg.qm;
    end
    if (turn3) begin
      pass4 <= pass3;
    end
  end

  assign select_level4 = first_select4 ? target4 + 1'b1 : pos4.level;

  // COST TABLES
  // The tables of a level are formed from the context's bit costs as its
  // lists are written, so they end at the register file and take no flops.
  // The leaf level takes each cost into its squared offsets, because the leaf
  // processor uses only the sums.
  dcost_t [SIDE_MAX-1:0] ci4, cq4, cq_low4;

  hsd_engine_cost u_cost (
      .cost_qm    (level_qm4),
      .cost_bit   (level_cost4),
      .cost_prefer(level_prefer4),
      .cost_zi    (zi4),
      .cost_zq    (zq4),
      .cost_ci    (ci4),
      .cost_cq    (cq4),
      .cost_cq_low(cq_low4)
  );

  always_comb begin
    list_wdata4.cq_low = cq_low4;
    list_wdata4.cq = cq4;
    list_wdata4.ci = ci4;
    list_wdata4.flip = flip4;
    list_wdata4.zq = zq4;
    list_wdata4.zi = zi4;
    list_wdata4.bz = bz4;
    list_wdata4.az = az4;
    if (target4 == '0) begin
      for (int p = 0; p < int'(SIDE_MAX); p++) begin
        list_wdata4.az[p] = add_sat(az4[p], dist_t'(ci4[p]));
        list_wdata4.bz[p] = add_sat(bz4[p], dist_t'(cq4[p]));
      end
    end
  end

  // STAGE 4: turn rules
  logic finish4, exhausted4;
  nodes_t nodes_next4;
  ctx_pos_t pos_next4;
  enum_state_t [ENUM_LEVELS-1:0] enum_next4;
  node_t [ENUM_LEVELS-1:0] next_next4;

  hsd_engine_turn u_turn (
      .engine_turn_valid       (turn4),
      .engine_turn_setup       (setup4),
      .engine_turn_job         (job4),
      .engine_turn_target      (target4),
      .engine_turn_pass        (pass4),
      .engine_turn_layers      (cfg4.layers),
      .engine_turn_limit       (cfg4.unlimited ? NODE_LIMIT : turn_grant[ctx4]),
      .engine_turn_nodes       (nodes_q[ctx4]),
      .engine_turn_soft        (cfg4.soft_en),
      .engine_turn_first_select(first_select4),
      .engine_turn_select_level(select_level4),
      .engine_turn_pos         (pos4),
      .engine_turn_enum        (enum_q[ctx4]),
      .engine_turn_next        (next_q[ctx4]),
      .engine_turn_col_pick    (pick4.col),
      .engine_turn_row_pick    (pick4.row),
      .engine_turn_amp_i       (pick4.amp_i),
      .engine_turn_amp_q       (pick4.amp_q),
      .engine_turn_pick_ped    (pick_ped4),
      .engine_turn_exists      (pick_exists4),
      .engine_turn_col         (col_valid4),
      .engine_turn_row         (row_valid4),
      .engine_turn_start       (start4),
      .engine_turn_zi          (first_zi4),
      .engine_turn_zq          (first_zq4),
      .engine_turn_az          (first_az4),
      .engine_turn_bz          (first_bz4),
      .engine_turn_cost        (slice_cost4),
      .turn_engine_pos         (pos_next4),
      .turn_engine_enum        (enum_next4),
      .turn_engine_next        (next_next4),
      .turn_engine_nodes       (nodes_next4),
      .turn_engine_finish      (finish4),
      .turn_engine_done        (exhausted4)
  );


  logic setup_done4;

  assign setup_done4 = cfg4.soft_en ? soft_setup_last(
      pos4.step, cfg4.layers
  ) : setup_last(
      pos4.step, cfg4.layers
  );

  // NEXT TURN OPERANDS
  // Stage 4 always holds the context that reaches stage 1 in the next cycle,
  // so that turn's operands are picked from the state as stage 4 or a load
  // writes it. This keeps the context select out of the stage-1 products.
  logic load0, setup0, live0;
  ctx_pos_t pos0;
  // The operands need the configuration, R and the rotated vector
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_re_t  re0;
  /* verilator lint_on UNUSEDSIGNAL */

  assign load0 = load_take && load_ctx == ctx4;

  always_comb begin
    pos0 = pos_next4;
    re0 = re_q[ctx4];
    setup0 = mode_q[ctx4] == CTX_SETUP && !(setup4 && setup_done4);
    if (load0) begin
      pos0 = load_pos;
      re0 = load_re;
      setup0 = 1'b1;
    end
  end

  // Stage 1 reads the position and configuration only in setup and run
  assign live0 = load0 || mode_q[ctx4] == CTX_SETUP || mode_q[ctx4] == CTX_RUN;

  always_ff @(posedge clk) begin
    if (live0) begin
      pos1 <= pos0;
      cfg1 <= re0.tag.cfg;
      path_bits1 <= path_bits(pos0.path_i, pos0.path_q, re0.tag.cfg.qm);
      for (int k = 0; k < int'(MAX_LAYERS); k++) begin
        below1[k] <= k < int'(pos0.level) || (k == 0 && pos0.level == '0);
        above1[k] <= k > int'(pos0.level);
        for (int q = 0; q < int'(LEVEL_BITS); q++) begin
          bit_valid1[k][q] <= q < int'(re0.tag.cfg.qm) && k < int'(re0.tag.cfg.layers);
        end
      end
    end
  end

  hsd_engine_operand u_operand (
      .clk                     (clk),
      .engine_operand_setup    (setup0),
      .engine_operand_soft     (re0.tag.cfg.soft_en),
      .engine_operand_pos      (pos0),
      .engine_operand_layers   (re0.tag.cfg.layers),
      .engine_operand_qm       (re0.tag.cfg.qm),
      .engine_operand_yh       (re0.yh),
      .engine_operand_diag     (re0.diag),
      .engine_operand_off      (re0.off),
      .operand_engine_yh_s1    (row_yh1),
      .operand_engine_term_r_s1(term_r1),
      .operand_engine_term_t_s1(term_t1),
      .operand_engine_term_u_s1(term_u1),
      .operand_engine_diag_s1  (diag1)
  );

  // TIME BASE
  // The time base is registered where it enters the engine, so its long wire
  // from ingest ends at a flop. The copy adds the step that ingest takes at the
  // same edge, because the time base stops while an output stalls, and it is
  // reset with the time base, so it equals ingest_now in every cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else begin
      now_q <= ingest_now + time_t'(ingest_now_step);
    end
  end

  // TOP-UP REQUEST
  logic [NUM_CTX-1:0] topup_ending;
  logic [CTX_W-1:0] topup_ctx_q;  // the request's context, registered in u_topup
  logic topup_take;

  // The request is dropped in the cycle of a turn that reaches the grant, so
  // a top-up never lands on an RE that has just ended by its old grant.
  always_comb begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      topup_ending[c] = (ctx4 == CTX_W'(c) && (finish4 || cut4))
          || (turn3 && ctx3 == CTX_W'(c) && nodes_q[c] + 1'b1 == turn_grant[c]);
    end
  end

  hsd_engine_topup u_topup (
      .clk(clk),
      .rst_n(rst_n),
      .engine_topup_load(load_take),
      .engine_topup_load_ctx(load_ctx),
      .engine_topup_load_grant(load_re.grant),
      .engine_topup_turn(turn1),
      .engine_topup_turn_ctx(ctx1),
      .engine_topup_live({
        mode_q[3] inside {CTX_SETUP, CTX_RUN},
        mode_q[2] inside {CTX_SETUP, CTX_RUN},
        mode_q[1] inside {CTX_SETUP, CTX_RUN},
        mode_q[0] inside {CTX_SETUP, CTX_RUN}
      }),
      .engine_topup_setup({
        mode_q[3] == CTX_SETUP,
        mode_q[2] == CTX_SETUP,
        mode_q[1] == CTX_SETUP,
        mode_q[0] == CTX_SETUP
      }),
      .engine_topup_ending(topup_ending),
      .engine_topup_unlimited({
        re_q[3].tag.cfg.unlimited,
        re_q[2].tag.cfg.unlimited,
        re_q[1].tag.cfg.unlimited,
        re_q[0].tag.cfg.unlimited
      }),
      .engine_topup_layers({
        re_q[3].tag.cfg.layers,
        re_q[2].tag.cfg.layers,
        re_q[1].tag.cfg.layers,
        re_q[0].tag.cfg.layers
      }),
      .engine_topup_step({pos_q[3].step, pos_q[2].step, pos_q[1].step, pos_q[0].step}),
      .engine_topup_soft({
        re_q[3].tag.cfg.soft_en,
        re_q[2].tag.cfg.soft_en,
        re_q[1].tag.cfg.soft_en,
        re_q[0].tag.cfg.soft_en
      }),
      .engine_topup_avg({
        re_q[3].tag.cfg.avg, re_q[2].tag.cfg.avg, re_q[1].tag.cfg.avg, re_q[0].tag.cfg.avg
      }),
      .engine_topup_cap({
        re_q[3].tag.cfg.cap, re_q[2].tag.cfg.cap, re_q[1].tag.cfg.cap, re_q[0].tag.cfg.cap
      }),
      .engine_topup_grant({re_q[3].grant, re_q[2].grant, re_q[1].grant, re_q[0].grant}),
      .engine_topup_nodes(nodes_q),
      .engine_topup_finish_by(finish_by_q),
      .engine_topup_now(now_q),
      .topup_engine_turn_grant(turn_grant),
      .engine_dispatch_topup_req(engine_dispatch_topup_req),
      .engine_dispatch_topup_need(engine_dispatch_topup_need),
      .dispatch_engine_topup_valid(dispatch_engine_topup_valid),
      .topup_engine_ctx(topup_ctx_q),
      .topup_engine_take(topup_take)
  );

  // CONTROL STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_q <= '0;
      mode_q <= '{default: CTX_FREE};
      nodes_q <= '0;
      exh_q <= '0;
      capl_q <= '0;
      cut_q <= '0;
      nlim_q <= '0;
      done_q <= '0;
      cap_eff_q <= '0;
      finish_by_q <= '0;
    end else begin
      slot_q <= slot_q + 1'b1;
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        if (load_take && load_ctx == CTX_W'(c)) begin
          mode_q[c] <= CTX_SETUP;
          nodes_q[c] <= nodes_t'(load_cfg.layers) - nodes_t'(1);
          {exh_q[c], capl_q[c], cut_q[c], nlim_q[c], done_q[c]} <= '0;
          cap_eff_q[c] <= load_cap;
          finish_by_q[c] <= load_finish_by;
        end else begin
          if (ingest_cap_valid && (mode_q[c] == CTX_SETUP || mode_q[c] == CTX_RUN)
              && !re_q[c].tag.cfg.unlimited && ingest_cap < cap_eff_q[c]) begin
            cap_eff_q[c] <= ingest_cap;
            finish_by_q[c] <= re_q[c].tag.arrival + (time_t'(ingest_cap) << 2)
                + time_t'(FINISH_MARGIN);
          end
          if (flush1 && ctx1 == CTX_W'(c)) begin
            mode_q[c] <= CTX_FREE;
          end
          if (setup4 && ctx4 == CTX_W'(c) && setup_done4) begin
            mode_q[c] <= CTX_RUN;
          end
          if (cut4 && ctx4 == CTX_W'(c)) begin
            mode_q[c] <= CTX_FINISH;
            cut_q[c]  <= 1'b1;
          end
          if (turn4 && ctx4 == CTX_W'(c)) begin
            nodes_q[c] <= nodes_next4;
            if (finish4) begin
              mode_q[c] <= CTX_FINISH;
              done_q[c] <= exhausted4;
              exh_q[c] <= !exhausted4 && !cfg4.unlimited;
              capl_q[c] <= !exhausted4 && !cfg4.unlimited && turn_grant[ctx4] == nodes_t'(cfg4.cap);
              nlim_q[c] <= !exhausted4 && cfg4.unlimited;
            end
          end
        end
      end
    end
  end

  // DATAPATH STATE
  always_ff @(posedge clk) begin
    for (int c = 0; c < int'(NUM_CTX); c++) begin
      if (load_take && load_ctx == CTX_W'(c)) begin
        re_q[c]  <= load_re;
        pos_q[c] <= load_pos;
      end else begin
        if (topup_take && topup_ctx_q == CTX_W'(c)) begin
          re_q[c].grant <= re_q[c].grant + nodes_t'(dispatch_engine_topup_nodes);
        end
        if ((turn4 || setup4) && ctx4 == CTX_W'(c)) begin
          pos_q[c]  <= pos_next4;
          enum_q[c] <= enum_next4;
          next_q[c] <= next_next4;
        end
      end
    end
  end

  // COMPLETION RECORDS
  eng_done_t flush_record;

  always_comb begin
    flush_record = '0;
    flush_record.tag = re1.tag;
    flush_record.order = re1.order;
    flush_record.zdiag = re1.zdiag;
    flush_record.nodes = nodes_q[ctx1];
    flush_record.grant = turn_grant[ctx1];
    flush_record.held = re1.grant;
    flush_record.exh = exh_q[ctx1];
    flush_record.capl = capl_q[ctx1];
    flush_record.cut = cut_q[ctx1];
    flush_record.nlim = nlim_q[ctx1];
    flush_record.done = done_q[ctx1];
    flush_record.d_ml = leaf_ml_dist1;
    flush_record.invn = re1.invn;
    flush_record.lsh = re1.lsh;
    flush_record.rclip = re1.rclip;
  end

  hsd_engine_done u_done (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .engine_done_flush_valid(finish1),
      .done_engine_flush_ready(flush_ready1),
      .engine_done_ctx        (ctx1),
      .engine_done_record     (flush_record),
      .engine_done_lam        (leaf_lam1),
      .engine_done_ml_bits    (leaf_ml_bits1),
      .engine_done_sphere     (leaf_sphere1),
      .engine_done_cost       (re1.cost),
      .engine_done_prefer     (re1.prefer),
      .engine_llr_valid       (engine_llr_valid),
      .engine_llr_age         (engine_llr_age),
      .llr_engine_grant       (llr_engine_grant),
      .engine_llr_done        (engine_llr_done)
  );

endmodule
