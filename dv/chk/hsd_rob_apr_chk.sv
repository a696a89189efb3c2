// Assertions on the a priori RAM's writes and reads.
module hsd_rob_apr_chk
  import hsd_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    dispatch_apr_wr_en,
    input logic       [SLOT_W-1:0] dispatch_apr_wr_slot,
    input llr_bytes_t              dispatch_apr_wr_bytes,
    input logic                    llr_apr_rd_en,
    input logic       [SLOT_W-1:0] llr_apr_rd_slot,
    input logic                    apr_llr_rd_valid,
    input logic                    apr_llr_rd_retry,
    input llr_bytes_t              apr_llr_rd_bytes,
    input logic       [       1:0] bank_enable
);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  logic clash;

  assign clash = llr_apr_rd_en && dispatch_apr_wr_en
                 && (dispatch_apr_wr_slot[0] == llr_apr_rd_slot[0]);

  // WRITES
  // A retried read is served in the next cycle only if writes in
  // consecutive cycles go to different banks.
  a_writes_alternate :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) dispatch_apr_wr_en ##1 dispatch_apr_wr_en |-> dispatch_apr_wr_slot[0] != $past(
      dispatch_apr_wr_slot[0]
  ))
  else fail("a_writes_alternate");

  // READS
  a_one_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) !(apr_llr_rd_valid && apr_llr_rd_retry))
  else fail("a_one_answer");

  a_answer_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) apr_llr_rd_valid || apr_llr_rd_retry |-> $past(
      llr_apr_rd_en
  ))
  else fail("a_answer_asked");

  a_write_wins_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) clash |=> apr_llr_rd_retry)
  else fail("a_write_wins_bank");

  a_read_served :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) llr_apr_rd_en && !clash |=> apr_llr_rd_valid)
  else fail("a_read_served");

  // The write of the cycle after a clash is on the other bank, so the read
  // asked again is served.
  a_retry_served :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) apr_llr_rd_retry && llr_apr_rd_en && llr_apr_rd_slot == $past(
      llr_apr_rd_slot
  ) |=> apr_llr_rd_valid)
  else fail("a_retry_served");

  // A bank is enabled only for a write or a read on it, because every
  // access of a macro costs its power whether or not the data is used.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_enable
    a_bank_enable_asked :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
        rst_n
    ) !== 1'b1) bank_enable[bank] |-> (dispatch_apr_wr_en && dispatch_apr_wr_slot[0] == 1'(bank)) ||
        (llr_apr_rd_en && llr_apr_rd_slot[0] == 1'(bank)))
    else fail("a_bank_enable_asked");
  end

  // SHADOW ENTRIES
  llr_bytes_t entry_q[ROB_SLOTS];
  llr_bytes_t read_entry_q;

  always_ff @(posedge clk) begin
    if (dispatch_apr_wr_en) begin
      entry_q[dispatch_apr_wr_slot] <= dispatch_apr_wr_bytes;
    end
    read_entry_q <= entry_q[llr_apr_rd_slot];
  end

  a_read_data :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) apr_llr_rd_valid |-> apr_llr_rd_bytes == read_entry_q)
  else fail("a_read_data");

  // COVER POINTS
  c_read_retried :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) apr_llr_rd_retry);

  c_write_beside_read :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      llr_apr_rd_en && dispatch_apr_wr_en && !clash);

endmodule

bind hsd_rob_apr hsd_rob_apr_chk u_hsd_rob_apr_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .dispatch_apr_wr_en   (dispatch_apr_wr_en),
    .dispatch_apr_wr_slot (dispatch_apr_wr_slot),
    .dispatch_apr_wr_bytes(dispatch_apr_wr_bytes),
    .llr_apr_rd_en        (llr_apr_rd_en),
    .llr_apr_rd_slot      (llr_apr_rd_slot),
    .apr_llr_rd_valid     (apr_llr_rd_valid),
    .apr_llr_rd_retry     (apr_llr_rd_retry),
    .apr_llr_rd_bytes     (apr_llr_rd_bytes),
    .bank_enable          ({g_bank[1].u_apr_ram.en, g_bank[0].u_apr_ram.en})
);
