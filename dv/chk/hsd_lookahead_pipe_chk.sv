// Rate and latency assertions for the look-ahead intake and chain.
module hsd_lookahead_pipe_chk #(
    parameter int unsigned LATENCY = 14
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  logic [7:0] age_q;  // cycles since reset, up to LATENCY

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (age_q < 8'(LATENCY)) begin
      age_q <= age_q + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1);

  // RATE
  one_re_every_second_cycle :
  assert property (in_valid |=> !in_valid);

  // LATENCY
  // A reset drops the pipeline, so an RE taken before it never leaves.
  out_exactly_latency_after_in :
  assert property (age_q == 8'(LATENCY) |-> out_valid == $past(in_valid, LATENCY));

  nothing_out_after_reset :
  assert property (age_q < 8'(LATENCY) |-> !out_valid);

  out_known :
  assert property (!$isunknown(out_valid));

endmodule

bind hsd_lookahead_pre hsd_lookahead_pipe_chk #(
    .LATENCY(hsd_lookahead_pkg::LA_PRE_LATENCY)
) u_pipe_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (frame_pre_valid),
    .out_valid(pre_frame_valid)
);

bind hsd_lookahead_chain hsd_lookahead_pipe_chk #(
    .LATENCY(hsd_lookahead_pkg::LA_CHAIN_LATENCY)
) u_pipe_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (frame_chain_valid),
    .out_valid(chain_frame_valid)
);
