// Single-port RAM wrapper with a one-cycle read.
module hsd_ram_sp #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned BITS = WIDTH * DEPTH;
  localparam int unsigned TILE_W = (WIDTH % 256 == 0) ? 256 : 64;
  localparam int unsigned TILES = (WIDTH + TILE_W - 1) / TILE_W;

`ifdef HSD_ASAP7_MACROS
  localparam bit USE_MACRO = (BITS > 4096) && (DEPTH == 256) && (WIDTH % 64 == 0);
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
    for (genvar tile = 0; tile < TILES; tile++) begin : g_tile
      if (TILE_W == 256) begin : g_256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[tile*TILE_W+:TILE_W]),
            .rd_out (rdata[tile*TILE_W+:TILE_W])
        );
      end else begin : g_64
        fakeram_256x64 u_macro (
            .clk    (clk),
            .ce_in  (en),
            .we_in  (we),
            .addr_in(addr),
            .wd_in  (wdata[tile*TILE_W+:TILE_W]),
            .rd_out (rdata[tile*TILE_W+:TILE_W])
        );
      end
    end
  end else begin : g_model
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
