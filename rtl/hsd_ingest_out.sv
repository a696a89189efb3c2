// Two-entry buffer of released REs, whose room counts the read in flight.
module hsd_ingest_out
  import hsd_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   in_flight,  // a read whose RE arrives in the next cycle
    input  logic   push,
    input  rx_re_t push_re,
    output logic   room,       // a read may be issued
    output logic   valid,
    input  logic   ready,
    output rx_re_t re
);

  localparam int unsigned DEPTH = 2;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  rx_re_t               re_q    [DEPTH];
  logic                 head_q;
  logic   [COUNT_W-1:0] count_q;
  logic   [  COUNT_W:0] used;
  logic                 pop;

  assign pop  = valid && ready;
  assign used = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(in_flight) - (COUNT_W + 1)'(pop);
  assign room = used < (COUNT_W + 1)'(DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q  <= 1'b0;
      count_q <= '0;
    end else begin
      if (pop) begin
        head_q <= !head_q;
      end
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      re_q[head_q^count_q[0]] <= push_re;
    end
  end

  assign valid = count_q != '0;
  assign re = re_q[head_q];

endmodule
