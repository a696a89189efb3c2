// Formal harness of the completion arbiter at four requesters and 4-bit ages.
module hsd_llr_arb_formal #(
    parameter int unsigned NUM_REQ = 4,
    parameter int unsigned AGE_W   = 4
) (
    input logic                          clk,
    input logic [NUM_REQ-1:0]            req_arb_valid,
    input logic [NUM_REQ-1:0][AGE_W-1:0] req_arb_age
);

  localparam logic [AGE_W-1:0] AGE_HALF = AGE_W'(1) << (AGE_W - 1);

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic [NUM_REQ-1:0] arb_req_grant;

  hsd_llr_arb #(
      .NUM_REQ(NUM_REQ),
      .AGE_W  (AGE_W)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_arb_valid(req_arb_valid),
      .req_arb_age  (req_arb_age),
      .arb_req_grant(arb_req_grant)
  );

  // AGE ORDER
  function automatic logic older(input logic [AGE_W-1:0] age_a, input logic [AGE_W-1:0] age_b);
    logic [AGE_W-1:0] distance;
    distance = age_a - age_b;
    older = distance >= AGE_HALF;
  endfunction

  // An anchor is a valid offer that no valid offer is older than
  logic [NUM_REQ-1:0] oldest;
  logic [NUM_REQ-1:0] anchor;
  logic [NUM_REQ-1:0] tied;
  logic [NUM_REQ-1:0] wrapped;

  always_comb begin
    for (int req = 0; req < NUM_REQ; req++) begin
      oldest[req]  = req_arb_valid[req];
      anchor[req]  = req_arb_valid[req];
      tied[req]    = 1'b0;
      wrapped[req] = 1'b0;
      for (int other = 0; other < NUM_REQ; other++) begin
        if (other != req && req_arb_valid[other]) begin
          if (older(req_arb_age[other], req_arb_age[req])) begin
            oldest[req] = 1'b0;
            anchor[req] = 1'b0;
          end
          if (req_arb_age[other] == req_arb_age[req]) begin
            tied[req] = 1'b1;
            if (other < req) oldest[req] = 1'b0;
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

  // HISTORY
  logic [NUM_REQ-1:0]            valid_q = '0;
  logic [NUM_REQ-1:0][AGE_W-1:0] age_q = '0;
  logic [NUM_REQ-1:0]            grant_q = '0;
  logic [NUM_REQ-1:0]            grant_qq = '0;
  logic [NUM_REQ-1:0]            oldest_q = '0;
  logic [NUM_REQ-1:0]            oldest_qq = '0;
  logic [NUM_REQ-1:0]            tied_q = '0;
  logic [NUM_REQ-1:0]            wrapped_q = '0;

  always_ff @(posedge clk) begin
    valid_q   <= req_arb_valid;
    age_q     <= req_arb_age;
    grant_q   <= arb_req_grant;
    grant_qq  <= grant_q;
    oldest_q  <= oldest;
    oldest_qq <= oldest_q;
    tied_q    <= tied;
    wrapped_q <= wrapped;
  end

  // ENVIRONMENT
  // The requesters share the reset, an offer stays until it is granted and
  // only ages, and the valid ages span less than half the age range.
  always_comb begin
    if (!rst_n) begin
      assume (req_arb_valid == '0);
    end else begin
      assume (req_arb_valid == '0 || anchor != '0);
      for (int req = 0; req < NUM_REQ; req++) begin
        assume (!(valid_q[req] && !grant_q[req]) || req_arb_valid[req]);
        assume (!(valid_q[req] && !grant_q[req]) || !older(age_q[req], req_arb_age[req]));
      end
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_grant_one_hot : assert ((arb_req_grant & (arb_req_grant - NUM_REQ'(1))) == '0);
      a_grant_valid : assert ((arb_req_grant & ~req_arb_valid) == '0);
      a_grant_spacing : assert (grant_q == '0 || arb_req_grant == '0);
      a_grant_oldest : assert (arb_req_grant == '0 || arb_req_grant == oldest_q);
      a_grant_after_idle : assert (grant_q != '0 || valid_q == '0 || arb_req_grant != '0);
      a_oldest_served :
      assert (((oldest_qq & ~grant_qq & oldest_q) & ~(grant_q | arb_req_grant)) == '0);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_tie_granted : cover ((arb_req_grant & tied_q) != '0);
      c_wrap_granted : cover ((arb_req_grant & wrapped_q) != '0);
      c_oldest_overtaken :
      cover ((oldest_q & ~grant_q & req_arb_valid & ~oldest) != '0 && grant_q != '0);
      c_full_wait :
      cover ((oldest_qq & ~grant_qq & oldest_q & arb_req_grant) != '0 && grant_qq != '0);
      c_all_offers : cover (req_arb_valid == '1 && arb_req_grant != '0);
    end
  end

endmodule
