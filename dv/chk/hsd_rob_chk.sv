// Assertions on reorder buffer writes, reads and frees.
module hsd_rob_chk
  import hsd_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     llr_rob_valid,
    input rob_rec_t                 llr_rob_rec,
    input logic                     egress_rob_rd_en,
    input logic     [   SLOT_W-1:0] egress_rob_rd_slot,
    input logic                     rob_egress_rd_valid,
    input logic                     rob_egress_rd_retry,
    input logic                     egress_rob_free,
    input logic     [   SLOT_W-1:0] egress_rob_free_slot,
    input logic     [ROB_SLOTS-1:0] slot_valid_q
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
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_rob_valid |-> !slot_valid_q[llr_rob_rec.slot])
  else fail("a_write_empty_slot");

  a_free_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_rob_free |-> slot_valid_q[egress_rob_free_slot])
  else fail("a_free_valid_slot");

  a_write_free_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_rob_valid && egress_rob_free |-> llr_rob_rec.slot != egress_rob_free_slot)
  else fail("a_write_free_apart");

  // READS
  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rob_egress_rd_valid && rob_egress_rd_retry))
  else fail("a_one_answer");

  a_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_rob_rd_en |=> rob_egress_rd_valid || rob_egress_rd_retry)
  else fail("a_read_answered");

  a_read_valid_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_rob_rd_en && !slot_valid_q[egress_rob_rd_slot] |=> rob_egress_rd_retry)
  else fail("a_read_valid_slot");

  a_write_wins_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      egress_rob_rd_en && llr_rob_valid && (llr_rob_rec.slot[0] == egress_rob_rd_slot[0])
      |=> rob_egress_rd_retry)
  else fail("a_write_wins_bank");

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
    .slot_valid_q        (slot_valid_q)
);
