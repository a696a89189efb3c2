// Protocol and queue assertions for allocation control.
module hsd_alloc_ctrl_chk
  import hsd_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1)
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic       [           11:0]      paddr,
    input logic                              psel,
    input logic                              penable,
    input logic                              pwrite,
    input logic       [           31:0]      pwdata,
    input logic                              pready,
    input logic                              pslverr,
    input logic                              irq,
    input logic       [   ERR_BITS-1:0]      err_q,
    input logic       [   ERR_BITS-1:0]      err_en_q,
    input logic       [    COUNT_W-1:0]      held_count_q,
    input logic       [    COUNT_W-1:0]      pend_count_q,
    input logic       [      TAG_W-1:0]      held_head_q,
    input logic                              ctrl_ingest_pend_valid,
    input desc_t                             ctrl_ingest_pend_desc,
    input logic       [      TAG_W-1:0]      ctrl_ingest_pend_tag,
    input logic                              ctrl_ingest_budget_hold,
    input logic       [QUEUE_DEPTH-1:0][7:0] ctrl_ingest_pend_numbers,
    input logic       [QUEUE_DEPTH-1:0]      ctrl_ingest_pend_mask,
    input logic                              ingest_ctrl_take,
    input logic                              ingest_ctrl_err_misorder,
    input logic                              ingest_ctrl_err_short,
    input logic                              ingest_ctrl_err_notlast,
    input logic                              ingest_ctrl_err_amisorder,
    input logic                              ingest_ctrl_err_ashort,
    input logic                              ingest_ctrl_err_anotlast,
    input logic       [        TAG_W:0]      ctrl_ingest_soft_tail,
    input logic                              egress_ctrl_re_valid,
    input stat_beat_t                        egress_ctrl_re_stat,
    input logic                              egress_ctrl_alloc_done,
    input logic       [      TAG_W-1:0]      egress_ctrl_alloc_tag
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // APB
  apb_access_follows_setup :
  assert property (psel && !penable |=> psel && penable);

  apb_request_stable :
  assert property (psel && !penable |=> $stable(paddr) && $stable(pwrite) && $stable(pwdata));

  // Allocation control leaves reset one cycle after the synchronizer.
  apb_zero_wait :
  assert property (psel && penable && $past(rst_n) |-> pready);

  apb_error_on_write_access :
  assert property (pslverr |-> psel && penable && pwrite);

  // Checked outside the disable so that reset itself is covered.
  apb_not_ready_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !pready);

  // QUEUE
  queue_held_bound :
  assert property (held_count_q <= COUNT_W'(QUEUE_DEPTH));

  queue_pending_within_held :
  assert property (pend_count_q <= held_count_q);

  queue_pending_valid :
  assert property (ctrl_ingest_pend_valid == (pend_count_q != '0));

  queue_take_needs_pending :
  assert property (ingest_ctrl_take |-> pend_count_q != '0);

  queue_done_needs_started :
  assert property (egress_ctrl_alloc_done |-> held_count_q > pend_count_q);

  queue_done_in_order :
  assert property (egress_ctrl_alloc_done |-> egress_ctrl_alloc_tag == held_head_q);

  // PENDING NUMBERS
  pend_mask_is_count :
  assert property (ctrl_ingest_pend_mask == QUEUE_DEPTH'((17'd1 << pend_count_q) - 17'd1));

  pend_oldest_is_head :
  assert property (ctrl_ingest_pend_valid |-> ctrl_ingest_pend_numbers[0]
                   == ctrl_ingest_pend_desc.alloc_num);

  // A take moves every pending number one place toward the oldest, and
  // nothing else moves a pending number.
  for (genvar age = 0; age < QUEUE_DEPTH - 1; age++) begin : g_age
    pend_numbers_shift_on_take :
    assert property (ingest_ctrl_take && ctrl_ingest_pend_mask[age+1] |=> $past(
        ctrl_ingest_pend_numbers[age+1]
    ) == ctrl_ingest_pend_numbers[age]);

    pend_numbers_stay :
    assert property (!ingest_ctrl_take && ctrl_ingest_pend_mask[age] |=> $stable(
        ctrl_ingest_pend_numbers[age]
    ));
  end

  // BUDGET HOLD
  // Started unlimited allocations are tracked by tag from the take and the
  // completion ports, and the hold must follow them one cycle later.
  logic [QUEUE_DEPTH-1:0] unlimited_tags_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlimited_tags_q <= '0;
    end else begin
      for (int unsigned tag = 0; tag < QUEUE_DEPTH; tag++) begin
        if (ingest_ctrl_take && ctrl_ingest_pend_tag == TAG_W'(tag)) begin
          unlimited_tags_q[tag] <= ctrl_ingest_pend_desc.unlimited;
        end else if (egress_ctrl_alloc_done && egress_ctrl_alloc_tag == TAG_W'(tag)) begin
          unlimited_tags_q[tag] <= 1'b0;
        end
      end
    end
  end

  budget_hold_follows_started :
  assert property (ctrl_ingest_budget_hold == $past(|unlimited_tags_q));

  budget_hold_cover :
  cover property (ctrl_ingest_budget_hold ##1 !ctrl_ingest_budget_hold);

  // Checked outside the disable so that reset itself is covered.
  budget_hold_low_in_reset :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !ctrl_ingest_budget_hold);

  // INTERRUPT
  irq_follows_enabled_errors :
  assert property (irq == |(err_q & err_en_q));

  queue_full_cover :
  cover property (held_count_q == COUNT_W'(QUEUE_DEPTH));

  // ERROR KINDS
  // The queue count is rebuilt from the ports, from accepted pushes and
  // completed allocations, to tell a full queue from a bad field.
  logic               access;
  logic               push;
  logic [COUNT_W-1:0] pushed_q;

  assign access = psel && penable && pready;
  assign push   = access && pwrite && paddr == REG_PUSH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
    end else begin
      pushed_q <= pushed_q + COUNT_W'(push && !pslverr) - COUNT_W'(egress_ctrl_alloc_done);
    end
  end

  err_baddesc_cover :
  cover property (push && pslverr && pushed_q < COUNT_W'(QUEUE_DEPTH));

  err_qfull_cover :
  cover property (push && pslverr && pushed_q == COUNT_W'(QUEUE_DEPTH));

  err_misorder_cover :
  cover property (ingest_ctrl_err_misorder);

  err_short_cover :
  cover property (ingest_ctrl_err_short);

  err_notlast_cover :
  cover property (ingest_ctrl_err_notlast);

  // A PRIORI STREAM
  amisorder_sets_bit :
  assert property (ingest_ctrl_err_amisorder |=> err_q[ERR_AMISORDER]);

  ashort_sets_bit :
  assert property (ingest_ctrl_err_ashort |=> err_q[ERR_ASHORT]);

  anotlast_sets_bit :
  assert property (ingest_ctrl_err_anotlast |=> err_q[ERR_ANOTLAST]);

  // The soft ring moves only on an accepted push of a soft descriptor.
  soft_tail_moves_on_push :
  assert property (ctrl_ingest_soft_tail != $past(
      ctrl_ingest_soft_tail
  ) |-> $past(
      push && !pslverr
  ) && ctrl_ingest_soft_tail == $past(
      ctrl_ingest_soft_tail
  ) + 1'b1);

  err_amisorder_run_cover :
  cover property (ingest_ctrl_err_amisorder [* 3]);

  err_ashort_cover :
  cover property (ingest_ctrl_err_ashort);

  err_anotlast_cover :
  cover property (ingest_ctrl_err_anotlast);

  err_nlim_cover :
  cover property (egress_ctrl_re_valid && egress_ctrl_re_stat.nlim);

  err_poolwr_cover :
  cover property (access && pwrite && paddr == REG_POOL_MAX && pslverr);

  // Requests that meet
  err_set_and_clear_cover :
  cover property (access && pwrite && paddr == REG_ERR && ((pwdata[ERR_MISORDER] && ingest_ctrl_err_misorder)
      || (pwdata[ERR_SHORT] && ingest_ctrl_err_short) || (pwdata[ERR_NOTLAST] && ingest_ctrl_err_notlast)));

  push_and_done_cover :
  cover property (push && !pslverr && egress_ctrl_alloc_done);

endmodule

bind hsd_alloc_ctrl hsd_alloc_ctrl_chk u_alloc_ctrl_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .paddr                    (paddr),
    .psel                     (psel),
    .penable                  (penable),
    .pwrite                   (pwrite),
    .pwdata                   (pwdata),
    .pready                   (pready),
    .pslverr                  (pslverr),
    .irq                      (irq),
    .err_q                    (err_q),
    .err_en_q                 (err_en_q),
    .held_count_q             (held_count_q),
    .pend_count_q             (pend_count_q),
    .held_head_q              (held_head_q),
    .ctrl_ingest_pend_valid   (ctrl_ingest_pend_valid),
    .ctrl_ingest_pend_desc    (ctrl_ingest_pend_desc),
    .ctrl_ingest_pend_tag     (ctrl_ingest_pend_tag),
    .ctrl_ingest_budget_hold  (ctrl_ingest_budget_hold),
    .ctrl_ingest_pend_numbers (ctrl_ingest_pend_numbers),
    .ctrl_ingest_pend_mask    (ctrl_ingest_pend_mask),
    .ingest_ctrl_take         (ingest_ctrl_take),
    .ingest_ctrl_err_misorder (ingest_ctrl_err_misorder),
    .ingest_ctrl_err_short    (ingest_ctrl_err_short),
    .ingest_ctrl_err_notlast  (ingest_ctrl_err_notlast),
    .ingest_ctrl_err_amisorder(ingest_ctrl_err_amisorder),
    .ingest_ctrl_err_ashort   (ingest_ctrl_err_ashort),
    .ingest_ctrl_err_anotlast (ingest_ctrl_err_anotlast),
    .ctrl_ingest_soft_tail    (ctrl_ingest_soft_tail),
    .egress_ctrl_re_valid     (egress_ctrl_re_valid),
    .egress_ctrl_re_stat      (egress_ctrl_re_stat),
    .egress_ctrl_alloc_done   (egress_ctrl_alloc_done),
    .egress_ctrl_alloc_tag    (egress_ctrl_alloc_tag)
);
