// Formal harness of the look-ahead unit's ordering, with stand-ins for its intake and chain.
module hsd_lookahead_formal
  import hsd_pkg::*;
  import hsd_lookahead_pkg::*;
#(
    parameter int unsigned RECORDS = 2,
    parameter int unsigned ENTRIES = 4
) (
    input logic    clk,
    input logic    pick,             // track the next searched RE taken
    input logic    ingest_la_valid,
    input rx_re_t  ingest_la_re,
    input logic    qr_la_take,
    input logic    qr_la_grp_valid,
    input la_grp_t qr_la_grp,
    input logic    qr_la_ord_valid,
    input la_ord_t qr_la_ord,
    input logic    rotate_la_ready
);

  // The intake and the chain are the stand-ins of formal/, which carry the
  // record's identity through in place of the arithmetic. An identity is the
  // take's number modulo 32, which QR writes into the record.
  localparam int unsigned ID_W = AMP_W;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned COUNT_W = ENTRY_W + 2;

  // The unit takes a path whenever the chain's valid comes and never counts
  // the chain's cycles, so the check of a path FIFO fault runs with a
  // shorter chain to reach its paths sooner.
`ifdef HSD_FORMAL_SHORT_CHAIN
  localparam int unsigned CHAIN_STAGES = 3;
  defparam u_dut.u_chain.LATENCY = CHAIN_STAGES;
`else
  localparam int unsigned CHAIN_STAGES = LA_CHAIN_LATENCY;
`endif
  localparam int unsigned HELD_W = $clog2(RECORDS + 1);

  // RESET
  logic rst_n = 1'b0;
  logic first_q;

  always_ff @(posedge clk) begin
    rst_n   <= 1'b1;
    first_q <= !rst_n;
  end

  logic     la_ingest_ready;
  logic     la_qr_free;
  logic     la_rotate_valid;
  la_path_t la_rotate_path;

  hsd_lookahead #(
      .RECORDS(RECORDS),
      .ENTRIES(ENTRIES)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ingest_la_valid(ingest_la_valid),
      .la_ingest_ready(la_ingest_ready),
      .ingest_la_re   (ingest_la_re),
      .la_qr_free     (la_qr_free),
      .qr_la_take     (qr_la_take),
      .qr_la_grp_valid(qr_la_grp_valid),
      .qr_la_grp      (qr_la_grp),
      .qr_la_ord_valid(qr_la_ord_valid),
      .qr_la_ord      (qr_la_ord),
      .la_rotate_valid(la_rotate_valid),
      .rotate_la_ready(rotate_la_ready),
      .la_rotate_path (la_rotate_path)
  );

  // STREAM COUNTS
  // The n-th RE taken carries sequence number n modulo 2^COUNT_W, which tells
  // apart every RE that the unit can hold. Groups are counted by their last
  // RE, at the intake and at the chain, so the group of an RE that needs a
  // record is the number of last REs ahead of it. The counts are kept narrow
  // because the solver has to relate them.
  logic in_fire;
  logic out_fire;
  logic in_needs;
  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] chain_count_q;
  logic [COUNT_W-1:0] out_count_q;
  logic [COUNT_W-1:0] in_flight;
  logic [ID_W-1:0] takes_q;
  logic [ID_W-1:0] closed_q;
  logic [ID_W-1:0] chain_closed_q;
  logic [ENTRIES-1:0] erased_q;
  logic [ENTRIES-1:0] last_q;
  logic [ENTRIES-1:0][ID_W-1:0] grp_q;

  assign in_fire   = ingest_la_valid && la_ingest_ready;
  assign out_fire  = la_rotate_valid && rotate_la_ready;
  assign in_needs  = !ingest_la_re.tag.erased || ingest_la_re.tag.last_in_group;
  assign in_flight = in_count_q - out_count_q;

  // Chain input, at the stand-in's ports
  logic chain_valid;
  logic chain_token;
  la_bundle_t chain_bundle;
  g_cplx_t [MAX_LAYERS-1:0][MAX_LAYERS-1:0] chain_g;
  logic [$bits(order_t)-1:0] chain_order;
  logic [ENTRY_W-1:0] chain_index;
  logic chain_erased;
  logic chain_last;
  logic chain_needs;

  assign chain_valid = u_dut.u_chain.frame_chain_valid;
  assign chain_token = u_dut.u_chain.frame_chain_token;
  assign chain_bundle = u_dut.u_chain.frame_chain_bundle;
  assign chain_g = u_dut.u_chain.frame_chain_g;
  assign chain_order = u_dut.u_chain.frame_chain_order;
  assign chain_index = chain_count_q[ENTRY_W-1:0];
  assign chain_erased = erased_q[chain_index];
  assign chain_last = last_q[chain_index];
  assign chain_needs = !chain_erased || chain_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_count_q     <= '0;
      chain_count_q  <= '0;
      out_count_q    <= '0;
      takes_q        <= '0;
      closed_q       <= '0;
      chain_closed_q <= '0;
    end else begin
      in_count_q     <= in_count_q + COUNT_W'(in_fire);
      chain_count_q  <= chain_count_q + COUNT_W'(chain_valid);
      out_count_q    <= out_count_q + COUNT_W'(out_fire);
      takes_q        <= takes_q + ID_W'(qr_la_take);
      closed_q       <= closed_q + ID_W'(in_fire && ingest_la_re.tag.last_in_group);
      chain_closed_q <= chain_closed_q + ID_W'(chain_valid && chain_last);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      erased_q <= '0;
      last_q   <= '0;
      grp_q    <= '0;
    end else if (in_fire) begin
      grp_q[in_count_q[ENTRY_W-1:0]]    <= closed_q;
      erased_q[in_count_q[ENTRY_W-1:0]] <= ingest_la_re.tag.erased;
      last_q[in_count_q[ENTRY_W-1:0]]   <= ingest_la_re.tag.last_in_group;
    end
  end

  // RECORDS AS QR SEES THEM
  // A record is in use from its take until its group's last RE enters the
  // chain. Each take is written once with its channel and once with its order.
  logic [LA_REC_W-1:0] take_rec;
  logic [LA_REC_W-1:0] in_rec;
  logic [LA_REC_W-1:0] chain_rec;
  logic [ID_W-1:0] take_id;
  logic [ID_W-1:0] in_id;
  logic [ID_W-1:0] chain_id;
  logic [RECORDS-1:0] in_use_q;
  logic [RECORDS-1:0] channel_due_q;
  logic [RECORDS-1:0] order_due_q;
  logic [RECORDS-1:0] channel_done_q;
  logic [RECORDS-1:0] order_done_q;
  logic [RECORDS-1:0][ID_W-1:0] rec_id_q;
  logic [HELD_W-1:0] held;

  assign take_rec = LA_REC_W'(takes_q % RECORDS);
  assign in_rec = LA_REC_W'(closed_q % RECORDS);
  assign chain_rec = LA_REC_W'(chain_closed_q % RECORDS);
  assign take_id = takes_q;
  assign in_id = closed_q;
  assign chain_id = chain_closed_q;

  always_comb begin
    held = '0;
    for (int unsigned r = 0; r < RECORDS; r++) begin
      held += HELD_W'(in_use_q[r]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_use_q       <= '0;
      channel_due_q  <= '0;
      order_due_q    <= '0;
      channel_done_q <= '0;
      order_done_q   <= '0;
    end else begin
      if (chain_valid && chain_last) begin
        in_use_q[chain_rec] <= 1'b0;
      end
      if (qr_la_grp_valid) begin
        channel_due_q[qr_la_grp.rec]  <= 1'b0;
        channel_done_q[qr_la_grp.rec] <= 1'b1;
      end
      if (qr_la_ord_valid) begin
        order_due_q[qr_la_ord.rec]  <= 1'b0;
        order_done_q[qr_la_ord.rec] <= 1'b1;
      end
      if (qr_la_take) begin
        in_use_q[take_rec]       <= 1'b1;
        channel_due_q[take_rec]  <= 1'b1;
        order_due_q[take_rec]    <= 1'b1;
        channel_done_q[take_rec] <= 1'b0;
        order_done_q[take_rec]   <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_id_q <= '0;
    end else if (qr_la_take) begin
      rec_id_q[take_rec] <= take_id;
    end
  end

  // ENVIRONMENT
  // QR takes a record only while the unit has one free and writes each part
  // of a take once, in any later cycle, never waiting. Ingest holds an RE
  // until it is taken.
  logic offer_q;
  logic took_q;
  logic offer_erased_q;
  logic offer_last_q;
  logic [ID_W-1:0] grp_id;
  logic [ID_W-1:0] ord_id;
  logic [$bits(order_t)-1:0] ord_bits;

  assign grp_id   = rec_id_q[qr_la_grp.rec];
  assign ord_id   = rec_id_q[qr_la_ord.rec];
  assign ord_bits = qr_la_ord.order;

  always_ff @(posedge clk) begin
    offer_q        <= rst_n && ingest_la_valid && !la_ingest_ready;
    took_q         <= rst_n && in_fire;
    offer_erased_q <= ingest_la_re.tag.erased;
    offer_last_q   <= ingest_la_re.tag.last_in_group;
  end

  always_comb begin
    assume (!qr_la_take || la_qr_free);
    assume (!qr_la_grp_valid || qr_la_grp.rec < LA_REC_W'(RECORDS));
    assume (!qr_la_ord_valid || qr_la_ord.rec < LA_REC_W'(RECORDS));
    assume (!qr_la_grp_valid || channel_due_q[qr_la_grp.rec]);
    assume (!qr_la_ord_valid || order_due_q[qr_la_ord.rec]);
    assume (!ingest_la_valid || ingest_la_re.tag.seq == SEQ_W'(in_count_q));
    if (qr_la_grp_valid) begin
      assume (qr_la_grp.sh == grp_id[3:0]);
      assume (qr_la_grp.h[0][0].re[ID_W-1:0] == grp_id);
      assume (qr_la_grp.g[0][0].re[ID_W-1:0] == grp_id);
      assume (qr_la_grp.g[0][1].re == g_part_t'(grp_id) << LA_CHAIN_SHIFT);
    end
    if (qr_la_ord_valid) begin
      assume (ord_bits[ID_W-1:0] == ord_id);
    end
    if (offer_q) begin
      assume (ingest_la_valid);
      assume (ingest_la_re.tag.erased == offer_erased_q);
      assume (ingest_la_re.tag.last_in_group == offer_last_q);
    end
  end

  // Path of a searched RE as the stand-ins build it
  function automatic la_path_t identity_path(input logic [COUNT_W-1:0] k,
                                             input logic [ID_W-1:0] id);
    la_path_t path;
    path = '0;
    path.seq = SEQ_W'(k);
    path.path[1].i = amp_t'(id);
    path.path[1].q = amp_t'(id);
    path.path[2].i = amp_t'(id);
    path.path[2].q = amp_t'(id);
    path.path[3].i = amp_t'(id);
    path.path[3].q = amp_t'({1'b1, id[3:0]});
    return path;
  endfunction

  // TRACKED RE
  // One searched RE at a time, picked freely when it is taken, with its
  // group's identity. Its path must carry that identity from every read of
  // its record. Once the path has left, another RE can be picked.
  logic tracked_q;
  logic [COUNT_W-1:0] track_seq_q;
  logic [ID_W-1:0] track_id_q;
  logic track_out;
  la_path_t track_path;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_q   <= 1'b0;
      track_seq_q <= '0;
      track_id_q  <= '0;
    end else if (track_out) begin
      tracked_q <= 1'b0;
    end else if (pick && in_fire && !ingest_la_re.tag.erased && !tracked_q) begin
      tracked_q   <= 1'b1;
      track_seq_q <= in_count_q;
      track_id_q  <= in_id;
    end
  end

  assign track_path = identity_path(track_seq_q, track_id_q);

  assign track_out  = out_fire && tracked_q && la_rotate_path.seq == SEQ_W'(track_seq_q);

  // Output of the cycle before
  logic held_out_q;
  la_path_t path_q;

  always_ff @(posedge clk) begin
    held_out_q <= rst_n && la_rotate_valid && !rotate_la_ready;
    path_q     <= rst_n ? la_rotate_path : '0;
  end

  // PROPERTIES
  always_comb begin
    if (!rst_n || first_q) begin
      a_quiet_after_reset : assert (!la_ingest_ready && !la_qr_free);
    end
    if (!rst_n) begin
      a_no_path_in_reset : assert (!la_rotate_valid);
    end
    if (rst_n && !first_q) begin
      a_free_exact : assert (la_qr_free == (held < HELD_W'(RECORDS)));
    end
    if (rst_n) begin
      // Records
      a_take_free_record : assert (!qr_la_take || !in_use_q[take_rec]);
      a_intake_after_channel :
      assert (!(in_fire && in_needs)
              || (in_use_q[in_rec] && channel_done_q[in_rec] && rec_id_q[in_rec] == in_id));
      a_chain_after_order :
      assert (!(chain_valid && chain_needs)
              || (in_use_q[chain_rec] && rec_id_q[chain_rec] == chain_id
                  && (order_done_q[chain_rec] || qr_la_ord_valid && qr_la_ord.rec == chain_rec)));

      // Intake
      a_token_passes :
      assert (!(ingest_la_valid && ingest_la_re.tag.erased && !ingest_la_re.tag.last_in_group
                && !first_q && !took_q && in_flight < COUNT_W'(ENTRIES)) || la_ingest_ready);
      a_re_passes :
      assert (!(ingest_la_valid && in_needs && in_use_q[in_rec] && channel_done_q[in_rec]
                && rec_id_q[in_rec] == in_id && !first_q && !took_q
                && in_flight < COUNT_W'(ENTRIES)) || la_ingest_ready);

      // Pairing at the chain
      a_chain_in_order :
      assert (!chain_valid || (chain_bundle.seq == SEQ_W'(chain_count_q) && chain_count_q != in_count_q));
      a_chain_token : assert (!chain_valid || chain_token == chain_erased);
      a_chain_pairs :
      assert (!(chain_valid && !chain_erased)
              || (chain_bundle.z[0].re[ID_W-1:0] == chain_id
                  && chain_bundle.z[0].im[ID_W-1:0] == chain_id
                  && chain_bundle.qm == chain_id[3:0]
                  && chain_g[0][1].re[LA_CHAIN_SHIFT+:ID_W] == chain_id
                  && chain_g[0][0].re[ID_W-1:0] == chain_id
                  && chain_order[ID_W-1:0] == chain_id));

      // Paths
      a_path_in_order : assert (!out_fire || la_rotate_path.seq == SEQ_W'(out_count_q));
      a_path_of_re : assert (!la_rotate_valid || out_count_q != in_count_q);
      a_token_path_zero :
      assert (!(out_fire && erased_q[out_count_q[ENTRY_W-1:0]]) || la_rotate_path.path == '0);
      a_track_path : assert (!track_out || la_rotate_path == track_path);
      a_path_held : assert (!held_out_q || (la_rotate_valid && la_rotate_path == path_q));
      a_within_depth :
      assert (in_flight <= COUNT_W'(ENTRIES) && u_dut.path_count_q <= (ENTRY_W + 1)'(ENTRIES)
              && u_dut.buf_count_q <= (ENTRY_W + 1)'(ENTRIES));
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_records_full : cover (held == HELD_W'(RECORDS) && !la_qr_free);
      c_record_reused : cover (qr_la_take && takes_q >= ID_W'(RECORDS));
      c_token_without_record : cover (in_fire && ingest_la_re.tag.erased && closed_q == takes_q);
      c_erased_last_closes : cover (chain_valid && chain_erased && chain_last);
      c_order_at_issue : cover (chain_valid && !chain_erased && !order_done_q[chain_rec]);
      c_path_stored : cover (u_dut.path_count_q != '0);
      c_unit_full : cover (ingest_la_valid && in_flight == COUNT_W'(ENTRIES));
      c_tracked_out : cover (track_out);
    end
  end

  // INDUCTION INVARIANTS
  // Every RE in the unit sits between two of the counts below, in order, so
  // each stage and entry can be matched with the RE that it holds.
  localparam int unsigned PRE_STAGES = LA_PRE_LATENCY;
  localparam int unsigned PRE_QUEUE = 2 ** $clog2(LA_PRE_LATENCY / 2 + 1);
  localparam int unsigned PRE_W = $clog2(PRE_QUEUE);
  localparam int unsigned WIDE_W = COUNT_W + 2;

  logic [COUNT_W-1:0] due_count_q;
  logic [COUNT_W-1:0] chain_out_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_count_q       <= '0;
      chain_out_count_q <= '0;
    end else begin
      due_count_q       <= due_count_q + COUNT_W'(u_dut.pre_due);
      chain_out_count_q <= chain_out_count_q + COUNT_W'(u_dut.chain_valid);
    end
  end

  // Expected contents of the RE with number k
  function automatic la_path_t expected_path(input logic [COUNT_W-1:0] k,
                                             input logic [ENTRIES-1:0] erased,
                                             input logic [ENTRIES-1:0][ID_W-1:0] grp);
    la_path_t path;
    path = identity_path(k, grp[k[ENTRY_W-1:0]]);
    if (erased[k[ENTRY_W-1:0]]) begin
      path.path = '0;
    end
    return path;
  endfunction

  function automatic logic bundle_ok(input la_bundle_t word, input logic [COUNT_W-1:0] k,
                                     input logic [ENTRIES-1:0] erased,
                                     input logic [ENTRIES-1:0][ID_W-1:0] grp);
    logic [ID_W-1:0] id;
    id = grp[k[ENTRY_W-1:0]];
    if (word.seq != SEQ_W'(k)) return 1'b0;
    if (erased[k[ENTRY_W-1:0]]) begin
      return word.z[0].re[ID_W-1:0] == '0 && word.z[0].im[ID_W-1:0] == '0 && word.qm == '0;
    end
    return word.z[0].re[ID_W-1:0] == id && word.z[0].im[ID_W-1:0] == id && word.qm == id[3:0];
  endfunction

  logic [COUNT_W-1:0] at_intake;
  logic [COUNT_W-1:0] at_buffer;
  logic [COUNT_W-1:0] at_chain;
  logic [COUNT_W-1:0] at_fifo;
  logic [ID_W-1:0] open_groups;  // taken and not yet closed at the chain
  logic [ID_W-1:0] intake_groups;  // closed at the intake, not at the chain

  assign at_intake = in_count_q - due_count_q;
  assign at_buffer = due_count_q - chain_count_q;
  assign at_chain = chain_count_q - chain_out_count_q;
  assign at_fifo = chain_out_count_q - out_count_q;
  assign open_groups = takes_q - chain_closed_q;
  assign intake_groups = closed_q - chain_closed_q;

  logic h_counts;
  logic h_pre;
  logic h_queue;
  logic h_buffer;
  logic h_chain;
  logic h_fifo;
  logic h_records;
  logic h_groups;

  always_comb begin
    logic [COUNT_W-1:0] k;
    logic [COUNT_W-1:0] j;
    logic [ID_W-1:0] g;
    la_bundle_t word;

    // Counts
    h_counts = WIDE_W'(at_intake) + WIDE_W'(at_buffer) + WIDE_W'(at_chain) + WIDE_W'(at_fifo)
               == WIDE_W'(in_flight)
               && in_flight <= COUNT_W'(ENTRIES)
               && u_dut.unit_count_q == (ENTRY_W + 1)'(in_flight)
               && u_dut.took_q == u_dut.due_q[0] && took_q == u_dut.due_q[0]
               && (first_q || u_dut.run_q)
               && u_dut.intake_rec_q == LA_REC_W'(closed_q % RECORDS);

    // Intake delay line and its stand-in, oldest at the top
    h_pre = (u_dut.due_q[PRE_STAGES-1:1] & u_dut.due_q[PRE_STAGES-2:0]) == '0;
    k = due_count_q;
    for (int s = PRE_STAGES - 1; s >= 0; s--) begin
      if (u_dut.due_q[s]) begin
        if (u_dut.u_pre.valid_q[s] != !erased_q[k[ENTRY_W-1:0]]) h_pre = 1'b0;
        if (u_dut.u_pre.carry_q[s].seq != SEQ_W'(k)) h_pre = 1'b0;
        if (!erased_q[k[ENTRY_W-1:0]]
            && (u_dut.u_pre.carry_q[s].channel != grp_q[k[ENTRY_W-1:0]]
                || u_dut.u_pre.carry_q[s].diag != grp_q[k[ENTRY_W-1:0]]
                || u_dut.u_pre.carry_q[s].sh != grp_q[k[ENTRY_W-1:0]][3:0]))
          h_pre = 1'b0;
        k = k + 1'b1;
      end else if (u_dut.u_pre.valid_q[s]) begin
        h_pre = 1'b0;
      end
    end
    if (k != in_count_q) h_pre = 1'b0;

    // Control queue beside the intake
    h_queue = u_dut.pre_rd_q == PRE_W'(due_count_q) && u_dut.pre_wr_q == PRE_W'(in_count_q);
    for (int e = 0; e < PRE_QUEUE; e++) begin
      j = COUNT_W'((e - int'(due_count_q)) % PRE_QUEUE);
      k = due_count_q + j;
      if (j < at_intake) begin
        if (u_dut.pre_ctl_q[e].seq != SEQ_W'(k)
            || u_dut.pre_ctl_q[e].ticket.token != erased_q[k[ENTRY_W-1:0]]
            || u_dut.pre_ctl_q[e].ticket.last != last_q[k[ENTRY_W-1:0]]
            || u_dut.pre_ctl_q[e].ticket.rec != LA_REC_W'(grp_q[k[ENTRY_W-1:0]] % RECORDS))
          h_queue = 1'b0;
      end
    end

    // Bundle buffer, entry k mod ENTRIES holds RE k
    h_buffer = u_dut.buf_wr_q == ENTRY_W'(due_count_q) && u_dut.buf_rd_q == ENTRY_W'(chain_count_q)
               && u_dut.buf_count_q == (ENTRY_W + 1)'(at_buffer)
               && u_dut.issued_q == u_dut.u_chain.valid_q[0]
               && (!u_dut.head_ready_q || at_buffer != '0);
    for (int e = 0; e < ENTRIES; e++) begin
      j = COUNT_W'((e - int'(chain_count_q)) % ENTRIES);
      k = chain_count_q + j;
      word = u_dut.u_bundle.g_model.mem[e];
      if (j < at_buffer) begin
        if (u_dut.ticket_q[e].token != erased_q[e] || u_dut.ticket_q[e].last != last_q[e]
            || u_dut.ticket_q[e].rec != LA_REC_W'(grp_q[e] % RECORDS)
            || !bundle_ok(
                word, k, erased_q, grp_q
            ))
          h_buffer = 1'b0;
      end
    end
    if (u_dut.head_ready_q && !bundle_ok(u_dut.buf_rdata, chain_count_q, erased_q, grp_q))
      h_buffer = 1'b0;

    // Chain stand-in, oldest at the top
    h_chain = CHAIN_STAGES < 2
              || (u_dut.u_chain.valid_q[CHAIN_STAGES-1:1] & u_dut.u_chain.valid_q[CHAIN_STAGES-2:0]) == '0;
    k = chain_out_count_q;
    for (int s = CHAIN_STAGES - 1; s >= 0; s--) begin
      if (u_dut.u_chain.valid_q[s]) begin
        if (u_dut.u_chain.path_q[s] != expected_path(k, erased_q, grp_q)) h_chain = 1'b0;
        k = k + 1'b1;
      end
    end
    if (k != chain_count_q) h_chain = 1'b0;

    // Path FIFO: the output register, a read in flight, then the stored paths
    h_fifo = WIDE_W'(at_fifo) == WIDE_W'(u_dut.path_count_q) + WIDE_W'(u_dut.read_pend_q)
                                + WIDE_W'(u_dut.out_valid_q)
             && !(u_dut.read_pend_q && u_dut.out_valid_q)
             && u_dut.path_wr_q - u_dut.path_rd_q == ENTRY_W'(u_dut.path_count_q)
             && (!u_dut.out_valid_q || u_dut.out_q == expected_path(out_count_q, erased_q, grp_q))
        && (!u_dut.read_pend_q || u_dut.path_rdata == expected_path(out_count_q, erased_q, grp_q));
    for (int e = 0; e < ENTRIES; e++) begin
      j = COUNT_W'(e);
      k = out_count_q + COUNT_W'(u_dut.out_valid_q) + COUNT_W'(u_dut.read_pend_q) + j;
      if (j < COUNT_W'(u_dut.path_count_q)
          && u_dut.u_path.g_model.mem[ENTRY_W'(u_dut.path_rd_q + ENTRY_W'(e))]
             != expected_path(
              k, erased_q, grp_q
          ))
        h_fifo = 1'b0;
    end

    // Records: the open groups hold consecutive records
    h_records = open_groups <= ID_W'(RECORDS) && intake_groups <= open_groups
                && u_dut.held_q == HELD_W'(open_groups) && held == HELD_W'(open_groups)
                && u_dut.free_q == (!first_q && open_groups < ID_W'(RECORDS));
    for (int unsigned rr = 0; rr < RECORDS; rr++) begin
      g = chain_closed_q + ID_W'((rr - chain_closed_q) % RECORDS);
      if (in_use_q[rr] != ((g - chain_closed_q) < open_groups)) h_records = 1'b0;
      if (in_use_q[rr] && rec_id_q[rr] != g) h_records = 1'b0;
      if (channel_due_q[rr] != (in_use_q[rr] && !channel_done_q[rr])) h_records = 1'b0;
      if (order_due_q[rr] != (in_use_q[rr] && !order_done_q[rr])) h_records = 1'b0;
      if (in_use_q[rr] && (g - chain_closed_q) < intake_groups && !channel_done_q[rr])
        h_records = 1'b0;
      if (u_dut.chan_ok_q[rr]
          != (in_use_q[rr] && channel_done_q[rr] && !((g - chain_closed_q) < intake_groups)))
        h_records = 1'b0;
      if (u_dut.ord_ok_q[rr] != (in_use_q[rr] && order_done_q[rr])) h_records = 1'b0;
      if (in_use_q[rr] && channel_done_q[rr]
          && (u_dut.sh_q[rr] != g[3:0] || u_dut.h_q[rr][0][0].re[ID_W-1:0] != g
              || u_dut.gram_q[rr].diag[0][ID_W-1:0] != g
              || u_dut.gram_q[rr].upper[0].re != LA_GC_W'(g)))
        h_records = 1'b0;
      if (in_use_q[rr] && order_done_q[rr] && $bits(
              order_t
          )'(u_dut.ord_q[rr]) % (1 << ID_W) != 32'(g))
        h_records = 1'b0;
    end

    // Groups of the REs in the unit, and the track
    h_groups = in_flight == '0 ? chain_closed_q == closed_q : 1'b1;
    for (int e = 0; e < ENTRIES; e++) begin
      j = COUNT_W'(e);
      k = out_count_q + j;
      if (j < in_flight) begin
        if (j + 1'b1 < in_flight) begin
          if (grp_q[ENTRY_W'(k+1'b1)] != grp_q[k[ENTRY_W-1:0]] + ID_W'(last_q[k[ENTRY_W-1:0]]))
            h_groups = 1'b0;
        end else if (grp_q[k[ENTRY_W-1:0]] + ID_W'(last_q[k[ENTRY_W-1:0]]) != closed_q) begin
          h_groups = 1'b0;
        end
        if (k == chain_count_q && grp_q[k[ENTRY_W-1:0]] != chain_closed_q) h_groups = 1'b0;
        if ((k - out_count_q) >= (chain_count_q - out_count_q)
            && (!erased_q[k[ENTRY_W-1:0]] || last_q[k[ENTRY_W-1:0]])
            && !((grp_q[k[ENTRY_W-1:0]] - chain_closed_q) < open_groups
                 && channel_done_q[grp_q[k[ENTRY_W-1:0]] % RECORDS]))
          h_groups = 1'b0;
      end
    end
    if (chain_count_q == in_count_q && chain_closed_q != closed_q) h_groups = 1'b0;
    if (tracked_q
        && !((track_seq_q - out_count_q) < in_flight && !erased_q[track_seq_q[ENTRY_W-1:0]]
             && grp_q[track_seq_q[ENTRY_W-1:0]] == track_id_q))
      h_groups = 1'b0;
  end

  always_comb begin
    if (rst_n) begin
      h_count_order : assert (h_counts);
      h_intake_line : assert (h_pre);
      h_intake_queue : assert (h_queue);
      h_bundle_buffer : assert (h_buffer);
      h_chain_line : assert (h_chain);
      h_path_fifo : assert (h_fifo);
      h_record_state : assert (h_records);
      h_re_groups : assert (h_groups);
    end
  end

endmodule
