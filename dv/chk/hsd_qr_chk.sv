// Handshake and conservation assertions for QR.
module hsd_qr_chk
  import hsd_pkg::*;
#(
    parameter int unsigned STEPS   = 70,
    parameter int unsigned SPACING = 16
) (
    input logic                clk,
    input logic                rst_n,
    input logic                ingest_qr_valid,
    input logic                qr_ingest_ready,
    input qr_in_t              ingest_qr_group,
    input logic                qr_rstore_valid,
    input logic                rstore_qr_ready,
    input rentry_t             qr_rstore_entry,
    input logic                qr_rotate_valid,
    input logic                rotate_qr_ready,
    input qr_out_t             qr_rotate_group,
    input logic    [STEPS-1:0] step_q,
    input logic                adv,
    input logic                out_due,
    input logic                mr_start,
    input logic                mr_best_valid,
    input logic                la_qr_free,
    input logic                qr_la_take,
    input logic                la_sorted_now,
    input logic                la_natural_now,
    input logic                la_mr_now,
    input logic                la_sorted_pend,
    input logic                la_natural_pend
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned IN_FLIGHT_MAX = (STEPS + SPACING - 1) / SPACING + 1;

  logic in_fire;
  logic rstore_fire;
  logic rotate_fire;
  logic [COUNT_W-1:0] in_count_q;
  logic [COUNT_W-1:0] rstore_count_q;
  logic [COUNT_W-1:0] rotate_count_q;
  logic busy;

  assign in_fire = ingest_qr_valid && qr_ingest_ready;
  assign rstore_fire = qr_rstore_valid && rstore_qr_ready;
  assign rotate_fire = qr_rotate_valid && rotate_qr_ready;
  assign busy = (|step_q) || qr_rstore_valid || qr_rotate_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count_q     <= '0;
      rstore_count_q <= '0;
      rotate_count_q <= '0;
    end else begin
      in_count_q     <= in_count_q + COUNT_W'(in_fire);
      rstore_count_q <= rstore_count_q + COUNT_W'(rstore_fire);
      rotate_count_q <= rotate_count_q + COUNT_W'(rotate_fire);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // HANDSHAKES
  group_held_until_ready :
  assert property (ingest_qr_valid && !qr_ingest_ready |=> ingest_qr_valid && $stable(
      ingest_qr_group
  ));

  entry_held_until_ready :
  assert property (qr_rstore_valid && !rstore_qr_ready |=> qr_rstore_valid && $stable(
      qr_rstore_entry
  ));

  rotate_held_until_ready :
  assert property (qr_rotate_valid && !rotate_qr_ready |=> qr_rotate_valid && $stable(
      qr_rotate_group
  ));

  // Both outputs carry the same result.
  outputs_agree :
  assert property (qr_rstore_valid && qr_rotate_valid |-> qr_rstore_entry == qr_rotate_group.rent);

  // SPACING
  accepts_spaced :
  assert property (in_fire |=> !in_fire [* SPACING - 1]);

  // CONSERVATION
  no_result_invented :
  assert property ((in_count_q - rstore_count_q) <= COUNT_W'(IN_FLIGHT_MAX)
                   && (in_count_q - rotate_count_q) <= COUNT_W'(IN_FLIGHT_MAX));

  idle_means_balanced :
  assert property (!busy |-> in_count_q == rstore_count_q && in_count_q == rotate_count_q);

  stall_only_when_full :
  assert property (!adv |-> out_due && (qr_rstore_valid || qr_rotate_valid));

  // ORDER
  // The levels below L hold each layer below L once, and the others hold 0.
  function automatic logic order_ok(rentry_t entry);
    logic [MAX_LAYERS-1:0] seen;
    logic ok;
    seen = '0;
    ok   = 1'b1;
    for (int unsigned k = 0; k < MAX_LAYERS; k++) begin
      if (3'(k) < entry.layers) begin
        ok &= 3'(entry.order[k]) < entry.layers && !seen[entry.order[k]];
        seen[entry.order[k]] = 1'b1;
      end else begin
        ok &= entry.order[k] == '0;
      end
    end
    return ok;
  endfunction

  order_is_permutation :
  assert property (qr_rstore_valid |-> order_ok(qr_rstore_entry));

  // A minimum-residual group has a best order by the time its W rows start.
  best_order_ready :
  assert property (mr_start |-> mr_best_valid);

  // Checked outside the disable so that reset itself is covered.
  ready_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !qr_ingest_ready
                   && !qr_rstore_valid && !qr_rotate_valid);

  // LOOK-AHEAD RECORDS
  take_on_accept :
  assert property (qr_la_take |-> in_fire && la_qr_free && ingest_qr_group.soft_en
                   && ingest_qr_group.layers >= 3'd2);

  soft_group_waits_for_record :
  assert property (ingest_qr_valid && ingest_qr_group.soft_en && ingest_qr_group.layers >= 3'd2
                   && !la_qr_free |-> !qr_ingest_ready);

  // An order write that waits is sent before its source writes again.
  sorted_order_not_lost :
  assert property (la_sorted_now && la_sorted_pend |-> !la_mr_now);

  natural_order_not_lost :
  assert property (la_natural_now && la_natural_pend |-> !la_mr_now && !la_sorted_pend);

  // COVER
  // A layer whose Schur diagonal fell below the threshold leaves with its flag.
  zero_diagonal_cover :
  cover property (rstore_fire && qr_rstore_entry.zdiag != '0);

  // All three order writes due in one cycle
  orders_meet_cover :
  cover property (la_mr_now && la_sorted_pend && la_natural_pend);

  // An order reaches the look-ahead unit in every mode
  la_natural_order_cover :
  cover property (la_natural_now);

  la_sorted_order_cover :
  cover property (la_sorted_now);

  la_min_residual_order_cover :
  cover property (la_mr_now);

endmodule

bind hsd_qr hsd_qr_chk #(
    .STEPS  (hsd_qr_pkg::QR_STEPS),
    .SPACING(hsd_qr_pkg::QR_SPACING)
) u_hsd_qr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ingest_qr_valid(ingest_qr_valid),
    .qr_ingest_ready(qr_ingest_ready),
    .ingest_qr_group(ingest_qr_group),
    .qr_rstore_valid(qr_rstore_valid),
    .rstore_qr_ready(rstore_qr_ready),
    .qr_rstore_entry(qr_rstore_entry),
    .qr_rotate_valid(qr_rotate_valid),
    .rotate_qr_ready(rotate_qr_ready),
    .qr_rotate_group(qr_rotate_group),
    .step_q         (step_q),
    .adv            (adv),
    .out_due        (u_ctrl.out_due_q),
    .mr_start       (u_select.u_wchain.start),
    .mr_best_valid  (u_select.best_valid_q),
    .la_qr_free     (la_qr_free),
    .qr_la_take     (qr_la_take),
    .la_sorted_now  (u_ctrl.la_sorted_now),
    .la_natural_now (u_ctrl.la_natural_now),
    .la_mr_now      (u_ctrl.la_mr_now),
    .la_sorted_pend (u_ctrl.la_sorted_pend_q),
    .la_natural_pend(u_ctrl.la_natural_pend_q)
);
