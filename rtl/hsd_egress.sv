// In-order LLR packing and status beats toward the decoder.
module hsd_egress
  import hsd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    output logic                 egress_rob_rd_en,
    output logic [   SLOT_W-1:0] egress_rob_rd_slot,
    input  logic                 rob_egress_rd_valid,
    input  logic                 rob_egress_rd_retry,
    input  rob_rec_t             rob_egress_rd_data,
    output logic                 egress_rob_free,
    output logic [   SLOT_W-1:0] egress_rob_free_slot,
    output logic                 m_axis_llr_tvalid,
    input  logic                 m_axis_llr_tready,
    output logic [        127:0] m_axis_llr_tdata,
    output logic [         15:0] m_axis_llr_tkeep,
    output logic                 m_axis_llr_tlast,
    output logic [    TAG_W-1:0] m_axis_llr_tuser,
    output logic                 m_axis_stat_tvalid,
    input  logic                 m_axis_stat_tready,
    output logic [         63:0] m_axis_stat_tdata,
    output logic                 m_axis_stat_tlast,
    output logic                 egress_dispatch_free,
    output logic                 egress_ctrl_re_valid,
    output stat_beat_t           egress_ctrl_re_stat,
    output logic                 egress_ctrl_alloc_done,
    output logic [    TAG_W-1:0] egress_ctrl_alloc_tag,
    output logic [          4:0] egress_ingest_bytes,
    output logic                 egress_ingest_stall
);
endmodule
