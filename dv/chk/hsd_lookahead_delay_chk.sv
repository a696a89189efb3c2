// Occupancy assertions for the look-ahead delay buffers.
module hsd_lookahead_delay_chk #(
    parameter int unsigned DELAY = 8,
    parameter int unsigned DEPTH = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [DELAY-2:0] pending_q
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // RATE
  one_value_every_second_cycle :
  assert property (in_valid |=> !in_valid);

  // OCCUPANCY
  // Every pending read holds one entry, so a write finds a free one.
  write_finds_a_free_entry :
  assert property (in_valid |-> $countones(pending_q) < DEPTH);

endmodule

bind hsd_lookahead_delay hsd_lookahead_delay_chk #(
    .DELAY(DELAY),
    .DEPTH(DEPTH)
) u_delay_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .pending_q(pending_q)
);
