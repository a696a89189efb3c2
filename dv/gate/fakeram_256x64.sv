// Behaviour of the 256 x 64 single-port memory macro for gate-level simulation.
module fakeram_256x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  hsd_ram_sp #(
      .WIDTH(64),
      .DEPTH(256)
  ) u_ram (
      .clk  (clk),
      .en   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
