// Fixed delay of values taken at most every second cycle, in a small register file.
module hsd_lookahead_delay #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DELAY  = 8,                           // cycles, at least 3
    localparam int unsigned DEPTH  = 1 << $clog2(DELAY / 2 + 2),
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data   // in_data of the value taken DELAY cycles before
);

  // At most DELAY / 2 + 1 values are in flight, so the depth keeps a read
  // off the entry being written.
  logic [DELAY-2:0] pending_q;
  logic [ADDR_W-1:0] wptr_q;
  logic [ADDR_W-1:0] rptr_q;
  logic read;

  assign read = pending_q[DELAY-2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      wptr_q <= '0;
      rptr_q <= '0;
    end else begin
      pending_q <= {pending_q[DELAY-3:0], in_valid};
      if (in_valid) begin
        wptr_q <= wptr_q + 1'b1;
      end
      if (read) begin
        rptr_q <= rptr_q + 1'b1;
      end
    end
  end

  hsd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (in_valid),
      .waddr(wptr_q),
      .wdata(in_data),
      .re   (read),
      .raddr(rptr_q),
      .rdata(out_data)
  );

endmodule
