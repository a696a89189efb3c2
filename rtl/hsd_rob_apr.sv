// A priori bytes of every reorder slot in two single-port banks.
module hsd_rob_apr
  import hsd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    dispatch_apr_wr_en,
    input  logic       [SLOT_W-1:0] dispatch_apr_wr_slot,
    input  llr_bytes_t              dispatch_apr_wr_bytes,
    input  logic                    llr_apr_rd_en,
    input  logic       [SLOT_W-1:0] llr_apr_rd_slot,
    output logic                    apr_llr_rd_valid,
    output logic                    apr_llr_rd_retry,
    output llr_bytes_t              apr_llr_rd_bytes
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = ROB_SLOTS / NUM_BANKS;
  localparam int unsigned ADDR_W = SLOT_W - 1;
  localparam int unsigned APR_W = $bits(llr_bytes_t);

  // BANK SELECT
  logic              write_bank;
  logic [ADDR_W-1:0] write_addr;
  logic              read_bank;
  logic [ADDR_W-1:0] read_addr;
  logic              read_go;

  assign write_bank = dispatch_apr_wr_slot[0];
  assign write_addr = dispatch_apr_wr_slot[SLOT_W-1:1];
  assign read_bank  = llr_apr_rd_slot[0];
  assign read_addr  = llr_apr_rd_slot[SLOT_W-1:1];

  // The write goes ahead of a read on its bank, and the read is retried in
  // the next cycle. Slots are reserved in order and at most one per cycle,
  // so a write in that cycle is on the other bank.
  assign read_go    = llr_apr_rd_en && !(dispatch_apr_wr_en && (write_bank == read_bank));

  // READ RESPONSE
  logic read_bank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apr_llr_rd_valid <= 1'b0;
      apr_llr_rd_retry <= 1'b0;
    end else begin
      apr_llr_rd_valid <= read_go;
      apr_llr_rd_retry <= llr_apr_rd_en && !read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_bank_q <= read_bank;
    end
  end

  // BANKS
  logic [NUM_BANKS-1:0][APR_W-1:0] bank_bytes;

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic              bank_write;
    logic              bank_read;
    logic [ADDR_W-1:0] bank_addr;

    assign bank_write = dispatch_apr_wr_en && (write_bank == 1'(bank));
    assign bank_read  = read_go && (read_bank == 1'(bank));
    assign bank_addr  = bank_write ? write_addr : read_addr;

    hsd_ram_sp #(
        .WIDTH(APR_W),
        .DEPTH(BANK_DEPTH)
    ) u_apr_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(dispatch_apr_wr_bytes),
        .rdata(bank_bytes[bank])
    );
  end

  assign apr_llr_rd_bytes = bank_bytes[read_bank_q];

endmodule
