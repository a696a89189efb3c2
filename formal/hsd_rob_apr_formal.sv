// Formal harness of the a priori RAM with one tracked slot.
module hsd_rob_apr_formal
  import hsd_pkg::*;
(
    input logic                    clk,
    input logic       [SLOT_W-1:0] pick_slot,
    input logic                    dispatch_apr_wr_en,
    input logic       [SLOT_W-1:0] dispatch_apr_wr_slot,
    input llr_bytes_t              dispatch_apr_wr_bytes,
    input logic                    llr_apr_rd_en,
    input logic       [SLOT_W-1:0] llr_apr_rd_slot
);

  localparam int unsigned ADDR_W = SLOT_W - 1;

  // RESET
  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  logic       apr_llr_rd_valid;
  logic       apr_llr_rd_retry;
  llr_bytes_t apr_llr_rd_bytes;

  hsd_rob_apr u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dispatch_apr_wr_en   (dispatch_apr_wr_en),
      .dispatch_apr_wr_slot (dispatch_apr_wr_slot),
      .dispatch_apr_wr_bytes(dispatch_apr_wr_bytes),
      .llr_apr_rd_en        (llr_apr_rd_en),
      .llr_apr_rd_slot      (llr_apr_rd_slot),
      .apr_llr_rd_valid     (apr_llr_rd_valid),
      .apr_llr_rd_retry     (apr_llr_rd_retry),
      .apr_llr_rd_bytes     (apr_llr_rd_bytes)
  );

  // ENVIRONMENT
  // The dispatcher reserves slots in order, at most one per cycle, so writes
  // in consecutive cycles go to consecutive slots. The LLR unit asks again
  // for the same slot in the cycle after a retry.
  logic             write_q;
  logic [SLOT_W-1:0] write_slot_q;
  logic             retry_q;
  logic [SLOT_W-1:0] read_slot_q;
  logic             read_q;

  always_ff @(posedge clk) begin
    write_q <= rst_n && dispatch_apr_wr_en;
    write_slot_q <= dispatch_apr_wr_slot;
    read_q <= rst_n && llr_apr_rd_en;
    read_slot_q <= llr_apr_rd_slot;
  end

  assign retry_q = apr_llr_rd_retry;

  always_comb begin
    if (rst_n) begin
      assume (!(write_q && dispatch_apr_wr_en) || dispatch_apr_wr_slot == write_slot_q + 1'b1);
      assume (!retry_q || (llr_apr_rd_en && llr_apr_rd_slot == read_slot_q));
    end
  end

  // TRACKED SLOT
  // The slot is picked in the reset cycle and then held.
  logic [SLOT_W-1:0] slot;
  logic written_q;
  llr_bytes_t entry_q;
  logic write_hit;
  logic read_hit;
  logic clash;

  assign write_hit = dispatch_apr_wr_en && dispatch_apr_wr_slot == slot;
  assign read_hit = llr_apr_rd_en && llr_apr_rd_slot == slot;
  assign clash = llr_apr_rd_en && dispatch_apr_wr_en
                 && dispatch_apr_wr_slot[0] == llr_apr_rd_slot[0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot <= pick_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else if (write_hit) begin
      written_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_hit) begin
      entry_q <= dispatch_apr_wr_bytes;
    end
  end

  // Stored word of the tracked slot
  logic [ADDR_W-1:0] slot_addr;
  llr_bytes_t stored;

  assign slot_addr = slot[SLOT_W-1:1];
  assign stored = slot[0] ? u_dut.g_bank[1].u_apr_ram.g_model.mem[slot_addr]
                          : u_dut.g_bank[0].u_apr_ram.g_model.mem[slot_addr];

  // Requests of the previous cycle
  logic read_hit_q;
  logic written_at_read_q;
  logic clash_q;
  logic retried_q;

  always_ff @(posedge clk) begin
    retried_q <= rst_n && apr_llr_rd_retry;
    read_hit_q <= rst_n && read_hit;
    written_at_read_q <= written_q || write_hit;
    clash_q <= rst_n && clash;
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      a_answer_asked : assert (!(apr_llr_rd_valid || apr_llr_rd_retry) || read_q);
      a_one_answer : assert (!(apr_llr_rd_valid && apr_llr_rd_retry));
      a_write_wins_bank : assert (!(read_q && clash_q) || apr_llr_rd_retry);
      a_read_served : assert (!(read_q && !clash_q) || apr_llr_rd_valid);
      a_retry_served : assert (!(retried_q && read_q) || apr_llr_rd_valid);
      a_read_data : assert (!(apr_llr_rd_valid && read_hit_q && written_at_read_q)
                            || apr_llr_rd_bytes == entry_q);
    end
  end

  // The induction needs the stored word of the tracked slot
  always_comb begin
    if (rst_n) begin
      h_word_kept : assert (!written_q || stored == entry_q);
    end
  end

  // REACHABILITY
  always_comb begin
    if (rst_n) begin
      c_read_served : cover (apr_llr_rd_valid && read_hit_q && written_at_read_q);
      c_retry_served : cover (apr_llr_rd_valid && read_hit_q && retried_q);
      c_write_beside_read : cover (read_hit && dispatch_apr_wr_en && !clash && written_q);
    end
  end

endmodule
