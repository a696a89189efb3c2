// Behaviour of the 256 x 256 single-port memory macro for gate-level simulation.
module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  hsd_ram_sp #(
      .WIDTH(256),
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
