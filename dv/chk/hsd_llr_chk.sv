// Assertions on the completion arbiter and the LLR records.
module hsd_llr_chk
  import hsd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [NUM_ENGINES-1:0] engine_llr_valid,
    input age_t      [NUM_ENGINES-1:0] engine_llr_age,
    input logic      [NUM_ENGINES-1:0] llr_engine_grant,
    input eng_done_t [NUM_ENGINES-1:0] engine_llr_done,
    input logic                        dispatch_llr_erase_valid,
    input logic                        llr_dispatch_erase_ready,
    input re_tag_t                     dispatch_llr_erase_tag,
    input logic                        llr_apr_rd_en,
    input logic      [     SLOT_W-1:0] llr_apr_rd_slot,
    input logic                        apr_llr_rd_valid,
    input logic                        apr_llr_rd_retry,
    input logic                        record_ready,
    input logic                        record_extrinsic,
    input logic                        llr_rob_valid,
    input rob_rec_t                    llr_rob_rec,
    input logic                        llr_dispatch_credit_valid
);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // Every offer ahead of a waiting one is older, and every RE in flight holds
  // a reorder slot, so fewer than ROB_SLOTS grants go before it.
  localparam int unsigned MAX_WAIT = 2 * ROB_SLOTS;
  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 2);

  logic [NUM_ENGINES:0] request;
  logic [NUM_ENGINES:0] grant;
  logic [NUM_ENGINES:0] taken_q;  // granted in the cycle before
  logic [NUM_ENGINES:0][WAIT_W-1:0] wait_q;

  assign request = {dispatch_llr_erase_valid, engine_llr_valid};
  assign grant   = {llr_dispatch_erase_ready, llr_engine_grant};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
      wait_q  <= '0;
    end else begin
      taken_q <= grant;
      for (int req = 0; req <= int'(NUM_ENGINES); req++) begin
        if (request[req] && !grant[req]) begin
          if (wait_q[req] <= WAIT_W'(MAX_WAIT)) wait_q[req] <= wait_q[req] + WAIT_W'(1);
        end else begin
          wait_q[req] <= '0;
        end
      end
    end
  end

  // ARBITER
  a_one_grant :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) $onehot0(grant))
  else fail("a_one_grant");

  a_grant_requested :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) (grant & ~request) == '0)
  else fail("a_grant_requested");

  a_grant_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) grant != '0 |=> grant == '0)
  else fail("a_grant_spacing");

  for (genvar req = 0; req <= NUM_ENGINES; req++) begin : g_req
    a_request_held :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
        request[req] && !grant[req] |=> request[req])
    else fail("a_request_held");

    a_request_served :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
        wait_q[req] <= WAIT_W'(MAX_WAIT))
    else fail("a_request_served");
  end

  a_erase_stable :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      dispatch_llr_erase_valid && !llr_dispatch_erase_ready |=> $stable(
      dispatch_llr_erase_tag
  ))
  else fail("a_erase_stable");

  // RECORDS
  a_record_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) llr_rob_valid |=> !llr_rob_valid)
  else fail("a_record_spacing");

  a_record_bytes :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      llr_rob_valid |-> llr_rob_rec.nbytes inside {[6'd2 : 6'd32]})
  else fail("a_record_bytes");

  for (genvar byte_index = 0; byte_index < MAX_BITS; byte_index++) begin : g_byte
    a_no_minus_128 :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
        llr_rob_valid |-> llr_rob_rec.llr[byte_index*LLR_W+:LLR_W] != 8'h80)
    else fail("a_no_minus_128");
  end

  // Every LLR that is not extrinsic carries the sign of its hard bit, and an
  // erased RE leaves zeros. Hard bits past the RE's count are zero.
  logic record_extrinsic_q;

  always_ff @(posedge clk) begin
    if (record_ready) begin
      record_extrinsic_q <= record_extrinsic;
    end
  end

  function automatic logic signs_follow_hard(input rob_rec_t rec);
    signs_follow_hard = 1'b1;
    for (int b = 0; b < MAX_BITS; b++) begin
      if (6'(b) < rec.nbytes && rec.llr[b*LLR_W+:LLR_W] != '0
          && rec.llr[b*LLR_W+LLR_W-1] != rec.stat.hard[b]) begin
        signs_follow_hard = 1'b0;
      end
    end
  endfunction

  function automatic logic hard_in_count(input rob_rec_t rec);
    hard_in_count = 1'b1;
    for (int b = 0; b < MAX_BITS; b++) begin
      if (6'(b) >= rec.nbytes && rec.stat.hard[b]) hard_in_count = 1'b0;
    end
  endfunction

  a_sign_follows_hard :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      llr_rob_valid && !record_extrinsic_q |-> signs_follow_hard(llr_rob_rec))
  else fail("a_sign_follows_hard");

  a_erased_zeros :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      llr_rob_valid && llr_rob_rec.stat.erased |->
      llr_rob_rec.llr == '0 && llr_rob_rec.stat.hard == '0 && !llr_rob_rec.stat.zapr)
  else fail("a_erased_zeros");

  a_hard_in_count :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      llr_rob_valid |-> hard_in_count(llr_rob_rec))
  else fail("a_hard_in_count");

  // A PRIORI READS
  // A retried read is repeated at once for the same slot, so an answer that
  // retries the repeated read as well is caught here too.
  a_apr_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      llr_apr_rd_en |=> apr_llr_rd_valid != apr_llr_rd_retry)
  else fail("a_apr_answered");

  a_apr_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      apr_llr_rd_valid || apr_llr_rd_retry |-> $past(llr_apr_rd_en))
  else fail("a_apr_asked");

  a_apr_repeated :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      apr_llr_rd_retry |-> llr_apr_rd_en && llr_apr_rd_slot == $past(llr_apr_rd_slot))
  else fail("a_apr_repeated");

  // The credit of a completion follows the cycle in which its record arrives
  a_erased_no_credit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      taken_q[NUM_ENGINES] |=> !llr_dispatch_credit_valid)
  else fail("a_erased_no_credit");

  a_completion_credit :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      taken_q[NUM_ENGINES-1:0] != '0 |=> llr_dispatch_credit_valid)
  else fail("a_completion_credit");

  // COVER POINTS
  // A completion taken with a bit whose counter-hypothesis was never reached
  function automatic logic unreached(input eng_done_t done);
    int unsigned bits;
    bits = int'(done.tag.cfg.layers) * int'(done.tag.cfg.qm);
    unreached = 1'b0;
    for (int b = 0; b < MAX_BITS; b++) begin
      if (b < bits && done.lam[b] == DMAX) unreached = 1'b1;
    end
  endfunction

  // A searched record with a zero LLR, an exact tie
  function automatic logic zero_llr(input rob_rec_t rec);
    zero_llr = 1'b0;
    for (int b = 0; b < MAX_BITS; b++) begin
      if (6'(b) < rec.nbytes && rec.llr[b*LLR_W+:LLR_W] == '0) zero_llr = 1'b1;
    end
  endfunction

  logic [NUM_ENGINES-1:0] taken_unreached;

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_unreached
    assign taken_unreached[engine] = taken_q[engine] && unreached(engine_llr_done[engine]);
  end

  c_completions_meet :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) $countones(engine_llr_valid) > 1);

  // A grant that goes past a lower requester with a younger offer
  logic [NUM_ENGINES:0] request_q;
  age_t [NUM_ENGINES:0] age_q;
  logic age_over_index;

  always_ff @(posedge clk) begin
    request_q <= request;
    age_q <= {dispatch_llr_erase_tag.seq[AGE_W-1:0], engine_llr_age};
  end

  always_comb begin
    age_over_index = 1'b0;
    for (int req = 0; req <= int'(NUM_ENGINES); req++) begin
      for (int lower = 0; lower < req; lower++) begin
        if (grant[req] && request_q[lower] && age_older(age_q[req], age_q[lower])) begin
          age_over_index = 1'b1;
        end
      end
    end
  end

  c_age_over_index :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) age_over_index);

  c_erase_meets_completion :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      dispatch_llr_erase_valid && engine_llr_valid != '0);

  c_counter_never_reached :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) taken_unreached != '0);

  c_searched_zero_llr :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      llr_rob_valid && !llr_rob_rec.stat.erased && zero_llr(llr_rob_rec));

  c_apr_retried :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) apr_llr_rd_retry);

  c_extrinsic_sign_differs :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      llr_rob_valid && record_extrinsic_q && !signs_follow_hard(llr_rob_rec));

  c_zapr_record :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) llr_rob_valid && llr_rob_rec.stat.zapr);

  c_erased_record :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) llr_rob_valid && llr_rob_rec.stat.erased);

endmodule

bind hsd_llr hsd_llr_chk u_hsd_llr_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .engine_llr_valid         (engine_llr_valid),
    .engine_llr_age           (engine_llr_age),
    .llr_engine_grant         (llr_engine_grant),
    .engine_llr_done          (engine_llr_done),
    .dispatch_llr_erase_valid (dispatch_llr_erase_valid),
    .llr_dispatch_erase_ready (llr_dispatch_erase_ready),
    .dispatch_llr_erase_tag   (dispatch_llr_erase_tag),
    .llr_apr_rd_en            (llr_apr_rd_en),
    .llr_apr_rd_slot          (llr_apr_rd_slot),
    .apr_llr_rd_valid         (apr_llr_rd_valid),
    .apr_llr_rd_retry         (apr_llr_rd_retry),
    .record_ready             (record_ready),
    .record_extrinsic         (half_meta_q5.extrinsic),
    .llr_rob_valid            (llr_rob_valid),
    .llr_rob_rec              (llr_rob_rec),
    .llr_dispatch_credit_valid(llr_dispatch_credit_valid)
);
