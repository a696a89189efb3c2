// Two-port RAM wrapper, one write and one read port, one-cycle read.
module hsd_ram_1r1w #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned TILE_W = 64;
  localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;
  localparam int unsigned PAD_W = TILES * TILE_W;

`ifdef HSD_ASAP7_MACROS
  localparam bit USE_MACRO = (BITS > 4096) && (DEPTH <= 64);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    logic [PAD_W-1:0] wdata_pad;
    // The padding columns of the last tile are read and dropped.
    /* verilator lint_off UNUSEDSIGNAL */
    logic [PAD_W-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [5:0] waddr_pad;
    logic [5:0] raddr_pad;

    assign wdata_pad = PAD_W'(wdata);
    assign waddr_pad = 6'(waddr);
    assign raddr_pad = 6'(raddr);
    assign rdata = rdata_pad[WIDTH-1:0];

    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      fakeregfile_64x64 u_macro (
          .wclk     (clk),
          .wen_in   (we),
          .waddr_in (waddr_pad),
          .wdata_in (wdata_pad[tile*TILE_W+:TILE_W]),
          .wmask_in ({TILE_W{1'b1}}),
          .rclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr_pad),
          .rdata_out(rdata_pad[tile*TILE_W+:TILE_W])
      );
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    // An address past the last entry reads entry 0, so that every address
    // reads a defined value and a netlist can be proved equal to the RTL.
    logic [ADDR_W-1:0] read_entry;

    assign read_entry = (2 ** ADDR_W == DEPTH || raddr < ADDR_W'(DEPTH)) ? raddr : '0;

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[read_entry];
      end
    end
  end

endmodule
