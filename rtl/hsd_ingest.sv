// Input stream parsing, RE tagging, erasure of lost REs, staging and admission.
module hsd_ingest
  import hsd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    // Input stream
    input logic s_axis_tvalid,
    output logic s_axis_tready,
    input logic [127:0] s_axis_tdata,
    input logic [23:0] s_axis_tuser,
    input logic s_axis_tlast,
    // A priori stream
    input logic s_axis_apr_tvalid,
    output logic s_axis_apr_tready,
    input logic [127:0] s_axis_apr_tdata,
    input logic [8:0] s_axis_apr_tuser,
    input logic s_axis_apr_tlast,
    // Allocation control
    input logic ctrl_ingest_enable,
    input logic ctrl_ingest_pend_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The first PRB does not change the stream's layout.
    input desc_t ctrl_ingest_pend_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TAG_W-1:0] ctrl_ingest_pend_tag,
    input logic [QUEUE_DEPTH-1:0][7:0] ctrl_ingest_pend_numbers,  // oldest first
    input logic [QUEUE_DEPTH-1:0] ctrl_ingest_pend_mask,
    input logic ctrl_ingest_budget_hold,
    output logic ingest_ctrl_take,
    output logic ingest_ctrl_err_misorder,
    output logic ingest_ctrl_err_short,
    output logic ingest_ctrl_err_notlast,
    input logic [QUEUE_DEPTH-1:0][7:0] ctrl_ingest_soft_numbers,  // by soft slot
    input logic [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_first,
    input logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] ctrl_ingest_soft_res,
    input logic [QUEUE_DEPTH-1:0][5:0] ctrl_ingest_soft_bytes,
    input logic [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_lead_last,
    input logic [QUEUE_DEPTH-1:0][3:0] ctrl_ingest_soft_lead_done,
    input logic [QUEUE_DEPTH-1:0][5:0] ctrl_ingest_soft_lead_part,
    input logic [TAG_W:0] ctrl_ingest_soft_tail,
    output logic ingest_ctrl_err_amisorder,
    output logic ingest_ctrl_err_ashort,
    output logic ingest_ctrl_err_anotlast,
    // QR
    output logic ingest_qr_valid,
    input logic qr_ingest_ready,
    output qr_in_t ingest_qr_group,
    // Rotation
    output logic ingest_rotate_valid,
    input logic rotate_ingest_ready,
    output rx_re_t ingest_rotate_re,
    // Look-ahead
    output logic ingest_la_valid,
    input logic la_ingest_ready,
    output rx_re_t ingest_la_re,
    // Flow control
    input logic dispatch_ingest_taken,
    input logic [4:0] egress_ingest_bytes,
    input logic egress_ingest_stall,
    // Time base and cap broadcast
    output time_t ingest_now,
    output logic ingest_now_step,
    output logic ingest_cap_valid,
    output budget_t ingest_cap,
    output logic [SEQ_W-1:0] ingest_cap_seq
);

  localparam int unsigned COL_SLOTS = 2;  // one group waiting for QR, one being written
  localparam int unsigned COL_SLOT_W = $clog2(COL_SLOTS);
  localparam int unsigned COL_COUNT_W = $clog2(COL_SLOTS + 1);
  localparam int unsigned STAGE_DEPTH = 64;
  localparam int unsigned STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam int unsigned STAGE_PTR_W = STAGE_ADDR_W + 1;
  localparam int unsigned PEND_W = $clog2(PENDING_MAX_SOFT + 1);
  localparam int unsigned BUCKET_W = $clog2(PACE_BYTES + 1);
  localparam int unsigned BYTES_W = 17;
  localparam int unsigned SC_W = 12;  // subcarriers of a symbol, up to 3,276
  localparam int unsigned SYM_W = 4;
  localparam int unsigned SUBCARRIERS_PER_PRB = 12;
  localparam int unsigned BUDGET_BYTES_SHIFT = 6;  // 64 bytes per node of cap
  localparam logic [BUCKET_W-1:0] PACE_STEP = BUCKET_W'(16);
  localparam logic [BUCKET_W-1:0] BUCKET_FULL = BUCKET_W'(PACE_BYTES);
  localparam logic [BYTES_W-1:0] UNLIMITED_BYTES = BYTES_W'(32768);
  localparam int unsigned BEAT_BYTES = 16;
  localparam int unsigned APR_BEATS = 2 * APR_WINDOW;  // every RE spans at most two beats
  localparam int unsigned APR_BEAT_W = $clog2(APR_BEATS);
  localparam int unsigned APR_ROW_W = APR_BEAT_W - 1;  // one bank holds every second beat
  localparam int unsigned APR_ADDR_W = APR_BEAT_W + $clog2(BEAT_BYTES);
  localparam int unsigned RE_BYTES_MAX = MAX_BITS;

  // Received vector and tag, staged until the a priori bytes are joined
  typedef struct packed {
    re_tag_t tag;
    ant_vec_t y;
    logic [15:0] nv;
  } staged_re_t;

  typedef logic [BEAT_BYTES*LLR_W-1:0] apr_word_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_ARMED,
    ST_ACTIVE,
    ST_DROP,
    ST_DROP_END,  // dropping after the allocation's last RE
    ST_ERASE
  } state_e;

  // HELD BEAT
  // A flagged beat that skips an allocation or closes one and matches a
  // pending descriptor, or the column 0 that ends a drop, is taken off the
  // stream and replayed once the erasure before it is done, so tready never
  // has to look at tuser.
  logic         held_valid_q;
  logic [127:0] held_data_q;
  logic [ 23:0] held_user_q;
  logic         held_last_q;
  logic         in_valid;
  logic         in_ready;
  logic         in_fire;
  logic         hold_capture;
  logic [127:0] in_data;
  logic [ 23:0] in_user;
  logic         in_last;

  assign in_valid = held_valid_q || s_axis_tvalid;
  assign in_data  = held_valid_q ? held_data_q : s_axis_tdata;
  assign in_user  = held_valid_q ? held_user_q : s_axis_tuser;
  assign in_last  = held_valid_q ? held_last_q : s_axis_tlast;
  assign in_fire  = in_valid && in_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
    end else if (hold_capture) begin
      held_valid_q <= 1'b1;
    end else if (in_fire) begin
      held_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_capture) begin
      held_data_q <= in_data;
      held_user_q <= in_user;
      held_last_q <= in_last;
    end
  end

  // BEAT FIELDS
  logic [ 2:0] beat_kind;
  logic [ 3:0] beat_sym;
  logic        beat_first;
  logic [ 7:0] beat_alloc_num;
  logic [15:0] beat_nv;

  assign beat_kind      = in_user[2:0];
  assign beat_sym       = in_user[6:3];
  assign beat_first     = in_user[7];
  assign beat_alloc_num = in_user[15:8];
  assign beat_nv        = in_user[23:8];

  // ACTIVE DESCRIPTOR
  state_e                state_q;
  re_cfg_t               cfg_q;
  logic    [        1:0] order_q;
  logic    [        7:0] alloc_num_q;
  logic    [  TAG_W-1:0] tag_q;
  logic    [        1:0] col_last_q;  // L - 1
  logic    [        3:0] grp_last_q;  // G - 1
  logic    [  SYM_W-1:0] sym_last_q;  // NSYM - 1
  logic    [   SC_W-1:0] sc_last_q;  // 12 NPRB - 1
  logic    [        5:0] re_bytes_q;
  logic    [BYTES_W-1:0] byte_limit_q;
  logic    [        5:0] re_bytes_next;
  logic    [BYTES_W-1:0] byte_limit_next;
  logic                  arm;
  logic                  armed;

  assign arm = state_q == ST_IDLE && ctrl_ingest_pend_valid;
  assign armed = state_q == ST_ARMED;

  // A new descriptor's sizes apply from the cycle after it is armed
  assign re_bytes_next = arm ? re_bytes(
      ctrl_ingest_pend_desc.layers, ctrl_ingest_pend_desc.qm
  ) : re_bytes_q;
  assign byte_limit_next = !arm ? byte_limit_q
      : ctrl_ingest_pend_desc.unlimited ? UNLIMITED_BYTES
      : BYTES_W'(ctrl_ingest_pend_desc.cap) << BUDGET_BYTES_SHIFT;

  always_ff @(posedge clk) begin
    if (arm) begin
      cfg_q.layers <= ctrl_ingest_pend_desc.layers;
      cfg_q.qm <= ctrl_ingest_pend_desc.qm;
      cfg_q.radius_mode <= ctrl_ingest_pend_desc.radius_mode;
      cfg_q.unlimited <= ctrl_ingest_pend_desc.unlimited;
      cfg_q.stat_en <= ctrl_ingest_pend_desc.stat_en;
      cfg_q.soft_en <= ctrl_ingest_pend_desc.soft_en;
      cfg_q.post <= ctrl_ingest_pend_desc.post;
      cfg_q.frac <= ctrl_ingest_pend_desc.frac;
      cfg_q.apr_frac <= ctrl_ingest_pend_desc.apr_frac;
      cfg_q.avg <= ctrl_ingest_pend_desc.avg;
      cfg_q.cap <= ctrl_ingest_pend_desc.cap;
      cfg_q.clip <= ctrl_ingest_pend_desc.clip;
      order_q <= ctrl_ingest_pend_desc.order_mode;
      alloc_num_q <= ctrl_ingest_pend_desc.alloc_num;
      tag_q <= ctrl_ingest_pend_tag;
      col_last_q <= 2'(ctrl_ingest_pend_desc.layers - 3'd1);
      grp_last_q <= ctrl_ingest_pend_desc.group - 4'd1;
      sym_last_q <= ctrl_ingest_pend_desc.num_sym - 4'd1;
      sc_last_q <= SC_W'(ctrl_ingest_pend_desc.num_prb) * SC_W'(SUBCARRIERS_PER_PRB) - 1'b1;
      re_bytes_q <= re_bytes_next;
      byte_limit_q <= byte_limit_next;
    end
  end

  // POSITION IN THE ALLOCATION
  logic                   col_phase_q;  // expecting channel columns
  logic [            1:0] col_q;
  logic [            3:0] sub_q;  // RE within the group
  logic                   grp_ok_q;  // every column of this group arrived
  logic [      SYM_W-1:0] sym_q;
  logic [       SC_W-1:0] sc_q;
  logic [    INDEX_W-1:0] index_q;
  logic [      SEQ_W-1:0] seq_q;
  logic [      GRP_W-1:0] grp_q;
  logic [      SYM_W-1:0] stop_sym_q;  // first symbol not to erase

  // BEAT CHECKS
  logic                   first_beat;
  logic                   start;
  logic [            2:0] expected_kind;
  logic                   beat_expected;
  logic                   take_beat;
  logic                   col_fire;
  logic                   rx_fire;
  logic                   col_last;
  logic                   sym_last_beat;
  logic                   flag_close;
  logic                   close_event;
  logic                   close_match;
  logic                   close_drop;
  logic                   close_drop_late_q;
  logic                   misorder;
  logic                   dropping;
  logic                   resync;
  logic                   drop_fire;
  logic                   short_symbol;
  logic                   no_tlast;
  logic [QUEUE_DEPTH-1:0] pend_live;
  logic [QUEUE_DEPTH-1:0] pend_match;
  logic                   skip_match;
  logic                   skip_fire;

  assign first_beat = beat_first && beat_kind == 3'd0 && beat_sym == '0;
  assign expected_kind = col_phase_q ? {1'b0, col_q} : KIND_RX;

  // The start and expected-beat tests are made on the held and the live beat
  // apart, so the held-beat select steers two bits rather than the user field.
  function automatic logic user_starts(input logic [15:0] user, input logic [7:0] alloc_num);
    return user[7] && user[2:0] == 3'd0 && user[6:3] == '0 && user[15:8] == alloc_num;
  endfunction

  function automatic logic user_expected(input logic [7:0] user, input logic [2:0] kind,
                                         input logic [SYM_W-1:0] sym);
    return !user[7] && user[2:0] == kind && user[6:3] == sym;
  endfunction

  assign start = armed && (held_valid_q ? user_starts(
      held_user_q[15:0], alloc_num_q
  ) : user_starts(
      s_axis_tuser[15:0], alloc_num_q
  ));
  assign beat_expected = held_valid_q ? user_expected(
      held_user_q[7:0], expected_kind, sym_q
  ) : user_expected(
      s_axis_tuser[7:0], expected_kind, sym_q
  );
  assign take_beat = in_fire && (start || (state_q == ST_ACTIVE && beat_expected));
  assign col_fire = take_beat && col_phase_q;
  assign rx_fire = take_beat && !col_phase_q;

  assign col_last = col_q == col_last_q;
  assign sym_last_beat = !col_phase_q && sc_q == sc_last_q;

  assign dropping = state_q == ST_DROP || state_q == ST_DROP_END;
  assign flag_close = in_fire && beat_first && (state_q == ST_ACTIVE || dropping);
  assign close_event = flag_close && state_q == ST_ACTIVE;
  assign close_drop = flag_close && !close_match;
  assign misorder = in_fire && state_q == ST_ACTIVE && !beat_first && !beat_expected;
  assign resync = in_fire && state_q == ST_DROP && !beat_first && beat_kind == 3'd0
      && beat_sym >= stop_sym_q && beat_sym <= sym_last_q;
  assign drop_fire = in_fire && ((armed && !start && !skip_match)
      || (dropping && !beat_first && !resync) || misorder || close_drop);
  assign short_symbol = take_beat && in_last && !sym_last_beat;
  assign no_tlast = take_beat && !in_last && sym_last_beat;

  assign hold_capture = (flag_close && close_match) || resync || skip_fire;

  // SKIP
  // A first beat for a younger pending descriptor skips the armed one, whose
  // REs are all erased. The beat is held and compared again with each new
  // oldest descriptor, so the skips run oldest first and stop at the first
  // match. Entry 0 is the armed descriptor and cannot match here.
  //
  // A flagged beat that closes an allocation is compared in its own cycle,
  // because a descriptor pushed during the erasure must not match it. Entry
  // 0 is masked while a take is on its way to allocation control, since it
  // is then the allocation being closed.
  always_comb begin
    pend_live = ctrl_ingest_pend_mask;
    pend_live[0] = ctrl_ingest_pend_mask[0] && !ingest_ctrl_take;
    for (int unsigned age = 0; age < QUEUE_DEPTH; age++) begin
      pend_match[age] = pend_live[age] && ctrl_ingest_pend_numbers[age] == beat_alloc_num;
    end
  end

  assign skip_match  = armed && first_beat && beat_alloc_num != alloc_num_q && |pend_match;
  assign skip_fire   = in_fire && skip_match;
  assign close_match = first_beat && |pend_match;

  // ERASURE
  logic re_fire;
  logic erase_run;
  logic erase_fire;
  logic rx_admit;
  logic re_last_in_group;
  logic re_last_in_sym;
  logic re_last_in_alloc;

  assign erase_run = (state_q == ST_DROP || state_q == ST_ERASE) && sym_q < stop_sym_q;
  assign erase_fire = erase_run && rx_admit;
  assign re_fire = rx_fire || erase_fire;

  assign re_last_in_group = sub_q == grp_last_q;
  assign re_last_in_sym = sc_q == sc_last_q;
  assign re_last_in_alloc = re_last_in_sym && sym_q == sym_last_q;

  // STATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (arm) begin
            state_q <= ST_ARMED;
          end
        end
        ST_ARMED: begin
          if (take_beat) begin
            state_q <= short_symbol ? ST_ERASE : ST_ACTIVE;
          end else if (skip_fire) begin
            state_q <= ST_ERASE;
          end
        end
        ST_ACTIVE: begin
          if (rx_fire && re_last_in_alloc) begin
            state_q <= ST_IDLE;
          end else if (short_symbol || flag_close) begin
            state_q <= ST_ERASE;
          end else if (misorder) begin
            state_q <= ST_DROP;
          end
        end
        // An erasure that reaches the allocation's end does not end the
        // drop, because the allocation stays open until a flagged beat.
        ST_DROP: begin
          if (erase_fire && re_last_in_alloc) begin
            state_q <= flag_close ? ST_IDLE : ST_DROP_END;
          end else if (resync || flag_close) begin
            state_q <= ST_ERASE;
          end
        end
        ST_DROP_END: begin
          if (flag_close) begin
            state_q <= ST_IDLE;
          end
        end
        ST_ERASE: begin
          if (erase_fire && re_last_in_alloc) begin
            state_q <= ST_IDLE;
          end else if (!erase_run) begin
            state_q <= ST_ACTIVE;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // A short symbol and a misordered beat erase the rest of the current
  // symbol, a resync beat the symbols before its own, a flagged beat the
  // rest of the allocation or all of a skipped one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_sym_q <= '0;
    end else if (flag_close || skip_fire) begin
      stop_sym_q <= sym_last_q + 1'b1;
    end else if (resync) begin
      stop_sym_q <= beat_sym;
    end else if (short_symbol || misorder) begin
      stop_sym_q <= sym_q + 1'b1;
    end
  end

  // POSITION UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_phase_q <= 1'b1;
      col_q       <= '0;
      sub_q       <= '0;
      grp_ok_q    <= 1'b0;
      sym_q       <= '0;
      sc_q        <= '0;
      index_q     <= '0;
      seq_q       <= '0;
      grp_q       <= '0;
    end else if (col_fire) begin
      if (col_last) begin
        col_phase_q <= 1'b0;
        col_q       <= '0;
        grp_ok_q    <= 1'b1;
      end else begin
        col_q <= col_q + 1'b1;
      end
    end else if (re_fire) begin
      // An erasure that starts among the columns drops the columns taken so far.
      col_q <= '0;
      seq_q <= seq_q + 1'b1;
      if (re_last_in_group) begin
        col_phase_q <= 1'b1;
        sub_q       <= '0;
        grp_ok_q    <= 1'b0;
        grp_q       <= grp_q + GRP_W'(grp_ok_q);
      end else begin
        col_phase_q <= 1'b0;
        sub_q       <= sub_q + 1'b1;
      end
      if (re_last_in_sym) begin
        sc_q  <= '0;
        sym_q <= re_last_in_alloc ? '0 : sym_q + 1'b1;
      end else begin
        sc_q <= sc_q + 1'b1;
      end
      index_q <= re_last_in_alloc ? '0 : index_q + 1'b1;
    end
  end

  // Take, error and cap pulses leave from flops. A flagged beat that ends a
  // drop is not counted again, because the drop has already set MISORDER. A
  // skipped descriptor is taken with one MISORDER and no cap broadcast,
  // because none of its REs is searched. A close that also drops its beat
  // sends its second MISORDER a cycle late, when the erasure keeps the input
  // stalled and no other MISORDER can arise.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingest_ctrl_take         <= 1'b0;
      ingest_ctrl_err_misorder <= 1'b0;
      ingest_ctrl_err_short    <= 1'b0;
      ingest_ctrl_err_notlast  <= 1'b0;
      ingest_cap_valid         <= 1'b0;
      close_drop_late_q        <= 1'b0;
    end else begin
      ingest_ctrl_take         <= (take_beat && start) || skip_fire;
      ingest_ctrl_err_misorder <= drop_fire || skip_fire || close_event || close_drop_late_q;
      close_drop_late_q        <= close_event && close_drop;
      ingest_ctrl_err_short    <= short_symbol;
      ingest_ctrl_err_notlast  <= no_tlast;
      ingest_cap_valid         <= take_beat && start && !cfg_q.unlimited;
    end
  end

  assign ingest_cap = cfg_q.cap;

  // The broadcast reaches every RE tagged before it. Its sequence number marks
  // them, not a time stamp, because a stamp moved at release can lie past the
  // broadcast although its RE was accepted before it.
  assign ingest_cap_seq = seq_q;

  // TIME BASES
  // A stalled cycle still counts when it takes a received vector or follows
  // one that did, so REs taken during a stall are stamped two counts apart.
  // REs are stamped on ingest's own base, which also stops while the oldest
  // RE waits for a priori bytes alone. The offset counts the cycles in which
  // only that base stopped, so one add at release moves a stamp onto the
  // block's base.
  time_t now_q;
  time_t stamp_now_q;
  time_t stamp_offset_q;
  logic  rx_taken_q1;
  logic  now_advance;
  logic  stamp_advance;
  logic  time_stop;  // ingest's own base
  logic  apr_wait;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_taken_q1 <= 1'b0;
    end else begin
      rx_taken_q1 <= rx_fire;
    end
  end

  assign time_stop     = egress_ingest_stall || apr_wait;
  assign now_advance   = !egress_ingest_stall || rx_fire || rx_taken_q1;
  assign stamp_advance = !time_stop || rx_fire || rx_taken_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_q <= '0;
    end else if (now_advance) begin
      now_q <= now_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_now_q <= '0;
    end else if (stamp_advance) begin
      stamp_now_q <= stamp_now_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_offset_q <= '0;
    end else if (now_advance && !stamp_advance) begin
      stamp_offset_q <= stamp_offset_q + 1'b1;
    end
  end

  assign ingest_now = now_q;
  assign ingest_now_step = now_advance;

  // ADMISSION
  // The admission test is formed a cycle ahead from the next counts, once for
  // a cycle with an RE taken and once without, so the RE handshake only picks
  // one and stays off the counter adders.
  logic [  PEND_W-1:0] pend_count_q;
  logic [BUCKET_W-1:0] bucket_q;
  logic [ BYTES_W-1:0] outstanding_q;
  logic                rx_admit_q;
  logic [  PEND_W-1:0] pend_idle;
  logic [  PEND_W-1:0] pend_fire;
  logic [  BUCKET_W:0] bucket_idle_sum;
  logic [  BUCKET_W:0] bucket_fire_sum;
  logic [BUCKET_W-1:0] bucket_idle;
  logic [BUCKET_W-1:0] bucket_fire;
  logic [ BYTES_W-1:0] outstanding_idle;
  logic [ BYTES_W-1:0] outstanding_fire;
  logic                admit_idle;
  logic                admit_fire;
  logic                admit_stall_ok;
  logic                admit_budget_ok;
  logic                unlimited_next;
  logic                soft_next;
  logic [  PEND_W-1:0] pend_limit;
  logic                group_idle_ok;
  logic                group_fire_ok;
  logic                col_clear_next;  // no group waits for QR in the next cycle

  function automatic logic [BUCKET_W-1:0] bucket_clamp(input logic [BUCKET_W:0] sum);
    return sum > (BUCKET_W + 1)'(BUCKET_FULL) ? BUCKET_FULL : sum[BUCKET_W-1:0];
  endfunction

  assign rx_admit = rx_admit_q;

  assign pend_idle = pend_count_q - PEND_W'(dispatch_ingest_taken);
  assign pend_fire = pend_count_q + PEND_W'(1) - PEND_W'(dispatch_ingest_taken);
  assign bucket_idle_sum = (BUCKET_W + 1)'(bucket_q) + (BUCKET_W + 1)'(PACE_STEP);
  assign bucket_fire_sum = (BUCKET_W + 1)'(bucket_q) - (BUCKET_W + 1)'(re_bytes_q)
      + (BUCKET_W + 1)'(PACE_STEP);
  assign bucket_idle = bucket_clamp(bucket_idle_sum);
  assign bucket_fire = bucket_clamp(bucket_fire_sum);
  assign outstanding_idle = outstanding_q - BYTES_W'(egress_ingest_bytes);
  assign outstanding_fire = outstanding_q + BYTES_W'(re_bytes_q) - BYTES_W'(egress_ingest_bytes);

  assign admit_idle = pend_idle < pend_limit
      && bucket_idle >= BUCKET_W'(re_bytes_next)
      && outstanding_idle + BYTES_W'(re_bytes_next) <= byte_limit_next;
  assign admit_fire = pend_fire < pend_limit
      && bucket_fire >= BUCKET_W'(re_bytes_next)
      && outstanding_fire + BYTES_W'(re_bytes_next) <= byte_limit_next;

  // Stall and unlimited rules
  // The stall term comes from the output ports, but it only reaches the
  // admission flop, so tready keeps no path from the sinks.
  assign unlimited_next = arm ? ctrl_ingest_pend_desc.unlimited : cfg_q.unlimited;

  // A soft RE of two or more layers may wait behind more REs, because it
  // also waits for its look-ahead path. Every other RE keeps the hard limit,
  // so hard traffic is admitted as without soft input.
  assign soft_next = arm ? ctrl_ingest_pend_desc.soft_en && ctrl_ingest_pend_desc.layers > 3'd1
      : cfg_q.soft_en && cfg_q.layers > 3'd1;
  assign pend_limit = soft_next ? PEND_W'(PENDING_MAX_SOFT) : PEND_W'(PENDING_MAX);
  assign admit_stall_ok = !(rx_fire && time_stop);
  assign admit_budget_ok = unlimited_next || !ctrl_ingest_budget_hold;

  // Group rule
  // The first RE of a group waits until QR has taken every group handed to
  // it, so that groups of four subcarriers never queue in front of QR.
  assign group_idle_ok = sub_q != '0 || col_clear_next;
  assign group_fire_ok = !re_last_in_group || col_clear_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_count_q  <= '0;
      bucket_q      <= BUCKET_FULL;
      outstanding_q <= '0;
      rx_admit_q    <= 1'b0;
    end else if (re_fire) begin
      pend_count_q  <= pend_fire;
      bucket_q      <= bucket_fire;
      outstanding_q <= outstanding_fire;
      rx_admit_q    <= admit_fire && admit_stall_ok && admit_budget_ok && group_fire_ok;
    end else begin
      pend_count_q  <= pend_idle;
      bucket_q      <= bucket_idle;
      outstanding_q <= outstanding_idle;
      rx_admit_q    <= admit_idle && admit_budget_ok && group_idle_ok;
    end
  end

  // The ready depends on the state and the expected beat kind only, so no
  // path runs from tuser to tready. Column beats never wait, because the
  // group rule leaves at most one group in front of QR and the other slot
  // free for writing.
  always_comb begin
    case (state_q)
      ST_IDLE: in_ready = 1'b0;
      ST_ARMED: in_ready = ctrl_ingest_enable;
      ST_ACTIVE: in_ready = ctrl_ingest_enable && (col_phase_q || rx_admit);
      ST_DROP, ST_DROP_END: in_ready = ctrl_ingest_enable;
      default: in_ready = 1'b0;
    endcase
  end

  assign s_axis_tready = in_ready && !held_valid_q;

  // CHANNEL COLUMN STAGING
  // A group goes to QR with its first RE, which carries the pilot when it was
  // received and leaves it zero when it was erased. The group's columns stay
  // in the write slot until then, and no column beat can arrive meanwhile.
  ant_vec_t [ MAX_LAYERS-1:0] col_h_q        [COL_SLOTS];
  ant_vec_t                   col_pilot_q    [COL_SLOTS];
  logic     [      GRP_W-1:0] col_grp_q      [COL_SLOTS];
  logic     [            2:0] col_layers_q   [COL_SLOTS];
  logic     [            3:0] col_qm_q       [COL_SLOTS];
  logic     [            1:0] col_order_q    [COL_SLOTS];
  logic                       col_soft_q     [COL_SLOTS];
  logic     [ COL_SLOT_W-1:0] col_wr_q;
  logic     [ COL_SLOT_W-1:0] col_rd_q;
  logic     [COL_COUNT_W-1:0] col_count_q;
  logic     [COL_COUNT_W-1:0] col_count_next;
  logic                       col_handoff;
  logic                       qr_fire;

  assign col_handoff    = re_fire && grp_ok_q && sub_q == '0;
  assign qr_fire        = ingest_qr_valid && qr_ingest_ready;
  assign col_count_next = col_count_q + COL_COUNT_W'(col_handoff) - COL_COUNT_W'(qr_fire);
  assign col_clear_next = col_count_next == '0;

  // Column 0 clears the other columns so that a group of fewer layers
  // reaches QR with zeros, not stale data, in its unused columns.
  always_ff @(posedge clk) begin
    for (int unsigned col = 0; col < MAX_LAYERS; col++) begin
      if (col_fire && (beat_kind == 3'(col) || beat_kind == 3'd0)) begin
        col_h_q[col_wr_q][col] <= beat_kind == 3'(col) ? ant_vec_t'(in_data) : ant_vec_t'('0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (col_fire) begin
      col_grp_q[col_wr_q]    <= grp_q;
      col_layers_q[col_wr_q] <= cfg_q.layers;
      col_qm_q[col_wr_q]     <= cfg_q.qm;
      col_order_q[col_wr_q]  <= order_q;
      col_soft_q[col_wr_q]   <= cfg_q.soft_en;
    end
    if (col_handoff) begin
      col_pilot_q[col_wr_q] <= rx_fire ? ant_vec_t'(in_data) : ant_vec_t'('0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_wr_q    <= '0;
      col_rd_q    <= '0;
      col_count_q <= '0;
    end else begin
      if (col_handoff) begin
        col_wr_q <= col_wr_q + 1'b1;
      end
      if (qr_fire) begin
        col_rd_q <= col_rd_q + 1'b1;
      end
      col_count_q <= col_count_next;
    end
  end

  assign ingest_qr_valid            = col_count_q != '0;
  assign ingest_qr_group.grp        = col_grp_q[col_rd_q];
  assign ingest_qr_group.layers     = col_layers_q[col_rd_q];
  assign ingest_qr_group.qm         = col_qm_q[col_rd_q];
  assign ingest_qr_group.order_mode = col_order_q[col_rd_q];
  assign ingest_qr_group.h          = col_h_q[col_rd_q];
  assign ingest_qr_group.pilot      = col_pilot_q[col_rd_q];
  assign ingest_qr_group.soft_en    = col_soft_q[col_rd_q];

  // RE TAGGING
  // The tag register loads every cycle, because only the cycle after a taken
  // RE writes it to staging. This keeps the RE handshake off its enables. An
  // erased RE carries whatever vector was on the input, which nothing
  // downstream reads.
  logic       re_valid_q1;
  staged_re_t re_q1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      re_valid_q1 <= 1'b0;
    end else begin
      re_valid_q1 <= re_fire;
    end
  end

  always_ff @(posedge clk) begin
    re_q1.tag.seq            <= seq_q;
    re_q1.tag.alloc          <= tag_q;
    re_q1.tag.grp            <= grp_q;
    re_q1.tag.index          <= index_q;
    re_q1.tag.first_in_group <= sub_q == '0;
    re_q1.tag.last_in_group  <= re_last_in_group && grp_ok_q;
    re_q1.tag.last_in_alloc  <= re_last_in_alloc;
    re_q1.tag.erased         <= !rx_fire;
    re_q1.tag.zapr           <= 1'b0;
    re_q1.tag.arrival        <= stamp_now_q;
    re_q1.tag.cfg            <= cfg_q;
    re_q1.y                  <= ant_vec_t'(in_data);
    re_q1.nv                 <= beat_nv;
  end

  // A PRIORI STREAM
  // The stream walks the soft ring from its own head. A flagged beat acts as
  // soon as it is offered: it closes the open allocation and skips the soft
  // descriptors ahead of its match in that cycle, even while the window keeps
  // it waiting. Closing or skipping only after the take would hang, because
  // the REs of the allocation being closed hold the window back.
  logic [        TAG_W:0] apr_head_q;
  logic                   apr_open_q;
  logic                   apr_live_q;
  logic                   apr_any;  // a soft descriptor is pending on the stream
  logic                   apr_active;
  logic                   apr_flag;
  logic [            7:0] apr_number;
  logic                   apr_fire;
  logic                   apr_flag_eval;
  logic                   apr_start;
  logic                   apr_continue;
  logic                   apr_misindex;  // a beat of the open allocation out of order
  logic                   apr_stray;  // a beat while no allocation is open
  logic                   apr_quiet;  // no event of an earlier beat left to report
  logic [        TAG_W:0] apr_owed_q;
  logic [QUEUE_DEPTH-1:0] slot_match;
  logic [QUEUE_DEPTH-1:0] slot_fits;
  logic                   match_any;
  logic [      TAG_W-1:0] match_age;
  logic [      TAG_W-1:0] match_slot;
  logic [  RUN_SEQ_W-1:0] rel_seq_q;  // oldest RE not released to rotation
  logic [  RUN_SEQ_W-1:0] read_seq_q;  // oldest RE left in staging
  logic                   stage_read;
  logic [  RUN_SEQ_W-1:0] la_seq_q;  // oldest RE not passed by the look-ahead reader
  logic [STAGE_PTR_W-1:0] la_rd_q;
  logic                   la_together;  // both readers at one RE
  logic                   la_room;
  logic                   la_read;  // the look-ahead reader alone
  logic                   la_take;  // the look-ahead reader reads, alone or with rotation
  logic                   la_pass;
  logic                   la_block;
  logic                   out_pop;
  logic [  RUN_SEQ_W-1:0] run_seq_q;  // REs tagged on the input stream

  assign apr_flag   = s_axis_apr_tuser[8];
  assign apr_number = s_axis_apr_tuser[7:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_live_q <= 1'b0;
    end else begin
      apr_live_q <= 1'b1;
    end
  end

  assign apr_any = ctrl_ingest_soft_tail != apr_head_q;
  assign apr_active = apr_live_q && ctrl_ingest_enable && apr_any;

  function automatic logic in_window(input logic [RUN_SEQ_W-1:0] seq,
                                     input logic [RUN_SEQ_W-1:0] oldest);
    logic [RUN_SEQ_W-1:0] ahead;
    ahead = seq - oldest;
    return ahead < RUN_SEQ_W'(APR_WINDOW);
  endfunction

  // REs completed by the first `span` bytes of an RE of `size` bytes
  function automatic logic [3:0] res_in(input logic [5:0] span, input logic [5:0] size);
    logic [3:0] count;
    count = '0;
    for (int unsigned k = 1; k <= BEAT_BYTES / 2; k++) begin
      if (9'(span) >= 9'(k) * 9'(size)) begin
        count = 4'(k);
      end
    end
    return count;
  endfunction

  // Match and window by slot
  // A slot is live while it is pending and not the open allocation, which a
  // flagged beat closes before it is compared. The oldest match is found
  // through masks of older slots, which depend on the head alone, to keep
  // tuser a short way from tready.
  logic [QUEUE_DEPTH-1:0] slot_live;
  logic [QUEUE_DEPTH-1:0] slot_oldest;
  logic [QUEUE_DEPTH-1:0] slot_older   [QUEUE_DEPTH];

  // A slot is pending when it lies from the head up to the tail, all of the
  // ring when the two differ in the wrap bit alone.
  logic [      TAG_W-1:0] head_slot;
  logic [      TAG_W-1:0] tail_slot;
  logic                   ring_wrapped;

  assign head_slot = apr_head_q[TAG_W-1:0];
  assign tail_slot = ctrl_ingest_soft_tail[TAG_W-1:0];
  assign ring_wrapped = apr_head_q[TAG_W] != ctrl_ingest_soft_tail[TAG_W];

  always_comb begin
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      logic from_head;
      logic before_tail;
      from_head = TAG_W'(slot) >= head_slot;
      before_tail = TAG_W'(slot) < tail_slot;
      slot_live[slot] = (ring_wrapped ? from_head || before_tail : from_head && before_tail)
          && !(apr_open_q && TAG_W'(slot) == head_slot);
      slot_fits[slot] = in_window(ctrl_ingest_soft_lead_last[slot], rel_seq_q);
      for (int unsigned other = 0; other < QUEUE_DEPTH; other++) begin
        slot_older[slot][other] = TAG_W'(other) - head_slot < TAG_W'(slot) - head_slot;
      end
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      slot_match[slot] = slot_live[slot] && ctrl_ingest_soft_numbers[slot] == apr_number;
    end
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      slot_oldest[slot] = slot_match[slot] && !(|(slot_match & slot_older[slot]));
    end
  end

  always_comb begin
    match_slot = '0;
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (slot_oldest[slot]) begin
        match_slot = match_slot | TAG_W'(slot);
      end
    end
  end

  assign match_any = |slot_match;
  assign match_age = match_slot - head_slot;

  // Open allocation
  logic [RUN_SEQ_W-1:0] open_first_q;
  logic [  INDEX_W-1:0] open_res_q;
  logic [          5:0] open_bytes_q;
  logic [  INDEX_W-1:0] open_done_q;  // REs whose bytes are all in
  logic [          5:0] open_part_q;  // bytes of the next RE already in
  logic [  INDEX_W-1:0] beat_res;
  logic [  INDEX_W-1:0] done_next;
  logic [  INDEX_W-1:0] last_touched;
  logic [          5:0] part_next;
  logic                 fits_continue;
  logic                 apr_last_beat;
  logic                 apr_short;
  logic                 apr_notlast;
  logic                 apr_end;
  logic [          7:0] open_index_q;  // index of the next beat
  logic                 apr_index_ok;

  // The first beat's figures come with the matching slot, picked by its
  // one-hot mask to stay off the encoder.
  logic [  INDEX_W-1:0] lead_res;
  logic [          3:0] lead_done;
  logic [          5:0] lead_part;
  logic [  INDEX_W-1:0] continue_done;
  logic [          5:0] continue_part;

  always_comb begin
    lead_res  = '0;
    lead_done = '0;
    lead_part = '0;
    for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
      if (slot_oldest[slot]) begin
        lead_res  = lead_res | ctrl_ingest_soft_res[slot];
        lead_done = lead_done | ctrl_ingest_soft_lead_done[slot];
        lead_part = lead_part | ctrl_ingest_soft_lead_part[slot];
      end
    end
  end

  assign continue_done = open_done_q + INDEX_W'(res_in(open_part_q + 6'(BEAT_BYTES), open_bytes_q));
  assign continue_part = open_part_q + 6'(BEAT_BYTES) - 6'(res_in(
      open_part_q + 6'(BEAT_BYTES), open_bytes_q
  )) * open_bytes_q;
  assign beat_res = apr_flag ? lead_res : open_res_q;
  assign done_next = apr_flag ? INDEX_W'(lead_done) : continue_done;
  assign part_next = apr_flag ? lead_part : continue_part;

  // The beat's last byte can lie past the allocation's count, which is
  // ignored, so the last RE it touches is clipped to the allocation.
  always_comb begin
    last_touched = open_done_q + INDEX_W'(res_in(open_part_q + 6'(BEAT_BYTES - 1), open_bytes_q));
    if (last_touched >= open_res_q) begin
      last_touched = open_res_q - 1'b1;
    end
  end

  assign fits_continue = in_window(open_first_q + RUN_SEQ_W'(last_touched), rel_seq_q);

  // A flagged beat that matches nothing is dropped, like every beat while no
  // allocation is open and every beat out of order, so only a match or a beat
  // of the open allocation in order waits for the window. Nothing is taken
  // while the events of an earlier beat are still being reported.
  assign apr_quiet = apr_owed_q == '0;
  assign apr_index_ok = apr_number == open_index_q;

  always_comb begin
    if (!apr_active || !apr_quiet) begin
      s_axis_apr_tready = 1'b0;
    end else if (apr_flag) begin
      s_axis_apr_tready = !match_any || |(slot_oldest & slot_fits);
    end else begin
      s_axis_apr_tready = !apr_open_q || !apr_index_ok || fits_continue;
    end
  end

  assign apr_fire = s_axis_apr_tvalid && s_axis_apr_tready;
  assign apr_flag_eval = s_axis_apr_tvalid && apr_active && apr_quiet && apr_flag;
  assign apr_start = apr_fire && apr_flag && match_any;
  assign apr_continue = apr_fire && !apr_flag && apr_open_q && apr_index_ok;
  assign apr_misindex = apr_fire && !apr_flag && apr_open_q && !apr_index_ok;
  assign apr_stray = apr_fire && !apr_flag && !apr_open_q;
  assign apr_last_beat = done_next >= beat_res;
  assign apr_short = (apr_start || apr_continue) && s_axis_apr_tlast && !apr_last_beat;
  assign apr_notlast = (apr_start || apr_continue) && !s_axis_apr_tlast && apr_last_beat;
  assign apr_end = (apr_start || apr_continue) && (apr_last_beat || s_axis_apr_tlast);

  // A close counts once, each skipped descriptor once, and a dropped beat
  // once. A flagged beat is compared again in every cycle it waits, which
  // finds its match at the head with nothing open and counts no more.
  logic [TAG_W:0] apr_events;
  logic [TAG_W:0] head_next;

  always_comb begin
    apr_events = (TAG_W + 1)'(apr_misindex || apr_stray);
    head_next  = apr_head_q;
    if (apr_flag_eval) begin
      if (match_any) begin
        apr_events = {1'b0, match_age};
        head_next  = {apr_head_q[TAG_W] ^ (match_slot < head_slot), match_slot};
      end else begin
        apr_events = (TAG_W + 1)'(apr_open_q) + 1'b1;
        head_next  = apr_head_q + (TAG_W + 1)'(apr_open_q);
      end
    end
    if (apr_end || apr_misindex) begin
      head_next = head_next + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_head_q <= '0;
      apr_open_q <= 1'b0;
    end else begin
      apr_head_q <= head_next;
      if (apr_start || apr_continue) begin
        apr_open_q <= !apr_end;
      end else if (apr_flag_eval || apr_misindex) begin
        apr_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apr_start) begin
      open_first_q <= ctrl_ingest_soft_first[match_slot];
      open_res_q   <= lead_res;
      open_bytes_q <= ctrl_ingest_soft_bytes[match_slot];
    end
    if (apr_start || apr_continue) begin
      open_done_q  <= done_next;
      open_part_q  <= part_next;
      open_index_q <= apr_start ? 8'd1 : open_index_q + 1'b1;
    end
  end

  // The events of one flagged beat leave one a cycle, and the stream waits
  // until the last has left.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_owed_q                <= '0;
      ingest_ctrl_err_amisorder <= 1'b0;
      ingest_ctrl_err_ashort    <= 1'b0;
      ingest_ctrl_err_anotlast  <= 1'b0;
    end else begin
      if (!apr_quiet) begin
        apr_owed_q <= apr_owed_q - 1'b1;
      end else if (apr_events != '0) begin
        apr_owed_q <= apr_events - 1'b1;
      end
      ingest_ctrl_err_amisorder <= !apr_quiet || apr_events != '0;
      ingest_ctrl_err_ashort    <= apr_short;
      ingest_ctrl_err_anotlast  <= apr_notlast;
    end
  end

  // Progress by soft slot
  // A slot's count and ZAPR mark are cleared when its last RE is released,
  // so a skipped allocation finds them at zero.
  logic [ APR_BEAT_W-1:0] apr_wr_beat_q;
  logic [    INDEX_W-1:0] slot_done_q      [QUEUE_DEPTH];
  logic [QUEUE_DEPTH-1:0] slot_zapr_q;
  logic [ APR_BEAT_W-1:0] slot_base_q      [QUEUE_DEPTH];
  logic [      TAG_W-1:0] walk_slot;
  logic                   walk_in_range;
  logic                   walk_last;
  logic                   walk_bytes_in;
  logic [ APR_ADDR_W-1:0] read_addr;
  logic [      TAG_W-1:0] la_walk_slot;
  logic                   la_walk_in_range;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only rotation's walk clears a slot, because the look-ahead reader is never behind it.
  logic                   la_walk_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                   la_walk_bytes_in;
  logic [ APR_ADDR_W-1:0] la_read_addr;
  logic [ APR_ADDR_W-1:0] apr_read_addr;
  logic [      TAG_W-1:0] apr_slot;

  assign apr_slot = apr_start ? match_slot : apr_head_q[TAG_W-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_wr_beat_q <= '0;
      slot_zapr_q   <= '0;
      for (int unsigned slot = 0; slot < QUEUE_DEPTH; slot++) begin
        slot_done_q[slot] <= '0;
      end
    end else begin
      if (apr_start || apr_continue) begin
        apr_wr_beat_q <= apr_wr_beat_q + 1'b1;
        slot_done_q[apr_slot] <= apr_last_beat ? beat_res : done_next;
      end
      if (apr_short || apr_misindex) begin
        slot_zapr_q[apr_slot] <= 1'b1;
      end
      if (stage_read && walk_last) begin
        slot_done_q[walk_slot] <= '0;
        slot_zapr_q[walk_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (apr_start) begin
      slot_base_q[match_slot] <= apr_wr_beat_q;
    end
  end

  // A PRIORI STAGING
  // Beats are kept as they came, even beats in one bank and odd beats in the
  // other. An RE never spans more than two beats, so one read of each bank
  // finds all its bytes. Rotation's reader has the read ports whenever it
  // reads, and the look-ahead reader takes the other cycles.
  apr_word_t                  apr_wdata;
  apr_word_t                  apr_even_rdata;
  apr_word_t                  apr_odd_rdata;
  logic      [APR_BEAT_W-1:0] read_beat;
  logic      [ APR_ROW_W-1:0] read_even_row;

  assign apr_wdata = s_axis_apr_tdata;
  assign apr_read_addr = stage_read ? read_addr : la_read_addr;
  assign read_beat = apr_read_addr[APR_ADDR_W-1-:APR_BEAT_W];
  assign read_even_row = read_beat[APR_BEAT_W-1:1] + APR_ROW_W'(read_beat[0]);

  hsd_ram_1r1w #(
      .WIDTH($bits(apr_word_t)),
      .DEPTH(APR_BEATS / 2)
  ) u_apr_even_ram (
      .clk  (clk),
      .we   ((apr_start || apr_continue) && !apr_wr_beat_q[0]),
      .waddr(apr_wr_beat_q[APR_BEAT_W-1:1]),
      .wdata(apr_wdata),
      .re   (stage_read || la_read),
      .raddr(read_even_row),
      .rdata(apr_even_rdata)
  );

  hsd_ram_1r1w #(
      .WIDTH($bits(apr_word_t)),
      .DEPTH(APR_BEATS / 2)
  ) u_apr_odd_ram (
      .clk  (clk),
      .we   ((apr_start || apr_continue) && apr_wr_beat_q[0]),
      .waddr(apr_wr_beat_q[APR_BEAT_W-1:1]),
      .wdata(apr_wdata),
      .re   (stage_read || la_read),
      .raddr(read_beat[APR_BEAT_W-1:1]),
      .rdata(apr_odd_rdata)
  );

  // RELEASE
  // The a priori frontier is the first soft RE whose bytes are not settled.
  // Staging holds its oldest RE while it is that RE. Ingest's own time base
  // stops while the oldest RE not yet released to rotation is that RE and has
  // also been taken or erased on the input stream.
  logic [RUN_SEQ_W-1:0] apr_front;
  logic                 release_block;

  assign apr_front = apr_open_q ? open_first_q + RUN_SEQ_W'(open_done_q)
      : ctrl_ingest_soft_first[apr_head_q[TAG_W-1:0]];
  assign release_block = apr_any && apr_front == read_seq_q;
  assign la_block = apr_any && apr_front == la_seq_q;
  assign apr_wait = apr_any && apr_front == rel_seq_q && run_seq_q != rel_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_seq_q  <= '0;
      read_seq_q <= '0;
      la_seq_q   <= '0;
      run_seq_q  <= '0;
    end else begin
      if (out_pop) begin
        rel_seq_q <= rel_seq_q + 1'b1;
      end
      if (stage_read) begin
        read_seq_q <= read_seq_q + 1'b1;
      end
      if (la_pass) begin
        la_seq_q <= la_seq_q + 1'b1;
      end
      if (re_fire) begin
        run_seq_q <= run_seq_q + 1'b1;
      end
    end
  end

  // Soft walks
  // Each reader follows the soft ring in RE order and finds the bytes of each
  // soft RE as it reads it.
  hsd_ingest_walk #(
      .APR_BEAT_W(APR_BEAT_W),
      .BEAT_BYTES(BEAT_BYTES)
  ) u_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .read                  (stage_read),
      .seq                   (read_seq_q),
      .ctrl_ingest_soft_first(ctrl_ingest_soft_first),
      .ctrl_ingest_soft_res  (ctrl_ingest_soft_res),
      .ctrl_ingest_soft_bytes(ctrl_ingest_soft_bytes),
      .ctrl_ingest_soft_tail (ctrl_ingest_soft_tail),
      .slot_base_q           (slot_base_q),
      .slot_done_q           (slot_done_q),
      .slot                  (walk_slot),
      .in_range              (walk_in_range),
      .last                  (walk_last),
      .bytes_in              (walk_bytes_in),
      .addr                  (read_addr)
  );

  hsd_ingest_walk #(
      .APR_BEAT_W(APR_BEAT_W),
      .BEAT_BYTES(BEAT_BYTES)
  ) u_la_walk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .read                  (la_take),
      .seq                   (la_seq_q),
      .ctrl_ingest_soft_first(ctrl_ingest_soft_first),
      .ctrl_ingest_soft_res  (ctrl_ingest_soft_res),
      .ctrl_ingest_soft_bytes(ctrl_ingest_soft_bytes),
      .ctrl_ingest_soft_tail (ctrl_ingest_soft_tail),
      .slot_base_q           (slot_base_q),
      .slot_done_q           (slot_done_q),
      .slot                  (la_walk_slot),
      .in_range              (la_walk_in_range),
      .last                  (la_walk_last),
      .bytes_in              (la_walk_bytes_in),
      .addr                  (la_read_addr)
  );

  // Join
  logic                                join_bytes_q1;
  logic                                join_zapr_q1;
  logic                                join_erase_q1;
  logic       [                   3:0] join_offset_q1;
  logic                                join_odd_q1;
  logic       [                   5:0] join_size_q1;
  logic                                join_in_range;
  logic                                join_bytes_in;
  logic       [             TAG_W-1:0] join_slot;
  logic       [2*BEAT_BYTES*LLR_W-1:0] join_window;
  llr_bytes_t                          join_la;

  assign join_in_range = stage_read ? walk_in_range : la_walk_in_range;
  assign join_bytes_in = stage_read ? walk_bytes_in : la_walk_bytes_in;
  assign join_slot = stage_read ? walk_slot : la_walk_slot;

  always_ff @(posedge clk) begin
    join_bytes_q1  <= join_bytes_in;
    join_zapr_q1   <= join_in_range && !join_bytes_in && slot_zapr_q[join_slot];
    join_erase_q1  <= join_in_range && !join_bytes_in && !slot_zapr_q[join_slot];
    join_offset_q1 <= apr_read_addr[3:0];
    join_odd_q1    <= read_beat[0];
    join_size_q1   <= ctrl_ingest_soft_bytes[join_slot];
  end

  always_comb begin
    apr_word_t lead_beat;
    apr_word_t trail_beat;
    lead_beat   = join_odd_q1 ? apr_odd_rdata : apr_even_rdata;
    trail_beat  = join_odd_q1 ? apr_even_rdata : apr_odd_rdata;
    join_window = {trail_beat, lead_beat};
    for (int unsigned byte_index = 0; byte_index < RE_BYTES_MAX; byte_index++) begin
      logic [4:0] source;
      source = 5'(join_offset_q1) + 5'(byte_index);
      join_la[byte_index*LLR_W+:LLR_W] = 6'(byte_index) < join_size_q1
          ? join_window[source*LLR_W+:LLR_W] : '0;
    end
  end

  // RE STAGING
  logic       [STAGE_PTR_W-1:0] stage_wr_q;
  logic       [STAGE_PTR_W-1:0] stage_rd_q;
  logic       [STAGE_PTR_W-1:0] stage_level;
  logic                         stage_read_q1;
  staged_re_t                   stage_rdata;
  rx_re_t                       stage_joined;
  logic                         out_room;

  hsd_ram_1r1w #(
      .WIDTH($bits(staged_re_t)),
      .DEPTH(STAGE_DEPTH)
  ) u_stage_ram (
      .clk  (clk),
      .we   (re_valid_q1),
      .waddr(stage_wr_q[STAGE_ADDR_W-1:0]),
      .wdata(re_q1),
      .re   (stage_read || la_read),
      .raddr(stage_read ? stage_rd_q[STAGE_ADDR_W-1:0] : la_rd_q[STAGE_ADDR_W-1:0]),
      .rdata(stage_rdata)
  );

  // A read is issued only when the two-entry output buffer can take its data
  // in the next cycle, counting the read already in flight.
  assign stage_level = stage_wr_q - stage_rd_q;
  assign out_pop = ingest_rotate_valid && rotate_ingest_ready;
  assign stage_read = stage_level != '0 && out_room && !release_block
      && !(la_together && la_walk_in_range && !la_room);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_wr_q    <= '0;
      stage_rd_q    <= '0;
      stage_read_q1 <= 1'b0;
    end else begin
      if (re_valid_q1) begin
        stage_wr_q <= stage_wr_q + 1'b1;
      end
      if (stage_read) begin
        stage_rd_q <= stage_rd_q + 1'b1;
      end
      stage_read_q1 <= stage_read;
    end
  end

  hsd_ingest_out u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_flight(stage_read_q1),
      .push     (stage_read_q1),
      .push_re  (stage_joined),
      .room     (out_room),
      .valid    (ingest_rotate_valid),
      .ready    (rotate_ingest_ready),
      .re       (ingest_rotate_re)
  );

  // An RE is erased when either stream erased it, and only a searched RE
  // carries ZAPR or its bytes. No cycle in which only ingest's base stops
  // can fall between the read and the release, because the RE read is
  // settled and older than the one waiting.
  always_comb begin
    stage_joined.tag = stage_rdata.tag;
    stage_joined.y = stage_rdata.y;
    stage_joined.nv = stage_rdata.nv;
    stage_joined.tag.erased = stage_rdata.tag.erased || join_erase_q1;
    stage_joined.tag.zapr = join_zapr_q1 && !stage_rdata.tag.erased;
    stage_joined.tag.arrival = stage_rdata.tag.arrival + stamp_offset_q;
    stage_joined.la = join_bytes_q1 && !stage_rdata.tag.erased ? join_la : '0;
  end

  // LOOK-AHEAD RELEASE
  // The look-ahead reader passes every RE in order and is never behind
  // rotation's on a soft RE. It passes a hard RE without a read. It reads a
  // soft RE in a cycle that rotation's reader leaves free, or shares
  // rotation's read when both stand at that RE, and hands on the REs of two or
  // more layers. Rotation's reader waits at a soft RE that the look-ahead
  // reader has not passed only while the look-ahead buffer is full.
  logic [STAGE_PTR_W-1:0] la_level;
  logic                   la_skip;
  logic                   la_shared;
  logic                   la_take_q1;
  logic                   la_push;

  assign la_level = stage_wr_q - la_rd_q;
  assign la_together = la_rd_q == stage_rd_q;
  assign la_skip = la_level != '0 && !la_walk_in_range;
  assign la_shared = stage_read && la_together && la_walk_in_range;
  assign la_read = !stage_read && la_level != '0 && la_walk_in_range && la_room && !la_block;
  assign la_take = la_shared || la_read;
  assign la_pass = la_skip || la_take;
  assign la_push = la_take_q1 && stage_joined.tag.cfg.soft_en && stage_joined.tag.cfg.layers >= 3'd2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_rd_q    <= '0;
      la_take_q1 <= 1'b0;
    end else begin
      if (la_pass) begin
        la_rd_q <= la_rd_q + 1'b1;
      end
      la_take_q1 <= la_take;
    end
  end

  hsd_ingest_out u_la_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_flight(la_take_q1),
      .push     (la_push),
      .push_re  (stage_joined),
      .room     (la_room),
      .valid    (ingest_la_valid),
      .ready    (la_ingest_ready),
      .re       (ingest_la_re)
  );

endmodule
