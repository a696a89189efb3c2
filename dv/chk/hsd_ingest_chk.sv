// Handshake and admission assertions for ingest.
module hsd_ingest_chk
  import hsd_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     s_axis_tvalid,
    input logic                                     s_axis_tready,
    input logic    [          127:0]                s_axis_tdata,
    input logic    [           23:0]                s_axis_tuser,
    input logic                                     s_axis_tlast,
    input logic                                     s_axis_apr_tvalid,
    input logic                                     s_axis_apr_tready,
    input logic    [          127:0]                s_axis_apr_tdata,
    input logic    [            8:0]                s_axis_apr_tuser,
    input logic                                     s_axis_apr_tlast,
    input logic                                     ctrl_ingest_enable,
    input logic    [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_first,
    input logic    [QUEUE_DEPTH-1:0][  INDEX_W-1:0] ctrl_ingest_soft_res,
    input logic    [QUEUE_DEPTH-1:0][          5:0] ctrl_ingest_soft_bytes,
    input logic    [        TAG_W:0]                ctrl_ingest_soft_tail,
    input logic    [        TAG_W:0]                apr_head_q,
    input logic                                     apr_open_q,
    input logic                                     apr_start,
    input logic                                     apr_continue,
    input logic                                     apr_misindex,
    input logic                                     apr_stray,
    input logic    [        TAG_W:0]                apr_owed_q,
    input logic                                     ingest_ctrl_err_amisorder,
    input logic    [      TAG_W-1:0]                match_slot,
    input logic    [  RUN_SEQ_W-1:0]                open_first_q,
    input logic    [    INDEX_W-1:0]                open_res_q,
    input logic    [            5:0]                open_bytes_q,
    input logic    [    INDEX_W-1:0]                open_done_q,
    input logic    [            5:0]                open_part_q,
    input logic    [  RUN_SEQ_W-1:0]                rel_seq_q,
    input logic    [  RUN_SEQ_W-1:0]                read_seq_q,
    input logic    [        TAG_W:0]                walk_head_q,
    input logic                                     walk_in_range,
    input logic                                     walk_bytes_in,
    input logic                                     stage_read,
    input logic                                     stage_read_q1,
    input logic                                     join_bytes_q1,
    input logic                                     join_zapr_q1,
    input logic                                     join_erase_q1,
    input logic                                     apr_wait,
    input logic                                     staged_soft,
    input logic                                     ctrl_ingest_pend_valid,
    input logic    [QUEUE_DEPTH-1:0][          7:0] ctrl_ingest_pend_numbers,
    input logic    [QUEUE_DEPTH-1:0]                ctrl_ingest_pend_mask,
    input logic                                     ctrl_ingest_budget_hold,
    input logic                                     ingest_ctrl_take,
    input logic                                     ingest_ctrl_err_misorder,
    input logic                                     ingest_qr_valid,
    input logic                                     qr_ingest_ready,
    input qr_in_t                                   ingest_qr_group,
    input logic                                     ingest_rotate_valid,
    input logic                                     rotate_ingest_ready,
    input rx_re_t                                   ingest_rotate_re,
    input logic                                     ingest_la_valid,
    input logic                                     la_ingest_ready,
    input rx_re_t                                   ingest_la_re,
    input logic    [  RUN_SEQ_W-1:0]                la_seq_q,
    input logic                                     la_read,
    input logic                                     la_take,
    input logic                                     la_take_q1,
    input logic                                     la_walk_in_range,
    input logic                                     la_walk_bytes_in,
    input logic    [        TAG_W:0]                la_walk_head_q,
    input logic    [            1:0]                la_count_q,
    input logic                                     dispatch_ingest_taken,
    input logic    [            4:0]                egress_ingest_bytes,
    input logic                                     egress_ingest_stall,
    input time_t                                    now_q,
    input time_t                                    stamp_now_q,
    input time_t                                    stamp_offset_q,
    input re_cfg_t                                  cfg_q,
    input logic                                     rx_fire,
    input logic                                     erase_fire,
    input logic                                     re_fire,
    input logic                                     rx_admit,
    input logic                                     grp_ok_q,
    input logic    [            3:0]                sub_q,
    input logic                                     held_valid_q,
    input logic                                     armed,
    input logic    [            7:0]                alloc_num_q,
    input logic                                     skip_fire,
    input logic                                     close_event,
    input logic                                     close_drop,
    input logic                                     dropping,
    input logic                                     drop_end,
    input logic                                     erase_run,
    input logic                                     ingest_ctrl_err_short,
    input logic                                     ingest_ctrl_err_notlast,
    input logic    [            5:0]                pend_count_q,
    input logic    [            8:0]                bucket_q,
    input logic    [           16:0]                outstanding_q,
    input logic    [           16:0]                byte_limit_q,
    input logic    [            5:0]                re_bytes_q,
    input logic    [            1:0]                col_count_q,
    input logic    [            6:0]                stage_level,
    input logic    [            1:0]                out_count_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // HANDSHAKES
  input_held_until_ready :
  assert property (s_axis_tvalid && !s_axis_tready |=> s_axis_tvalid && $stable(
      s_axis_tdata
  ) && $stable(
      s_axis_tuser
  ) && $stable(
      s_axis_tlast
  ));

  qr_held_until_ready :
  assert property (ingest_qr_valid && !qr_ingest_ready |=> ingest_qr_valid && $stable(
      ingest_qr_group
  ));

  rotate_held_until_ready :
  assert property (ingest_rotate_valid && !rotate_ingest_ready |=> ingest_rotate_valid && $stable(
      ingest_rotate_re
  ));

  take_needs_pending :
  assert property (ingest_ctrl_take |-> $past(ctrl_ingest_pend_valid));

  la_held_until_ready :
  assert property (ingest_la_valid && !la_ingest_ready |=> ingest_la_valid && $stable(ingest_la_re));

  // Checked outside the disable so that reset itself is covered.
  input_not_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axis_tready
                   && !ingest_la_valid);

  // ADMISSION
  pending_bound :
  assert property (pend_count_q <= 6'(PENDING_MAX_SOFT));

  taken_needs_pending :
  assert property (dispatch_ingest_taken |-> pend_count_q != '0);

  bucket_bound :
  assert property (bucket_q <= 9'(PACE_BYTES));

  bucket_covers_re :
  assert property (re_fire |-> bucket_q >= 9'(re_bytes_q));

  outstanding_covers_sent :
  assert property (outstanding_q + (re_fire ? 17'(re_bytes_q) : 17'd0) >= 17'(egress_ingest_bytes));

  outstanding_within_limit :
  assert property (re_fire |-> outstanding_q + 17'(re_bytes_q) <= byte_limit_q);

  // The admission flop must equal the test on the present counts once a
  // descriptor has set the RE size.
  logic armed_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_seen_q <= 1'b0;
    end else if (armed) begin
      armed_seen_q <= 1'b1;
    end
  end

  // Previous cycle
  logic  rx_taken_q;
  logic  stalled_take_q;
  logic  budget_hold_q;
  time_t now_expected_q;
  time_t stamp_expected_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_taken_q       <= 1'b0;
      stalled_take_q   <= 1'b0;
      budget_hold_q    <= 1'b0;
      now_expected_q   <= '0;
      stamp_expected_q <= '0;
    end else begin
      rx_taken_q <= rx_fire;
      stalled_take_q <= rx_fire && (egress_ingest_stall || apr_wait);
      budget_hold_q <= ctrl_ingest_budget_hold;
      now_expected_q <= now_expected_q + time_t'(!egress_ingest_stall || rx_fire || rx_taken_q);
      stamp_expected_q <= stamp_expected_q
          + time_t'(!(egress_ingest_stall || apr_wait) || rx_fire || rx_taken_q);
    end
  end

  logic limits_ok;  // every admission limit but the group rule
  logic [5:0] pending_limit;

  assign pending_limit = cfg_q.soft_en && cfg_q.layers > 3'd1 ? 6'(PENDING_MAX_SOFT) : 6'(PENDING_MAX);
  assign limits_ok = pend_count_q < pending_limit && bucket_q >= 9'(re_bytes_q)
      && outstanding_q + 17'(re_bytes_q) <= byte_limit_q && !stalled_take_q
      && (cfg_q.unlimited || !budget_hold_q);

  admission_ahead_exact :
  assert property (armed_seen_q |-> rx_admit == (limits_ok && (sub_q != '0 || col_count_q == '0)));

  // TIME BASE AND STALLS
  time_base_rule :
  assert property (now_q == now_expected_q);

  stamp_base_rule :
  assert property (stamp_now_q == stamp_expected_q);

  stamp_offset_rule :
  assert property (stamp_offset_q == now_q - stamp_now_q);

  // A moved stamp never lies ahead of the block's time base.
  released_stamp_not_ahead :
  assert property (ingest_rotate_valid |-> time_t'(now_q - ingest_rotate_re.tag.arrival)
                   < time_t'(1 << (TIME_W - 1)));

  stalled_take_not_followed :
  assert property (rx_fire && (egress_ingest_stall || apr_wait) |=> !rx_fire);

  apr_wait_take_cover :
  cover property (rx_fire && apr_wait);

  stalled_take_cover :
  cover property (rx_fire && egress_ingest_stall ##2 rx_fire && egress_ingest_stall);

  // UNLIMITED ALLOCATIONS
  // The hold reaches the admission flop a cycle late, so a budgeted RE is
  // checked against the hold of the cycle before.
  budgeted_re_not_held :
  assert property (re_fire && !cfg_q.unlimited |-> !budget_hold_q);

  budget_hold_release_cover :
  cover property (budget_hold_q && !ctrl_ingest_budget_hold ##1 rx_fire && !cfg_q.unlimited);

  pending_room_for_re :
  assert property (re_fire |-> pend_count_q < pending_limit);

  // ERASURE
  one_re_per_cycle :
  assert property (!(rx_fire && erase_fire));

  searched_re_has_group :
  assert property (rx_fire |-> grp_ok_q);

  held_beat_blocks_input :
  assert property (held_valid_q |-> !s_axis_tready);

  erased_group_end_cover :
  cover property (erase_fire && !grp_ok_q);

  held_beat_cover :
  cover property (held_valid_q && s_axis_tvalid);

  short_symbol_cover :
  cover property (ingest_ctrl_err_short);

  missing_tlast_cover :
  cover property (ingest_ctrl_err_notlast);

  // SKIP
  // The armed descriptor must be the oldest pending one, or a skip could
  // match it. This holds because a take reaches allocation control well
  // before the next descriptor is armed.
  armed_is_oldest :
  assert property (armed |-> ctrl_ingest_pend_mask[0]
                   && ctrl_ingest_pend_numbers[0] == alloc_num_q);

  skip_takes_with_misorder :
  assert property (skip_fire |=> ingest_ctrl_take && ingest_ctrl_err_misorder);

  skip_holds_beat :
  assert property (skip_fire |=> held_valid_q && erase_run && !armed);

  skip_cover :
  cover property (skip_fire);

  skip_again_cover :
  cover property (skip_fire && held_valid_q);

  // CLOSE
  // A closing beat that matches no pending descriptor is dropped at once, so
  // a later push cannot pair it with a descriptor.
  close_drop_not_held :
  assert property (close_drop |=> !held_valid_q);

  close_drop_counts_two :
  assert property (close_event && close_drop |=> ingest_ctrl_err_misorder ##1
                   ingest_ctrl_err_misorder);

  close_drop_cover :
  cover property (close_event && close_drop && !ctrl_ingest_pend_valid);

  // DROP
  // A drop takes every beat while enabled, also once the erasure has reached
  // the allocation's last RE, and only a flagged beat ends it there.
  logic input_fire;
  logic input_flag;

  assign input_fire = s_axis_tvalid && s_axis_tready;
  assign input_flag = s_axis_tuser[7];

  drop_ready :
  assert property (dropping && ctrl_ingest_enable |-> s_axis_tready);

  drop_end_erases_nothing :
  assert property (drop_end |-> !re_fire && !erase_run);

  drop_end_until_flag :
  assert property (drop_end && !(input_fire && input_flag) |=> drop_end);

  drop_end_beat_counts :
  assert property (drop_end && input_fire && !input_flag |=> ingest_ctrl_err_misorder);

  drop_end_close_quiet :
  assert property (drop_end && input_fire && input_flag |=> !drop_end
                   && ingest_ctrl_err_misorder == $past(
      close_drop
  ));

  drop_end_cover :
  cover property (drop_end && input_fire && !input_flag && !ctrl_ingest_pend_valid);

  drop_end_close_cover :
  cover property (drop_end && input_fire && input_flag && !close_drop);

  // A PRIORI STREAM
  // Checked outside the disable so that reset itself is covered.
  apr_not_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !s_axis_apr_tready);

  apr_held_until_ready :
  assert property (s_axis_apr_tvalid && !s_axis_apr_tready |=> s_axis_apr_tvalid && $stable(
      s_axis_apr_tdata
  ) && $stable(
      s_axis_apr_tuser
  ) && $stable(
      s_axis_apr_tlast
  ));

  apr_not_ready_disabled :
  assert property (!ctrl_ingest_enable || ctrl_ingest_soft_tail == apr_head_q |-> !s_axis_apr_tready);

  // Events of one beat
  apr_not_ready_while_reporting :
  assert property (apr_owed_q != '0 |-> !s_axis_apr_tready ##1 ingest_ctrl_err_amisorder);

  apr_misindex_ends :
  assert property (apr_misindex |=> !apr_open_q && ingest_ctrl_err_amisorder);

  apr_stray_counts :
  assert property (apr_stray |=> ingest_ctrl_err_amisorder);

  apr_misindex_cover :
  cover property (apr_misindex);

  apr_stray_cover :
  cover property (apr_stray);

  apr_events_run_cover :
  cover property (apr_owed_q > (TAG_W + 1)'(1));

  // The last RE that a taken beat carries is found here by division, apart
  // from the design's own running count.
  logic [RUN_SEQ_W-1:0] beat_last_seq;

  always_comb begin
    int unsigned first;
    int unsigned part;
    int unsigned size;
    int unsigned count;
    int unsigned last;
    if (apr_start) begin
      first = int'(ctrl_ingest_soft_first[match_slot]);
      part  = 0;
      size  = int'(ctrl_ingest_soft_bytes[match_slot]);
      count = int'(ctrl_ingest_soft_res[match_slot]);
      last  = 15 / size;
    end else begin
      first = int'(open_first_q);
      part  = int'(open_part_q);
      size  = int'(open_bytes_q);
      count = int'(open_res_q);
      last  = int'(open_done_q) + (part + 15) / size;
    end
    if (last > count - 1) begin
      last = count - 1;
    end
    beat_last_seq = RUN_SEQ_W'(first + last);
  end

  apr_beat_inside_window :
  assert property (apr_start || apr_continue |-> RUN_SEQ_W'(beat_last_seq - rel_seq_q)
                   < RUN_SEQ_W'(APR_WINDOW));

  // Beats of the open allocation are counted here apart from the design.
  logic [7:0] apr_index_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_index_q <= '0;
    end else if (apr_start) begin
      apr_index_q <= 8'd1;
    end else if (apr_continue) begin
      apr_index_q <= apr_index_q + 1'b1;
    end
  end

  apr_continue_in_order :
  assert property (apr_continue |-> s_axis_apr_tuser[7:0] == apr_index_q && apr_open_q);

  apr_take_is_handshake :
  assert property (apr_start || apr_continue |-> s_axis_apr_tvalid && s_axis_apr_tready);

  // A soft RE leaves staging only with its bytes in or with its a priori
  // allocation ended, that is, once the stream has moved past its slot.
  soft_release_settled :
  assert property (stage_read && walk_in_range |-> walk_bytes_in || walk_head_q != apr_head_q);

  la_release_settled :
  assert property (la_take && la_walk_in_range |-> la_walk_bytes_in || la_walk_head_q != apr_head_q);

  soft_join_matches_tag :
  assert property (stage_read_q1 || la_take_q1 |-> (join_bytes_q1 || join_zapr_q1 || join_erase_q1)
                   == staged_soft);

  apr_window_wait_cover :
  cover property (s_axis_apr_tvalid && !s_axis_apr_tready && ctrl_ingest_enable
                  && ctrl_ingest_soft_tail != apr_head_q);

  apr_time_stop_cover :
  cover property (apr_wait && !egress_ingest_stall);

  zapr_release_cover :
  cover property (stage_read_q1 && join_zapr_q1);

  // LOOK-AHEAD RELEASE
  // The REs that one side has taken and the other not yet are kept here, and
  // each must reach the other side in order and unchanged.
  localparam int unsigned LA_SEEN_DEPTH = 64;
  localparam int unsigned LA_SEEN_W = $clog2(LA_SEEN_DEPTH);

  rx_re_t la_seen_q[LA_SEEN_DEPTH];
  logic [LA_SEEN_W:0] la_seen_wr_q;
  logic [LA_SEEN_W:0] la_seen_rd_q;
  logic la_seen_from_la_q;  // the kept REs came from the look-ahead side
  logic la_fire;
  logic rotate_fire;
  logic rotate_needs_la;
  logic la_seen_empty;
  logic both_fire;  // both sides take the same RE while nothing is kept
  logic la_match;  // the look-ahead side meets a kept RE
  logic rotate_match;
  logic la_keep;
  logic rotate_keep;

  function automatic logic takes_path(input re_cfg_t cfg);
    return cfg.soft_en && cfg.layers >= 3'd2;
  endfunction

  assign la_fire = ingest_la_valid && la_ingest_ready;
  assign rotate_fire = ingest_rotate_valid && rotate_ingest_ready;
  assign rotate_needs_la = rotate_fire && takes_path(ingest_rotate_re.tag.cfg);
  assign la_seen_empty = la_seen_wr_q == la_seen_rd_q;
  assign both_fire = la_fire && rotate_needs_la && la_seen_empty;
  assign la_match = la_fire && !la_seen_empty && !la_seen_from_la_q;
  assign rotate_match = rotate_needs_la && !la_seen_empty && la_seen_from_la_q;
  assign la_keep = la_fire && !la_match && !both_fire;
  assign rotate_keep = rotate_needs_la && !rotate_match && !both_fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      la_seen_wr_q <= '0;
      la_seen_rd_q <= '0;
      la_seen_from_la_q <= 1'b0;
    end else begin
      if (la_seen_empty && (la_keep || rotate_keep)) begin
        la_seen_from_la_q <= la_keep;
      end
      if (la_keep || rotate_keep) begin
        la_seen_wr_q <= la_seen_wr_q + 1'b1;
      end
      if (la_match || rotate_match) begin
        la_seen_rd_q <= la_seen_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (la_keep) begin
      la_seen_q[la_seen_wr_q[LA_SEEN_W-1:0]] <= ingest_la_re;
    end else if (rotate_keep) begin
      la_seen_q[la_seen_wr_q[LA_SEEN_W-1:0]] <= ingest_rotate_re;
    end
  end

  la_only_soft_layers :
  assert property (ingest_la_valid |-> takes_path(ingest_la_re.tag.cfg));

  la_same_as_rotation :
  assert property (both_fire |-> ingest_la_re == ingest_rotate_re);

  la_in_order :
  assert property (la_match |-> ingest_la_re == la_seen_q[la_seen_rd_q[LA_SEEN_W-1:0]]);

  rotation_in_order :
  assert property (rotate_match |-> ingest_rotate_re == la_seen_q[la_seen_rd_q[LA_SEEN_W-1:0]]);

  la_seen_bound :
  assert property (la_seen_wr_q - la_seen_rd_q <= (LA_SEEN_W + 1)'(PENDING_MAX_SOFT));

  la_reader_not_behind :
  assert property (RUN_SEQ_W'(la_seq_q - read_seq_q) <= RUN_SEQ_W'(PENDING_MAX_SOFT));

  la_read_leaves_rotation_port :
  assert property (la_read |-> !stage_read);

  la_buffer_bound :
  assert property (la_count_q <= 2'd2);

  la_while_rotation_waits_cover :
  cover property (la_fire && ingest_rotate_valid && !rotate_ingest_ready);

  la_shared_read_cover :
  cover property (la_take && stage_read);

  la_buffer_full_cover :
  cover property (la_count_q == 2'd2 && !la_ingest_ready);

  // STAGING
  group_first_after_qr :
  assert property (re_fire && sub_q == '0 |-> col_count_q == '0);

  columns_bound :
  assert property (col_count_q <= 2'd1);

  stage_bound :
  assert property (stage_level <= 7'(PENDING_MAX_SOFT));

  output_bound :
  assert property (out_count_q <= 2'd2);

  pending_full_cover :
  cover property (pend_count_q == 6'(PENDING_MAX));

  group_wait_cover :
  cover property (armed_seen_q && limits_ok && s_axis_tvalid && !s_axis_tready && !held_valid_q
                  && ctrl_ingest_enable && sub_q == '0 && col_count_q != '0);

endmodule

bind hsd_ingest hsd_ingest_chk u_ingest_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .s_axis_tvalid            (s_axis_tvalid),
    .s_axis_tready            (s_axis_tready),
    .s_axis_tdata             (s_axis_tdata),
    .s_axis_tuser             (s_axis_tuser),
    .s_axis_tlast             (s_axis_tlast),
    .s_axis_apr_tvalid        (s_axis_apr_tvalid),
    .s_axis_apr_tready        (s_axis_apr_tready),
    .s_axis_apr_tdata         (s_axis_apr_tdata),
    .s_axis_apr_tuser         (s_axis_apr_tuser),
    .s_axis_apr_tlast         (s_axis_apr_tlast),
    .ctrl_ingest_enable       (ctrl_ingest_enable),
    .ctrl_ingest_soft_first   (ctrl_ingest_soft_first),
    .ctrl_ingest_soft_res     (ctrl_ingest_soft_res),
    .ctrl_ingest_soft_bytes   (ctrl_ingest_soft_bytes),
    .ctrl_ingest_soft_tail    (ctrl_ingest_soft_tail),
    .apr_head_q               (apr_head_q),
    .apr_open_q               (apr_open_q),
    .apr_start                (apr_start),
    .apr_continue             (apr_continue),
    .apr_misindex             (apr_misindex),
    .apr_stray                (apr_stray),
    .apr_owed_q               (apr_owed_q),
    .ingest_ctrl_err_amisorder(ingest_ctrl_err_amisorder),
    .match_slot               (match_slot),
    .open_first_q             (open_first_q),
    .open_res_q               (open_res_q),
    .open_bytes_q             (open_bytes_q),
    .open_done_q              (open_done_q),
    .open_part_q              (open_part_q),
    .rel_seq_q                (rel_seq_q),
    .read_seq_q               (read_seq_q),
    .walk_head_q              (u_walk.head_q),
    .walk_in_range            (walk_in_range),
    .walk_bytes_in            (walk_bytes_in),
    .stage_read               (stage_read),
    .stage_read_q1            (stage_read_q1),
    .join_bytes_q1            (join_bytes_q1),
    .join_zapr_q1             (join_zapr_q1),
    .join_erase_q1            (join_erase_q1),
    .apr_wait                 (apr_wait),
    .staged_soft              (stage_rdata.tag.cfg.soft_en),
    .ctrl_ingest_pend_valid   (ctrl_ingest_pend_valid),
    .ctrl_ingest_pend_numbers (ctrl_ingest_pend_numbers),
    .ctrl_ingest_pend_mask    (ctrl_ingest_pend_mask),
    .ctrl_ingest_budget_hold  (ctrl_ingest_budget_hold),
    .ingest_ctrl_take         (ingest_ctrl_take),
    .ingest_ctrl_err_misorder (ingest_ctrl_err_misorder),
    .ingest_qr_valid          (ingest_qr_valid),
    .qr_ingest_ready          (qr_ingest_ready),
    .ingest_qr_group          (ingest_qr_group),
    .ingest_rotate_valid      (ingest_rotate_valid),
    .rotate_ingest_ready      (rotate_ingest_ready),
    .ingest_rotate_re         (ingest_rotate_re),
    .ingest_la_valid          (ingest_la_valid),
    .la_ingest_ready          (la_ingest_ready),
    .ingest_la_re             (ingest_la_re),
    .la_seq_q                 (la_seq_q),
    .la_read                  (la_read),
    .la_take                  (la_take),
    .la_take_q1               (la_take_q1),
    .la_walk_in_range         (la_walk_in_range),
    .la_walk_bytes_in         (la_walk_bytes_in),
    .la_walk_head_q           (u_la_walk.head_q),
    .la_count_q               (u_la_out.count_q),
    .dispatch_ingest_taken    (dispatch_ingest_taken),
    .egress_ingest_bytes      (egress_ingest_bytes),
    .egress_ingest_stall      (egress_ingest_stall),
    .now_q                    (now_q),
    .stamp_now_q              (stamp_now_q),
    .stamp_offset_q           (stamp_offset_q),
    .cfg_q                    (cfg_q),
    .rx_fire                  (rx_fire),
    .erase_fire               (erase_fire),
    .re_fire                  (re_fire),
    .rx_admit                 (rx_admit),
    .grp_ok_q                 (grp_ok_q),
    .sub_q                    (sub_q),
    .held_valid_q             (held_valid_q),
    .armed                    (armed),
    .alloc_num_q              (alloc_num_q),
    .skip_fire                (skip_fire),
    .close_event              (close_event),
    .close_drop               (close_drop),
    .dropping                 (dropping),
    .drop_end                 (state_q == ST_DROP_END),
    .erase_run                (erase_run),
    .ingest_ctrl_err_short    (ingest_ctrl_err_short),
    .ingest_ctrl_err_notlast  (ingest_ctrl_err_notlast),
    .pend_count_q             (pend_count_q),
    .bucket_q                 (bucket_q),
    .outstanding_q            (outstanding_q),
    .byte_limit_q             (byte_limit_q),
    .re_bytes_q               (re_bytes_q),
    .col_count_q              (col_count_q),
    .stage_level              (stage_level),
    .out_count_q              (u_out.count_q)
);
