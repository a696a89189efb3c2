// Completion arbiter and LLR formation.
module hsd_llr
  import hsd_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic         [NUM_ENGINES-1:0] engine_llr_valid,
    input  age_t         [NUM_ENGINES-1:0] engine_llr_age,
    output logic         [NUM_ENGINES-1:0] llr_engine_grant,
    input  eng_done_t    [NUM_ENGINES-1:0] engine_llr_done,
    input  logic                           dispatch_llr_erase_valid,
    output logic                           llr_dispatch_erase_ready,
    input  re_tag_t                        dispatch_llr_erase_tag,
    output logic                           llr_apr_rd_en,
    output logic         [     SLOT_W-1:0] llr_apr_rd_slot,
    input  logic                           apr_llr_rd_valid,
    input  logic                           apr_llr_rd_retry,
    input  llr_bytes_t                     apr_llr_rd_bytes,
    output logic                           llr_rob_valid,
    output rob_rec_t                       llr_rob_rec,
    output logic                           llr_dispatch_credit_valid,
    output pool_credit_t                   llr_dispatch_credit
);

  localparam int unsigned NUM_REQ = NUM_ENGINES + 1;
  localparam int unsigned ERASE_REQ = NUM_ENGINES;
  localparam int unsigned LANES = MAX_BITS / 2;  // each RE passes the lanes twice
  localparam int unsigned HALF_D_W = D_W / 2;
  localparam int unsigned PART_W = HALF_D_W + INVN_W;
  localparam int unsigned PROD_W = D_W + INVN_W;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned MAG_W = 7;
  localparam int unsigned ROUND_W = LD_W + 1;
  localparam int unsigned WIDE_W = D_W + 3;  // signed sums of distances and costs
  localparam int unsigned LA_F_W = LLR_W + 3;  // a priori LLR aligned to F
  localparam int unsigned OUT_W = LD_W + 1;  // L_D - LA_F before the clip

  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [LD_W-1:0] ld_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // Scalars shared by all lanes of one half
  typedef struct packed {
    logic phase;
    logic erased;
    logic fixed;
    logic extrinsic;
    logic [MAG_W-1:0] clip;
    logic signed [LSH_W-1:0] lsh;
    logic [INVN_W-1:0] invn;
  } half_ctl_t;

  // Record fields that ride along with the LLRs
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic last_in_alloc;
    logic stat_en;
    logic [2:0] layers;
    logic [3:0] qm;
    order_t order;
    logic extrinsic;
    logic [1:0] frac;
    logic [1:0] apr_frac;
    logic [MAG_W-1:0] clip;
    stat_beat_t stat;  // hard bits in level order until the record
  } rec_meta_t;

  // ARBITER
  logic [NUM_REQ-1:0] arb_valid;
  age_t [NUM_REQ-1:0] arb_age;
  logic [NUM_REQ-1:0] arb_grant;

  assign arb_valid = {dispatch_llr_erase_valid, engine_llr_valid};
  assign arb_age   = {dispatch_llr_erase_tag.seq[AGE_W-1:0], engine_llr_age};

  hsd_llr_arb #(
      .NUM_REQ(NUM_REQ),
      .AGE_W  (AGE_W)
  ) u_arb (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_arb_valid(arb_valid),
      .req_arb_age  (arb_age),
      .arb_req_grant(arb_grant)
  );

  assign llr_engine_grant = arb_grant[NUM_ENGINES-1:0];
  assign llr_dispatch_erase_ready = arb_grant[ERASE_REQ];

  // TAKE
  // An engine drives its record in the cycle after its grant, so the
  // erased RE's tag waits one cycle to arrive beside it.
  logic      [NUM_REQ-1:0] take_q;
  re_tag_t                 take_erase_tag_q;
  logic                    take;
  logic                    take_erase;
  eng_done_t               take_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_q <= '0;
    end else begin
      take_q <= arb_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (arb_grant[ERASE_REQ]) begin
      take_erase_tag_q <= dispatch_llr_erase_tag;
    end
  end

  assign take = |take_q;
  assign take_erase = take_q[ERASE_REQ];

  always_comb begin
    take_done = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (take_q[engine]) begin
        take_done = take_done | engine_llr_done[engine];
      end
    end
    if (take_erase) begin
      take_done.tag = take_erase_tag_q;
    end
  end

  // POOL CREDIT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_dispatch_credit_valid <= 1'b0;
    end else begin
      llr_dispatch_credit_valid <= take && !take_erase;
    end
  end

  always_ff @(posedge clk) begin
    if (take && !take_erase) begin
      llr_dispatch_credit.unlimited <= take_done.tag.cfg.unlimited;
      llr_dispatch_credit.avg <= take_done.tag.cfg.avg;
      llr_dispatch_credit.grant <= take_done.held;
      llr_dispatch_credit.nodes <= take_done.nodes;
    end
  end

  // HOLD REGISTER
  // Grants come at most every second cycle, so a record arrives only when
  // the lanes are free or finishing the second half of the one before.
  logic      hold_valid_q0;
  logic      hold_phase_q0;
  // The pool's credit takes the held grant from the arriving record, so it is not read here
  /* verilator lint_off UNUSEDSIGNAL */
  eng_done_t hold_done_q0;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q0 <= 1'b0;
      hold_phase_q0 <= 1'b0;
    end else begin
      hold_valid_q0 <= take || (hold_valid_q0 && !hold_phase_q0);
      hold_phase_q0 <= !take && hold_valid_q0 && !hold_phase_q0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      hold_done_q0 <= take_done;
    end
  end

  // HALF SELECT AND DISTANCE DIFFERENCE
  half_ctl_t                  hold_ctl_q0;
  rec_meta_t                  hold_meta_q0;
  logic      [MAX_LAYERS-1:0] hold_level_mask_q0;
  logic                       hold_soft_q0;

  logic                       half_valid_q1;
  half_ctl_t                  half_ctl_q1;
  rec_meta_t                  half_meta_q1;
  dist_t     [     LANES-1:0] lane_delta_q1;
  logic      [     LANES-1:0] lane_reached_q1;
  logic      [     LANES-1:0] lane_ml_q1;

  always_comb begin
    hold_ctl_q0.phase = hold_phase_q0;
    hold_ctl_q0.erased = hold_done_q0.tag.erased;
    hold_ctl_q0.fixed = (hold_done_q0.tag.cfg.radius_mode != RADIUS_NONE);
    hold_ctl_q0.extrinsic = hold_soft_q0 && !hold_done_q0.tag.cfg.post;
    hold_ctl_q0.clip = hold_done_q0.tag.cfg.clip;
    hold_ctl_q0.lsh = hold_done_q0.lsh;
    hold_ctl_q0.invn = hold_done_q0.invn;
  end

  assign hold_soft_q0 = hold_done_q0.tag.cfg.soft_en && !hold_done_q0.tag.erased;

  always_comb begin
    for (int level = 0; level < MAX_LAYERS; level++) begin
      hold_level_mask_q0[level] = (level < int'(hold_done_q0.tag.cfg.layers));
    end
  end

  always_comb begin
    hold_meta_q0.slot = hold_done_q0.tag.seq[SLOT_W-1:0];
    hold_meta_q0.last_in_alloc = hold_done_q0.tag.last_in_alloc;
    hold_meta_q0.stat_en = hold_done_q0.tag.cfg.stat_en;
    hold_meta_q0.layers = hold_done_q0.tag.cfg.layers;
    hold_meta_q0.qm = hold_done_q0.tag.cfg.qm;
    hold_meta_q0.order = hold_done_q0.order;
    hold_meta_q0.extrinsic = hold_ctl_q0.extrinsic;
    hold_meta_q0.frac = hold_done_q0.tag.cfg.frac;
    hold_meta_q0.apr_frac = hold_done_q0.tag.cfg.apr_frac;
    hold_meta_q0.clip = hold_done_q0.tag.cfg.clip;
    hold_meta_q0.stat.zero = '0;
    hold_meta_q0.stat.zapr = hold_soft_q0 && hold_done_q0.tag.zapr;
    hold_meta_q0.stat.hard = hold_done_q0.tag.erased ? '0 : hold_done_q0.ml_bits;
    hold_meta_q0.stat.index = hold_done_q0.tag.index;
    hold_meta_q0.stat.tail = hold_done_q0.tail;
    hold_meta_q0.stat.done = hold_done_q0.done;
    hold_meta_q0.stat.nlim = hold_done_q0.nlim;
    hold_meta_q0.stat.zdiag = |(hold_done_q0.zdiag & hold_level_mask_q0);
    hold_meta_q0.stat.erased = hold_done_q0.tag.erased;
    hold_meta_q0.stat.cut = hold_done_q0.cut;
    hold_meta_q0.stat.capl = hold_done_q0.capl;
    hold_meta_q0.stat.exh = hold_done_q0.exh;
    hold_meta_q0.stat.alloc = hold_done_q0.tag.alloc;
    hold_meta_q0.stat.grant = hold_done_q0.grant;
    hold_meta_q0.stat.nodes = hold_done_q0.nodes;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q1 <= 1'b0;
    end else begin
      half_valid_q1 <= hold_valid_q0;
    end
  end

  // The clip radius limits the difference directly: min(lam, D + RCLIP) - D
  // equals min(lam - D, RCLIP), also where D + RCLIP saturates. In extrinsic
  // mode the radius of each bit moves by its cost, up where the ML bit is
  // the preferred one and down otherwise, and a radius at or below zero
  // clips the bit to D.
  wide_t hold_d_ml_q0;
  wide_t hold_rclip_q0;

  assign hold_d_ml_q0  = wide_t'(hold_done_q0.d_ml);
  assign hold_rclip_q0 = wide_t'(hold_done_q0.rclip);

  for (genvar lane = 0; lane < LANES; lane++) begin : g_diff
    dist_t lam;
    cost_t cost;
    logic  ml;
    logic  prefer;
    wide_t shift;
    wide_t diff;
    wide_t bound;
    wide_t over_clip;

    assign lam = hold_phase_q0 ? hold_done_q0.lam[lane+LANES] : hold_done_q0.lam[lane];
    assign ml = hold_phase_q0 ? hold_done_q0.ml_bits[lane+LANES] : hold_done_q0.ml_bits[lane];
    assign cost = hold_phase_q0 ? hold_done_q0.cost[lane+LANES] : hold_done_q0.cost[lane];
    assign prefer = hold_phase_q0 ? hold_done_q0.prefer[lane+LANES] : hold_done_q0.prefer[lane];

    always_comb begin
      if (!hold_ctl_q0.extrinsic) begin
        shift = '0;
      end else if (ml == prefer) begin
        shift = wide_t'(cost);
      end else begin
        shift = -wide_t'(cost);
      end
    end

    assign diff = wide_t'(lam) - hold_d_ml_q0;
    assign bound = hold_rclip_q0 + shift;
    assign over_clip = wide_t'(lam) - hold_d_ml_q0 - hold_rclip_q0 - shift;

    always_ff @(posedge clk) begin
      if (hold_valid_q0) begin
        if (diff < 0) begin
          lane_delta_q1[lane] <= '0;
        end else if (hold_ctl_q0.fixed && bound <= 0) begin
          lane_delta_q1[lane] <= '0;
        end else if (hold_ctl_q0.fixed && over_clip > 0) begin
          lane_delta_q1[lane] <= bound[D_W-1:0];
        end else begin
          lane_delta_q1[lane] <= diff[D_W-1:0];
        end
        lane_reached_q1[lane] <= (lam != DMAX);
        lane_ml_q1[lane] <= ml;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid_q0) begin
      half_ctl_q1  <= hold_ctl_q0;
      half_meta_q1 <= hold_meta_q0;
    end
  end

  // PARTIAL PRODUCTS
  logic                              half_valid_q2;
  half_ctl_t                         half_ctl_q2;
  rec_meta_t                         half_meta_q2;
  logic      [LANES-1:0][PART_W-1:0] lane_prod_lo_q2;
  logic      [LANES-1:0][PART_W-1:0] lane_prod_hi_q2;
  logic      [LANES-1:0]             lane_nonzero_q2;
  logic      [LANES-1:0]             lane_reached_q2;
  logic      [LANES-1:0]             lane_ml_q2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q2 <= 1'b0;
    end else begin
      half_valid_q2 <= half_valid_q1;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_q1) begin
      half_ctl_q2  <= half_ctl_q1;
      half_meta_q2 <= half_meta_q1;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_prod_lo_q2[lane] <= PART_W'(lane_delta_q1[lane][HALF_D_W-1:0]) * PART_W'(half_ctl_q1.invn);
        lane_prod_hi_q2[lane] <= PART_W'(lane_delta_q1[lane][D_W-1:HALF_D_W]) * PART_W'(half_ctl_q1.invn);
        lane_nonzero_q2[lane] <= |lane_delta_q1[lane];
      end
      lane_reached_q2 <= lane_reached_q1;
      lane_ml_q2 <= lane_ml_q1;
    end
  end

  // FULL PRODUCT
  logic                              half_valid_q3;
  half_ctl_t                         half_ctl_q3;
  rec_meta_t                         half_meta_q3;
  logic      [LANES-1:0][PROD_W-1:0] lane_prod_q3;
  logic      [LANES-1:0]             lane_nonzero_q3;
  logic      [LANES-1:0]             lane_reached_q3;
  logic      [LANES-1:0]             lane_ml_q3;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q3 <= 1'b0;
    end else begin
      half_valid_q3 <= half_valid_q2;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_q2) begin
      half_ctl_q3  <= half_ctl_q2;
      half_meta_q3 <= half_meta_q2;
      for (int lane = 0; lane < LANES; lane++) begin
        lane_prod_q3[lane] <= PROD_W'(lane_prod_lo_q2[lane])
                            + (PROD_W'(lane_prod_hi_q2[lane]) << HALF_D_W);
      end
      lane_nonzero_q3 <= lane_nonzero_q2;
      lane_reached_q3 <= lane_reached_q2;
      lane_ml_q3 <= lane_ml_q2;
    end
  end

  // SCALE SHIFT
  // The product is shifted by LSH - 1 and saturated to 12 bits. Rounding then
  // adds one and drops a bit, which equals adding 2^(LSH-1) before an LSH shift.
  logic                              half_valid_q4;
  // The last lane stage needs only part of the carried control
  /* verilator lint_off UNUSEDSIGNAL */
  half_ctl_t                         half_ctl_q4;
  /* verilator lint_on UNUSEDSIGNAL */
  rec_meta_t                         half_meta_q4;
  logic        [LANES-1:0][LD_W-1:0] lane_scaled_q4;
  logic        [LANES-1:0]           lane_nonzero_q4;
  logic        [LANES-1:0]           lane_reached_q4;
  logic        [LANES-1:0]           lane_ml_q4;
  logic signed [LSH_W-1:0]           scale_shift;
  logic                              scale_shift_out;

  assign scale_shift = half_ctl_q3.lsh - LSH_W'(1);
  assign scale_shift_out = (scale_shift > $signed(LSH_W'((1 << SHIFT_W) - 1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q4 <= 1'b0;
    end else begin
      half_valid_q4 <= half_valid_q3;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_q3) begin
      half_ctl_q4  <= half_ctl_q3;
      half_meta_q4 <= half_meta_q3;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [PROD_W-1:0] shifted;
        shifted = scale_shift_out ? '0 : (lane_prod_q3[lane] >> scale_shift[SHIFT_W-1:0]);
        lane_scaled_q4[lane] <= (|shifted[PROD_W-1:LD_W]) ? '1 : shifted[LD_W-1:0];
      end
      lane_nonzero_q4 <= lane_nonzero_q3;
      lane_reached_q4 <= lane_reached_q3;
      lane_ml_q4 <= lane_ml_q3;
    end
  end

  // MAGNITUDE AND SIGN
  // A lane leaves L_D, or its final LLR where the RE is erased or the bit
  // was never reached. A final LLR is within the clip level and
  // takes no a priori part, so the record stage passes it unchanged.
  logic                  half_valid_q5;
  logic                  half_phase_q5;
  rec_meta_t             half_meta_q5;
  ld_t       [LANES-1:0] lane_ld_q5;
  logic      [LANES-1:0] lane_final_q5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_valid_q5 <= 1'b0;
    end else begin
      half_valid_q5 <= half_valid_q4;
    end
  end

  always_ff @(posedge clk) begin
    if (half_valid_q4) begin
      half_phase_q5 <= half_ctl_q4.phase;
      half_meta_q5  <= half_meta_q4;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [ROUND_W-1:0] rounded;
        logic [   LD_W-1:0] mag;
        logic               final_value;
        rounded = ({1'b0, lane_scaled_q4[lane]} + ROUND_W'(1)) >> 1;
        final_value = half_ctl_q4.erased || !lane_reached_q4[lane];
        if (half_ctl_q4.erased) begin
          mag = '0;
        end else if (!lane_reached_q4[lane]) begin
          mag = LD_W'(half_ctl_q4.clip);
        end else if (!lane_nonzero_q4[lane]) begin
          mag = '0;
        end else if (half_ctl_q4.lsh < 1) begin
          mag = LD_W'(LD_MAX);
        end else if (rounded > ROUND_W'(LD_MAX)) begin
          mag = LD_W'(LD_MAX);
        end else if (rounded == '0) begin
          mag = LD_W'(1);
        end else begin
          mag = rounded[LD_W-1:0];
        end
        lane_ld_q5[lane] <= lane_ml_q4[lane] ? -$signed(mag) : $signed(mag);
        lane_final_q5[lane] <= final_value;
      end
    end
  end

  // A PRIORI BYTES
  // The RE's entry is read while its second half passes stage 2 and again at
  // stage 3 when the read was retried, so it is held here before the record.
  logic       apr_read_first;
  logic       apr_read_again;
  llr_bytes_t record_apr_q;

  assign apr_read_first = half_valid_q2 && half_ctl_q2.phase && half_meta_q2.extrinsic;
  assign apr_read_again = half_valid_q3 && half_ctl_q3.phase && half_meta_q3.extrinsic
                          && apr_llr_rd_retry;
  assign llr_apr_rd_en = apr_read_first || apr_read_again;
  assign llr_apr_rd_slot = apr_read_again ? half_meta_q3.slot : half_meta_q2.slot;

  always_ff @(posedge clk) begin
    if (apr_llr_rd_valid) begin
      record_apr_q <= apr_llr_rd_bytes;
    end
  end

  // RECORD
  // The first half waits one cycle here and meets the second at the output.
  ld_t [LANES-1:0] low_ld_q6;
  logic [LANES-1:0] low_final_q6;
  ld_t [MAX_BITS-1:0] level_ld;
  logic [MAX_BITS-1:0] level_final;
  ld_t [MAX_BITS-1:0] out_ld;
  logic [MAX_BITS-1:0] out_final;
  logic [MAX_BITS-1:0] out_hard;
  llr_t [MAX_BITS-1:0] out_llr;
  stat_beat_t record_stat;
  logic record_ready;

  always_ff @(posedge clk) begin
    if (half_valid_q5 && !half_phase_q5) begin
      low_ld_q6 <= lane_ld_q5;
      low_final_q6 <= lane_final_q5;
    end
  end

  assign level_ld = {lane_ld_q5, low_ld_q6};
  assign level_final = {lane_final_q5, low_final_q6};
  assign record_ready = half_valid_q5 && half_phase_q5;

  // Original layer l = order[k] takes level k's bits; qm and L pick the source
  always_comb begin
    out_ld = '0;
    out_final = '0;
    out_hard = '0;
    for (int out_bit = 0; out_bit < MAX_BITS; out_bit++) begin
      for (int half_qm = 1; half_qm <= MAX_LAYERS; half_qm++) begin
        for (int level = 0; level < MAX_LAYERS; level++) begin
          if ((half_meta_q5.qm == 4'(2 * half_qm))
              && (out_bit / (2 * half_qm) < MAX_LAYERS)
              && (level * 2 * half_qm + out_bit % (2 * half_qm) < MAX_BITS)
              && (level < int'(half_meta_q5.layers))
              && (out_bit / (2 * half_qm) < int'(half_meta_q5.layers))
              && (int'(half_meta_q5.order[level]) == out_bit / (2 * half_qm))) begin
            out_ld[out_bit] = level_ld[level*2*half_qm+out_bit%(2*half_qm)];
            out_final[out_bit] = level_final[level*2*half_qm+out_bit%(2*half_qm)];
            out_hard[out_bit] = half_meta_q5.stat.hard[level*2*half_qm+out_bit%(2*half_qm)];
          end
        end
      end
    end
  end

  // Extrinsic LLR L_D - LA_F, or L_D alone, clipped to the clip level
  always_comb begin
    for (int out_bit = 0; out_bit < MAX_BITS; out_bit++) begin
      logic signed [ LLR_W-1:0] apr;
      logic signed [LA_F_W-1:0] apr_aligned;
      logic        [LA_F_W-1:0] apr_mag;
      logic signed [ OUT_W-1:0] value;
      apr = record_apr_q[out_bit*LLR_W+:LLR_W];
      if (apr == llr_t'(-128)) begin
        apr = llr_t'(-127);
      end
      apr_mag = (apr < 0) ? LA_F_W'(-apr) : LA_F_W'(apr);
      apr_mag = (apr_mag + (LA_F_W'(1) << (half_meta_q5.apr_frac - half_meta_q5.frac - 2'd1)))
                >> (half_meta_q5.apr_frac - half_meta_q5.frac);
      if (half_meta_q5.frac >= half_meta_q5.apr_frac) begin
        apr_aligned = LA_F_W'(apr) <<< (half_meta_q5.frac - half_meta_q5.apr_frac);
      end else if (apr < 0) begin
        apr_aligned = -$signed(apr_mag);
      end else begin
        apr_aligned = $signed(apr_mag);
      end
      if (!half_meta_q5.extrinsic || out_final[out_bit]) begin
        apr_aligned = '0;
      end
      value = OUT_W'(out_ld[out_bit]) - OUT_W'(apr_aligned);
      if (value > $signed(OUT_W'(half_meta_q5.clip))) begin
        out_llr[out_bit] = $signed({1'b0, half_meta_q5.clip});
      end else if (value < -$signed(OUT_W'(half_meta_q5.clip))) begin
        out_llr[out_bit] = -$signed({1'b0, half_meta_q5.clip});
      end else begin
        out_llr[out_bit] = value[LLR_W-1:0];
      end
    end
  end

  always_comb begin
    record_stat = half_meta_q5.stat;
    record_stat.hard = out_hard;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_rob_valid <= 1'b0;
    end else begin
      llr_rob_valid <= record_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (record_ready) begin
      llr_rob_rec.slot <= half_meta_q5.slot;
      llr_rob_rec.llr <= out_llr;
      llr_rob_rec.nbytes <= re_bytes(half_meta_q5.layers, half_meta_q5.qm);
      llr_rob_rec.last_in_alloc <= half_meta_q5.last_in_alloc;
      llr_rob_rec.stat_en <= half_meta_q5.stat_en;
      llr_rob_rec.stat <= record_stat;
    end
  end

endmodule
