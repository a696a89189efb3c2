// Assertions on the completion arbiter's offers and grants.
module hsd_llr_arb_chk #(
    parameter int unsigned NUM_REQ = 17,
    parameter int unsigned AGE_W   = 10
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [NUM_REQ-1:0]            req_arb_valid,
    input logic [NUM_REQ-1:0][AGE_W-1:0] req_arb_age,
    input logic [NUM_REQ-1:0]            arb_req_grant
);

  localparam logic [AGE_W-1:0] AGE_HALF = AGE_W'(1) << (AGE_W - 1);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // AGE ORDER
  function automatic logic older(input logic [AGE_W-1:0] age_a, input logic [AGE_W-1:0] age_b);
    logic [AGE_W-1:0] distance;
    distance = age_a - age_b;
    older = distance >= AGE_HALF;
  endfunction

  // An anchor is a valid offer that no valid offer is older than. The valid
  // ages span less than half the range exactly when there is one.
  logic [NUM_REQ-1:0] oldest;
  logic [NUM_REQ-1:0] anchor;
  logic [NUM_REQ-1:0] wrapped;  // older than a valid offer of a lower age value

  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) begin
      oldest[req]  = req_arb_valid[req];
      anchor[req]  = req_arb_valid[req];
      wrapped[req] = 1'b0;
      for (int other = 0; other < NUM_REQ; other++) begin
        if (other != req && req_arb_valid[other]) begin
          if (older(req_arb_age[other], req_arb_age[req])) begin
            oldest[req] = 1'b0;
            anchor[req] = 1'b0;
          end
          if (other < req && req_arb_age[other] == req_arb_age[req]) begin
            oldest[req] = 1'b0;
          end
          if (req_arb_age[req] > req_arb_age[other] && older(
                  req_arb_age[req], req_arb_age[other]
              )) begin
            wrapped[req] = 1'b1;
          end
        end
      end
    end
  end

  // OFFERS
  // From the second cycle of reset, because a flop starts from a random
  // state and clears only at the first edge that samples the reset.
  a_no_offer_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      rst_n === 1'b0 ##1 rst_n === 1'b0 |-> req_arb_valid == '0)
  else fail("a_no_offer_in_reset");

  a_offer_span :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) req_arb_valid == '0 || anchor != '0)
  else fail("a_offer_span");

  for (genvar req = 0; req < NUM_REQ; req++) begin : g_offer
    a_offer_held :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
        rst_n
    ) !== 1'b1) req_arb_valid[req] && !arb_req_grant[req] |=> req_arb_valid[req])
    else fail("a_offer_held");

    a_offer_ages :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
        rst_n
    ) !== 1'b1) req_arb_valid[req] && !arb_req_grant[req] |=> !older(
        $past(req_arb_age[req]), req_arb_age[req]
    ))
    else fail("a_offer_ages");
  end

  // GRANTS
  a_grant_one_hot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) $onehot0(
      arb_req_grant
  ))
  else fail("a_grant_one_hot");

  a_grant_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) (arb_req_grant & ~req_arb_valid) == '0)
  else fail("a_grant_valid");

  a_grant_spacing :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) arb_req_grant != '0 |=> arb_req_grant == '0)
  else fail("a_grant_spacing");

  a_grant_oldest :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) arb_req_grant != '0 |-> arb_req_grant == $past(
      oldest
  ))
  else fail("a_grant_oldest");

  a_grant_after_idle :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) arb_req_grant == '0 && req_arb_valid != '0 |=> arb_req_grant != '0)
  else fail("a_grant_after_idle");

  // An offer that an older one overtakes in the cycle after a grant waits
  // for it, so the bound holds for an offer that stays the oldest.
  for (genvar req = 0; req < NUM_REQ; req++) begin : g_served
    a_oldest_served :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
        rst_n
    ) !== 1'b1) oldest[req] && $past(
        oldest[req] && !arb_req_grant[req]
    ) |-> ##[0:1] arb_req_grant[req])
    else fail("a_oldest_served");
  end

  // COVER POINTS
  logic [NUM_REQ-1:0] oldest_q;
  logic [NUM_REQ-1:0] oldest_qq;
  logic [NUM_REQ-1:0] grant_q;
  logic [NUM_REQ-1:0] grant_qq;
  logic [NUM_REQ-1:0] wrapped_q;

  always_ff @(posedge clk) begin
    oldest_q  <= oldest;
    oldest_qq <= oldest_q;
    grant_q   <= arb_req_grant;
    grant_qq  <= grant_q;
    wrapped_q <= wrapped;
  end

  c_wrap_granted :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) (arb_req_grant & wrapped_q) != '0);

  c_oldest_overtaken :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_q != '0 && (oldest_q & ~grant_q & req_arb_valid & ~oldest) != '0);

  c_full_wait :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      grant_qq != '0 && (oldest_qq & ~grant_qq & oldest_q & arb_req_grant) != '0);

endmodule

bind hsd_llr_arb hsd_llr_arb_chk #(
    .NUM_REQ(NUM_REQ),
    .AGE_W  (AGE_W)
) u_hsd_llr_arb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_arb_valid(req_arb_valid),
    .req_arb_age  (req_arb_age),
    .arb_req_grant(arb_req_grant)
);
