// Assertions on the egress streams, reads and slot order.
module hsd_egress_chk
  import hsd_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              egress_rob_rd_en,
    input logic              rob_egress_rd_valid,
    input logic              rob_egress_rd_retry,
    input logic              egress_rob_free,
    input logic [SLOT_W-1:0] egress_rob_free_slot,
    input logic              m_axis_llr_tvalid,
    input logic              m_axis_llr_tready,
    input logic [     127:0] m_axis_llr_tdata,
    input logic [      15:0] m_axis_llr_tkeep,
    input logic              m_axis_llr_tlast,
    input logic [ TAG_W-1:0] m_axis_llr_tuser,
    input logic              m_axis_stat_tvalid,
    input logic              m_axis_stat_tready,
    input logic [STAT_W-1:0] m_axis_stat_tdata,
    input logic              m_axis_stat_tlast,
    input logic              egress_ingest_stall,
    input logic [       2:0] rec_count_q,
    input logic [       4:0] leave_count_q,
    input logic [       5:0] stage_count_q,
    input logic              emit
);

  // Failed assertions, read by the unit testbench
  int unsigned failures;

  initial failures = 0;

  function automatic void fail(string name);
    failures++;
    $error("%m: %s failed", name);
  endfunction

  // LLR STREAM
  a_llr_valid_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      m_axis_llr_tvalid && !m_axis_llr_tready |=> m_axis_llr_tvalid)
  else fail("a_llr_valid_held");

  a_llr_data_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      m_axis_llr_tvalid && !m_axis_llr_tready
      |=> $stable(
      {m_axis_llr_tdata, m_axis_llr_tkeep, m_axis_llr_tlast, m_axis_llr_tuser}
  ))
  else fail("a_llr_data_held");

  a_keep_contiguous :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      m_axis_llr_tvalid |-> (m_axis_llr_tkeep != '0)
                            && ((m_axis_llr_tkeep & (m_axis_llr_tkeep + 16'd1)) == '0))
  else fail("a_keep_contiguous");

  // STATUS STREAM
  a_stat_valid_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      m_axis_stat_tvalid && !m_axis_stat_tready |=> m_axis_stat_tvalid)
  else fail("a_stat_valid_held");

  a_stat_data_held :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      m_axis_stat_tvalid && !m_axis_stat_tready
      |=> $stable(
      {m_axis_stat_tdata, m_axis_stat_tlast}
  ))
  else fail("a_stat_data_held");

  // REORDER BUFFER READS
  a_read_answered :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      egress_rob_rd_en |=> rob_egress_rd_valid != rob_egress_rd_retry)
  else fail("a_read_answered");

  a_no_unasked_answer :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      !egress_rob_rd_en |=> !rob_egress_rd_valid && !rob_egress_rd_retry)
  else fail("a_no_unasked_answer");

  a_record_fifo_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) rec_count_q <= 3'd4)
  else fail("a_record_fifo_bound");

  a_leave_fifo_bound :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1) leave_count_q <= 5'd16)
  else fail("a_leave_fifo_bound");

  // PARTIAL BEAT HOLD
  // Counts the cycles in a row that a partial beat stays staged while the LLR
  // sink could take a beat. The 16th such cycle must send it.
  logic [4:0] partial_run_q;
  logic       partial_waits;

  assign partial_waits = (stage_count_q != '0) && (stage_count_q < 6'd16) && !emit
                         && (!m_axis_llr_tvalid || m_axis_llr_tready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_run_q <= '0;
    end else if (!partial_waits) begin
      partial_run_q <= '0;
    end else if (partial_run_q != 5'(FLUSH_WAIT)) begin
      partial_run_q <= partial_run_q + 5'd1;
    end
  end

  a_partial_hold :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      partial_run_q < 5'(FLUSH_WAIT))
  else fail("a_partial_hold");

  // SLOT ORDER
  logic [SLOT_W-1:0] next_free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_free_q <= '0;
    end else if (egress_rob_free) begin
      next_free_q <= egress_rob_free_slot + SLOT_W'(1);
    end
  end

  a_free_in_order :
  assert property (@(posedge clk) disable iff (rst_n !== 1'b1 || $sampled(rst_n) !== 1'b1)
      egress_rob_free |-> egress_rob_free_slot == next_free_q)
  else fail("a_free_in_order");

  // COVER POINTS
  // A partial beat flushed before the end of its allocation
  c_partial_flush :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axis_llr_tvalid && m_axis_llr_tready && m_axis_llr_tkeep != '1 && !m_axis_llr_tlast);

  c_llr_sink_stall :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axis_llr_tvalid && !m_axis_llr_tready && m_axis_stat_tvalid && m_axis_stat_tready);

  c_stat_sink_stall :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1)
      m_axis_stat_tvalid && !m_axis_stat_tready && m_axis_llr_tvalid && m_axis_llr_tready);

  c_read_retried :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) rob_egress_rd_retry);

  c_time_stopped :
  cover property (@(posedge clk) disable iff (rst_n !== 1'b1) egress_ingest_stall);

endmodule

bind hsd_egress hsd_egress_chk u_hsd_egress_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .egress_rob_rd_en    (egress_rob_rd_en),
    .rob_egress_rd_valid (rob_egress_rd_valid),
    .rob_egress_rd_retry (rob_egress_rd_retry),
    .egress_rob_free     (egress_rob_free),
    .egress_rob_free_slot(egress_rob_free_slot),
    .m_axis_llr_tvalid   (m_axis_llr_tvalid),
    .m_axis_llr_tready   (m_axis_llr_tready),
    .m_axis_llr_tdata    (m_axis_llr_tdata),
    .m_axis_llr_tkeep    (m_axis_llr_tkeep),
    .m_axis_llr_tlast    (m_axis_llr_tlast),
    .m_axis_llr_tuser    (m_axis_llr_tuser),
    .m_axis_stat_tvalid  (m_axis_stat_tvalid),
    .m_axis_stat_tready  (m_axis_stat_tready),
    .m_axis_stat_tdata   (m_axis_stat_tdata),
    .m_axis_stat_tlast   (m_axis_stat_tlast),
    .egress_ingest_stall (egress_ingest_stall),
    .rec_count_q         (rec_count_q),
    .leave_count_q       (leave_count_q),
    .stage_count_q       (stage_count_q),
    .emit                (emit)
);
