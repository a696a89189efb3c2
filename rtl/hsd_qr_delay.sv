// Delay of a value taken every advancing cycle, as a circular buffer in a register file.
module hsd_qr_delay #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DELAY  = 16,             // advancing cycles, at least 2
    localparam int unsigned ADDR_W = $clog2(DELAY),
    localparam int unsigned DEPTH  = 1 << ADDR_W
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             adv,
    input  logic [WIDTH-1:0] in_data,
    output logic [WIDTH-1:0] out_data  // in_data of DELAY advancing cycles before
);

  // The read of each cycle fetches the entry written DELAY - 1 cycles
  // before, and its register adds the last cycle. The depth is at least
  // DELAY, which keeps the read off the entry being written.
  localparam logic [ADDR_W-1:0] BACK = ADDR_W'(DELAY - 1);

  logic [ADDR_W-1:0] wptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wptr_q <= '0;
    end else if (adv) begin
      wptr_q <= wptr_q + 1'b1;
    end
  end

  hsd_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .we   (adv),
      .waddr(wptr_q),
      .wdata(in_data),
      .re   (adv),
      .raddr(wptr_q - BACK),
      .rdata(out_data)
  );

endmodule
