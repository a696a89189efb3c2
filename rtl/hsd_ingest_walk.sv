// Walk of one staging reader along the soft ring, which finds each soft RE's a priori bytes.
module hsd_ingest_walk
  import hsd_pkg::*;
#(
    parameter  int unsigned APR_BEAT_W = 7,
    parameter  int unsigned BEAT_BYTES = 16,
    localparam int unsigned APR_ADDR_W = APR_BEAT_W + $clog2(BEAT_BYTES)
) (
    input logic clk,
    input logic rst_n,
    input logic read,  // the RE at seq is read
    input logic [RUN_SEQ_W-1:0] seq,
    input logic [QUEUE_DEPTH-1:0][RUN_SEQ_W-1:0] ctrl_ingest_soft_first,
    input logic [QUEUE_DEPTH-1:0][INDEX_W-1:0] ctrl_ingest_soft_res,
    input logic [QUEUE_DEPTH-1:0][5:0] ctrl_ingest_soft_bytes,
    input logic [TAG_W:0] ctrl_ingest_soft_tail,
    input logic [APR_BEAT_W-1:0] slot_base_q[QUEUE_DEPTH],
    input logic [INDEX_W-1:0] slot_done_q[QUEUE_DEPTH],
    output logic [TAG_W-1:0] slot,
    output logic in_range,
    output logic last,
    output logic bytes_in,
    output logic [APR_ADDR_W-1:0] addr
);

  logic [       TAG_W:0] head_q;
  logic                  valid;
  logic [ RUN_SEQ_W-1:0] offset;
  logic [   INDEX_W-1:0] index;
  logic [APR_ADDR_W-1:0] addr_q;  // bytes of the next RE of the slot

  assign slot = head_q[TAG_W-1:0];
  assign valid = head_q != ctrl_ingest_soft_tail;
  assign offset = seq - ctrl_ingest_soft_first[slot];
  assign index = offset[INDEX_W-1:0];
  assign in_range = valid && offset < RUN_SEQ_W'(ctrl_ingest_soft_res[slot]);
  assign last = in_range && index == ctrl_ingest_soft_res[slot] - 1'b1;
  assign bytes_in = in_range && index < slot_done_q[slot];
  assign addr = index == '0 ? {slot_base_q[slot], {$clog2(BEAT_BYTES) {1'b0}}} : addr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
    end else if (read && last) begin
      head_q <= head_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (read && in_range) begin
      addr_q <= addr + APR_ADDR_W'(ctrl_ingest_soft_bytes[slot]);
    end
  end

endmodule
