// Oldest-first arbiter of the completions offered to the LLR unit.
module hsd_llr_arb #(
    parameter int unsigned NUM_REQ = 17,
    parameter int unsigned AGE_W   = 10
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [NUM_REQ-1:0]            req_arb_valid,
    input  logic [NUM_REQ-1:0][AGE_W-1:0] req_arb_age,
    output logic [NUM_REQ-1:0]            arb_req_grant
);

  logic [NUM_REQ-1:0][NUM_REQ-1:0] beats;  // beats[i][j]: offer i goes ahead of offer j
  logic [NUM_REQ-1:0] win;
  logic [NUM_REQ-1:0] win_q;
  logic win_valid_q;
  logic grant_q;  // a grant went out in this cycle

  // ALL AGAINST ALL
  // Offers half the age range apart are older than each other, so that case
  // is treated as a tie, which keeps beats antisymmetric and win one-hot.
  always_comb begin
    for (int i = 0; i < int'(NUM_REQ); i++) begin
      beats[i][i] = 1'b1;
    end
    for (int i = 0; i < int'(NUM_REQ); i++) begin
      for (int j = i + 1; j < int'(NUM_REQ); j++) begin
        logic [AGE_W-1:0] ahead;
        logic [AGE_W-1:0] behind;
        ahead = req_arb_age[i] - req_arb_age[j];
        behind = req_arb_age[j] - req_arb_age[i];
        beats[i][j] = ahead[AGE_W-1] || !behind[AGE_W-1];
        beats[j][i] = !beats[i][j];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < int'(NUM_REQ); i++) begin
      win[i] = req_arb_valid[i];
      for (int j = 0; j < int'(NUM_REQ); j++) begin
        if (req_arb_valid[j] && !beats[i][j]) begin
          win[i] = 1'b0;
        end
      end
    end
  end

  // WINNER AND GRANT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_q <= '0;
      win_valid_q <= 1'b0;
      grant_q <= 1'b0;
    end else begin
      win_q <= win;
      win_valid_q <= |win;
      grant_q <= win_valid_q && !grant_q;
    end
  end

  assign arb_req_grant = win_q & {NUM_REQ{!grant_q}};

endmodule
