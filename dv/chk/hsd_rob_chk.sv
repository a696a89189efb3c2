// Assertions on reorder buffer writes, reads and frees.
module hsd_rob_chk
  import hsd_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 llr_rob_valid,
    input rob_rec_t                             llr_rob_rec,
    input logic                                 egress_rob_rd_en,
    input logic     [   SLOT_W-1:0]             egress_rob_rd_slot,
    input logic                                 rob_egress_rd_valid,
    input logic                                 rob_egress_rd_retry,
    input logic                                 egress_rob_free,
    input logic     [   SLOT_W-1:0]             egress_rob_free_slot,
    input logic     [ROB_SLOTS-1:0]             slot_valid_q,
    input rob_rec_t                             rob_egress_rd_data,
    input logic     [          1:0]             bank_write,
    input logic     [          1:0][SLOT_W-2:0] bank_addr
);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // SLOT STATE
  a_write_empty_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) llr_rob_valid |-> !slot_valid_q[llr_rob_rec.slot])
  else fail("a_write_empty_slot");

  a_free_valid_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) egress_rob_free |-> slot_valid_q[egress_rob_free_slot])
  else fail("a_free_valid_slot");

  a_write_free_apart :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) llr_rob_valid && egress_rob_free |-> llr_rob_rec.slot != egress_rob_free_slot)
  else fail("a_write_free_apart");

  // The status RAM leaves out the zero bits of the beat
  a_stat_zero :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) llr_rob_valid |-> llr_rob_rec.stat.zero == '0)
  else fail("a_stat_zero");

  // READS
  a_one_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) !(rob_egress_rd_valid && rob_egress_rd_retry))
  else fail("a_one_answer");

  a_read_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) egress_rob_rd_en |=> rob_egress_rd_valid || rob_egress_rd_retry)
  else fail("a_read_answered");

  a_read_valid_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) egress_rob_rd_en && !slot_valid_q[egress_rob_rd_slot] |=> rob_egress_rd_retry)
  else fail("a_read_valid_slot");

  a_write_wins_bank :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) egress_rob_rd_en && llr_rob_valid &&
      (llr_rob_rec.slot[0] == egress_rob_rd_slot[0]) |=> rob_egress_rd_retry)
  else fail("a_write_wins_bank");

  // SHADOW SLOTS
  // Owner bit and last record of every slot, kept from the ports alone
  logic     [ROB_SLOTS-1:0] held_q;
  rob_rec_t                 record_q      [ROB_SLOTS];
  logic                     read_held_q;
  rob_rec_t                 read_record_q;
  logic                     bank_clash;

  assign bank_clash = egress_rob_rd_en && llr_rob_valid
                      && (llr_rob_rec.slot[0] == egress_rob_rd_slot[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (egress_rob_free) begin
        held_q[egress_rob_free_slot] <= 1'b0;
      end
      if (llr_rob_valid) begin
        held_q[llr_rob_rec.slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (llr_rob_valid) begin
      record_q[llr_rob_rec.slot] <= llr_rob_rec;
    end
    read_held_q   <= held_q[egress_rob_rd_slot];
    read_record_q <= record_q[egress_rob_rd_slot];
  end

  // OWNERSHIP
  a_owner :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) slot_valid_q == held_q)
  else fail("a_owner");

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    a_no_overwrite :
    assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
        rst_n
    ) !== 1'b1) bank_write[bank] |-> llr_rob_valid &&
        llr_rob_rec.slot == {bank_addr[bank], 1'(bank)} && !held_q[{bank_addr[bank], 1'(bank)}])
    else fail("a_no_overwrite");
  end

  // ANSWERS
  a_answer_asked :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) rob_egress_rd_valid || rob_egress_rd_retry |-> $past(
      egress_rob_rd_en
  ))
  else fail("a_answer_asked");

  a_answer_slot :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) rob_egress_rd_valid |-> rob_egress_rd_data.slot == $past(
      egress_rob_rd_slot
  ))
  else fail("a_answer_slot");

  a_read_valid :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) rob_egress_rd_valid |-> read_held_q)
  else fail("a_read_valid");

  a_read_data :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) rob_egress_rd_valid |-> rob_egress_rd_data == read_record_q)
  else fail("a_read_data");

  a_read_served :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(
      rst_n
  ) !== 1'b1) egress_rob_rd_en && held_q[egress_rob_rd_slot] && !bank_clash |=> rob_egress_rd_valid)
  else fail("a_read_served");

  // COVER POINTS
  logic [SLOT_W:0] records_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records_held_q <= '0;
    end else begin
      records_held_q <= records_held_q + (SLOT_W + 1)'(llr_rob_valid) - (SLOT_W + 1)'(egress_rob_free);
    end
  end

  c_rob_full :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) records_held_q == (SLOT_W + 1)'(ROB_SLOTS));

  c_read_retried :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) rob_egress_rd_retry);

  c_write_and_free :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) llr_rob_valid && egress_rob_free);

endmodule

bind hsd_rob hsd_rob_chk u_hsd_rob_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .llr_rob_valid       (llr_rob_valid),
    .llr_rob_rec         (llr_rob_rec),
    .egress_rob_rd_en    (egress_rob_rd_en),
    .egress_rob_rd_slot  (egress_rob_rd_slot),
    .rob_egress_rd_valid (rob_egress_rd_valid),
    .rob_egress_rd_retry (rob_egress_rd_retry),
    .egress_rob_free     (egress_rob_free),
    .egress_rob_free_slot(egress_rob_free_slot),
    .slot_valid_q        (slot_valid_q),
    .rob_egress_rd_data  (rob_egress_rd_data),
    .bank_write          ({g_bank[1].bank_write, g_bank[0].bank_write}),
    .bank_addr           ({g_bank[1].bank_addr, g_bank[0].bank_addr})
);
