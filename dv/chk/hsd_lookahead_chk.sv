// Record ownership, pairing and FIFO assertions for the look-ahead unit.
module hsd_lookahead_chk
  import hsd_pkg::*;
#(
    parameter  int unsigned RECORDS = LA_RECORDS,
    parameter  int unsigned ENTRIES = LA_PATH_DEPTH,
    localparam int unsigned ENTRY_W = $clog2(ENTRIES)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    ingest_la_valid,
    input logic                    la_ingest_ready,
    input rx_re_t                  ingest_la_re,
    input logic                    la_qr_free,
    input logic                    qr_la_take,
    input logic                    qr_la_grp_valid,
    input la_grp_t                 qr_la_grp,
    input logic                    qr_la_ord_valid,
    input la_ord_t                 qr_la_ord,
    input logic                    la_rotate_valid,
    input logic                    rotate_la_ready,
    input la_path_t                la_rotate_path,
    input logic     [LA_REC_W-1:0] intake_rec,
    input logic                    rec_free,
    input logic     [LA_REC_W-1:0] rec_free_id,
    input logic                    pre_due,
    input logic                    pre_token,
    input logic                    pre_valid,
    input logic                    chain_issue,
    input logic                    chain_valid,
    input logic     [   ENTRY_W:0] unit_count,
    input logic     [   ENTRY_W:0] path_count
);

  logic in_fire;
  logic out_fire;
  logic in_needs_rec;

  assign in_fire = ingest_la_valid && la_ingest_ready;
  assign out_fire = la_rotate_valid && rotate_la_ready;
  assign in_needs_rec = !ingest_la_re.tag.erased || ingest_la_re.tag.last_in_group;

  // SHADOW RECORDS
  // Takes go round the records in order, and each record is written once
  // per take and freed once, after both writes.
  logic [LA_REC_W-1:0] take_rec_q;
  logic [RECORDS-1:0] taken_q;
  logic [RECORDS-1:0] grp_done_q;
  logic [RECORDS-1:0] ord_done_q;
  logic [RECORDS-1:0] paired_q;  // an RE has taken the record at the intake
  logic [GRP_W-1:0] paired_grp_q[RECORDS];
  logic [$clog2(RECORDS+1)-1:0] held;

  always_comb begin
    held = '0;
    for (int unsigned r = 0; r < RECORDS; r++) begin
      held += taken_q[r];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_rec_q <= '0;
      taken_q    <= '0;
      grp_done_q <= '0;
      ord_done_q <= '0;
      paired_q   <= '0;
    end else begin
      if (qr_la_take) begin
        take_rec_q <= (take_rec_q == LA_REC_W'(RECORDS - 1)) ? '0 : take_rec_q + 1'b1;
      end
      for (int unsigned r = 0; r < RECORDS; r++) begin
        if (qr_la_take && take_rec_q == LA_REC_W'(r)) begin
          taken_q[r] <= 1'b1;
        end else if (rec_free && rec_free_id == LA_REC_W'(r)) begin
          taken_q[r] <= 1'b0;
        end
        if (rec_free && rec_free_id == LA_REC_W'(r)) begin
          grp_done_q[r] <= 1'b0;
          ord_done_q[r] <= 1'b0;
          paired_q[r]   <= 1'b0;
        end else begin
          if (qr_la_grp_valid && qr_la_grp.rec == LA_REC_W'(r)) begin
            grp_done_q[r] <= 1'b1;
          end
          if (qr_la_ord_valid && qr_la_ord.rec == LA_REC_W'(r)) begin
            ord_done_q[r] <= 1'b1;
          end
          if (in_fire && in_needs_rec && intake_rec == LA_REC_W'(r)) begin
            paired_q[r] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && in_needs_rec && !paired_q[intake_rec]) begin
      paired_grp_q[intake_rec] <= ingest_la_re.tag.grp;
    end
  end

  // SHADOW ORDER
  // Every RE taken leaves exactly one path, in order, with its own number.
  logic [SEQ_W-1:0] seq_q[ENTRIES];
  logic [2:0] layers_q[ENTRIES];
  logic erased_q[ENTRIES];
  logic [ENTRY_W-1:0] seq_wr_q;
  logic [ENTRY_W-1:0] seq_rd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_wr_q <= '0;
      seq_rd_q <= '0;
    end else begin
      if (in_fire) begin
        seq_wr_q <= seq_wr_q + 1'b1;
      end
      if (out_fire) begin
        seq_rd_q <= seq_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire) begin
      seq_q[seq_wr_q]    <= ingest_la_re.tag.seq;
      layers_q[seq_wr_q] <= ingest_la_re.tag.cfg.layers;
      erased_q[seq_wr_q] <= ingest_la_re.tag.erased;
    end
  end

  // Levels from L up, and every level of a token, are zero.
  function automatic logic path_clean(la_path_t path, logic [2:0] layers, logic erased);
    logic clean;
    clean = 1'b1;
    for (int unsigned k = 1; k < MAX_LAYERS; k++) begin
      if ((erased || 3'(k) >= layers) && path.path[k] != '0) begin
        clean = 1'b0;
      end
    end
    return clean;
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // HANDSHAKES
  re_held_until_ready :
  assert property (ingest_la_valid && !la_ingest_ready |=> ingest_la_valid && $stable(
      ingest_la_re
  ));

  path_held_until_ready :
  assert property (la_rotate_valid && !rotate_la_ready |=> la_rotate_valid && $stable(
      la_rotate_path
  ));

  one_re_per_two_cycles :
  assert property (in_fire |=> !in_fire);

  only_soft_res :
  assert property (in_fire |-> ingest_la_re.tag.cfg.soft_en && ingest_la_re.tag.cfg.layers >= 3'd2);

  // Checked outside the disable so that reset itself is covered.
  nothing_moves_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !la_ingest_ready
                   && !la_rotate_valid && !la_qr_free);

  // RECORDS
  take_only_when_free :
  assert property (qr_la_take |-> la_qr_free);

  records_full_means_wait :
  assert property (held == $bits(held)'(RECORDS) |-> !la_qr_free);

  take_of_free_record :
  assert property (qr_la_take |-> !taken_q[take_rec_q]);

  channel_written_once :
  assert property (qr_la_grp_valid |-> taken_q[qr_la_grp.rec] && !grp_done_q[qr_la_grp.rec]);

  order_written_once :
  assert property (qr_la_ord_valid |-> taken_q[qr_la_ord.rec] && !ord_done_q[qr_la_ord.rec]);

  // The order can be written in the cycle that the last RE takes it.
  free_after_both_writes :
  assert property (rec_free |-> taken_q[rec_free_id] && grp_done_q[rec_free_id]
                   && (ord_done_q[rec_free_id] || qr_la_ord_valid && qr_la_ord.rec == rec_free_id)
                   && paired_q[rec_free_id]);

  // PAIRING
  pair_with_written_channel :
  assert property (in_fire && in_needs_rec |-> taken_q[intake_rec] && grp_done_q[intake_rec]);

  pair_within_one_group :
  assert property (in_fire && in_needs_rec && paired_q[intake_rec]
                   |-> ingest_la_re.tag.grp == paired_grp_q[intake_rec]);

  // INTAKE AND CHAIN
  bundle_on_time :
  assert property (pre_valid == (pre_due && !pre_token));

  chain_spaced :
  assert property (chain_issue |=> !chain_issue);

  chain_on_time :
  assert property (chain_issue |-> ##(hsd_lookahead_pkg::LA_CHAIN_LATENCY) chain_valid);

  // PATHS
  unit_within_depth :
  assert property (unit_count <= (ENTRY_W + 1)'(ENTRIES) && path_count <= (ENTRY_W + 1)'(ENTRIES));

  path_in_order :
  assert property (out_fire |-> la_rotate_path.seq == seq_q[seq_rd_q]);

  path_zero_above_layers :
  assert property (out_fire |-> path_clean(la_rotate_path, layers_q[seq_rd_q], erased_q[seq_rd_q]));

  // COVER
  qr_waits_cover :
  cover property (held == $bits(held)'(RECORDS) && !la_qr_free);

  erased_last_cover :
  cover property (in_fire && ingest_la_re.tag.erased && ingest_la_re.tag.last_in_group);

  unit_full_cover :
  cover property (ingest_la_valid && unit_count == (ENTRY_W + 1)'(ENTRIES));

endmodule

bind hsd_lookahead hsd_lookahead_chk #(
    .RECORDS(RECORDS),
    .ENTRIES(ENTRIES)
) u_hsd_lookahead_chk (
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
    .la_rotate_path (la_rotate_path),
    .intake_rec     (intake_rec_q),
    .rec_free       (rec_free),
    .rec_free_id    (rec_free_id),
    .pre_due        (pre_due),
    .pre_token      (pre_head.ticket.token),
    .pre_valid      (pre_valid),
    .chain_issue    (issue),
    .chain_valid    (chain_valid),
    .unit_count     (unit_count_q),
    .path_count     (path_count_q)
);
