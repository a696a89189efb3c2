// Reorder buffer of 512 slots in two single-port banks.
module hsd_rob
  import hsd_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  llr_rob_valid,
    input  rob_rec_t              llr_rob_rec,
    input  logic                  egress_rob_rd_en,
    input  logic     [SLOT_W-1:0] egress_rob_rd_slot,
    output logic                  rob_egress_rd_valid,
    output logic                  rob_egress_rd_retry,
    output rob_rec_t              rob_egress_rd_data,
    input  logic                  egress_rob_free,
    input  logic     [SLOT_W-1:0] egress_rob_free_slot
);

  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_DEPTH = ROB_SLOTS / NUM_BANKS;
  localparam int unsigned ADDR_W = SLOT_W - 1;
  localparam int unsigned LLR_BITS = MAX_BITS * LLR_W;
  localparam int unsigned STAT_ZERO_W = 31;  // zero bits above ZAPR
  localparam int unsigned STAT_USED_W = $bits(stat_beat_t) - STAT_ZERO_W;
  localparam int unsigned META_USED_W = 6 + 2 + STAT_USED_W;
  localparam int unsigned META_W = 128;  // padded to whole 64-bit macro columns

  // The zero bits of the status beat are not stored
  typedef struct packed {
    logic [5:0] nbytes;
    logic last_in_alloc;
    logic stat_en;
    logic [STAT_USED_W-1:0] stat;
  } rob_meta_t;

  // SLOT STATE
  logic [ROB_SLOTS-1:0] slot_valid_q;

  logic                 write_bank;
  logic [   ADDR_W-1:0] write_addr;
  logic                 read_bank;
  logic [   ADDR_W-1:0] read_addr;
  logic                 read_go;

  assign write_bank = llr_rob_rec.slot[0];
  assign write_addr = llr_rob_rec.slot[SLOT_W-1:1];
  assign read_bank = egress_rob_rd_slot[0];
  assign read_addr = egress_rob_rd_slot[SLOT_W-1:1];

  // A read meeting a write on its bank, or finding the slot empty, is retried
  assign read_go = egress_rob_rd_en && slot_valid_q[egress_rob_rd_slot]
                   && !(llr_rob_valid && (write_bank == read_bank));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
    end else begin
      for (int slot = 0; slot < ROB_SLOTS; slot++) begin
        if (llr_rob_valid && (llr_rob_rec.slot == SLOT_W'(slot))) begin
          slot_valid_q[slot] <= 1'b1;
        end else if (egress_rob_free && (egress_rob_free_slot == SLOT_W'(slot))) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  // READ RESPONSE
  logic              read_bank_q;
  logic [SLOT_W-1:0] read_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_egress_rd_valid <= 1'b0;
      rob_egress_rd_retry <= 1'b0;
    end else begin
      rob_egress_rd_valid <= read_go;
      rob_egress_rd_retry <= egress_rob_rd_en && !read_go;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      read_bank_q <= read_bank;
      read_slot_q <= egress_rob_rd_slot;
    end
  end

  // BANKS
  rob_meta_t                               write_meta;
  logic      [NUM_BANKS-1:0][LLR_BITS-1:0] bank_llr;
  logic      [NUM_BANKS-1:0][  META_W-1:0] bank_meta;
  rob_meta_t                               read_meta;

  assign write_meta.nbytes = llr_rob_rec.nbytes;
  assign write_meta.last_in_alloc = llr_rob_rec.last_in_alloc;
  assign write_meta.stat_en = llr_rob_rec.stat_en;
  assign write_meta.stat = llr_rob_rec.stat[STAT_USED_W-1:0];

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic              bank_write;
    logic              bank_read;
    logic [ADDR_W-1:0] bank_addr;

    assign bank_write = llr_rob_valid && (write_bank == 1'(bank));
    assign bank_read  = read_go && (read_bank == 1'(bank));
    assign bank_addr  = bank_write ? write_addr : read_addr;

    hsd_ram_sp #(
        .WIDTH(LLR_BITS),
        .DEPTH(BANK_DEPTH)
    ) u_llr_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(llr_rob_rec.llr),
        .rdata(bank_llr[bank])
    );

    hsd_ram_sp #(
        .WIDTH(META_W),
        .DEPTH(BANK_DEPTH)
    ) u_meta_ram (
        .clk  (clk),
        .en   (bank_write || bank_read),
        .we   (bank_write),
        .addr (bank_addr),
        .wdata(META_W'(write_meta)),
        .rdata(bank_meta[bank])
    );
  end

  // The pad columns of the status RAM are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [META_W-1:0] read_meta_word;
  /* verilator lint_on UNUSEDSIGNAL */

  assign read_meta_word = bank_meta[read_bank_q];
  assign read_meta = read_meta_word[META_USED_W-1:0];

  always_comb begin
    rob_egress_rd_data.slot = read_slot_q;
    rob_egress_rd_data.llr = bank_llr[read_bank_q];
    rob_egress_rd_data.nbytes = read_meta.nbytes;
    rob_egress_rd_data.last_in_alloc = read_meta.last_in_alloc;
    rob_egress_rd_data.stat_en = read_meta.stat_en;
    rob_egress_rd_data.stat = stat_beat_t'(read_meta.stat);
  end

endmodule
