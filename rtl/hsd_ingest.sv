// Input stream parsing, RE tagging, staging and admission.
module hsd_ingest
  import hsd_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    // Input stream
    input  logic                 s_axis_tvalid,
    output logic                 s_axis_tready,
    input  logic [        127:0] s_axis_tdata,
    input  logic [         23:0] s_axis_tuser,
    input  logic                 s_axis_tlast,
    // Allocation control
    input  logic                 ctrl_ingest_enable,
    input  logic                 ctrl_ingest_pend_valid,
    input  desc_t                ctrl_ingest_pend_desc,
    input  logic [    TAG_W-1:0] ctrl_ingest_pend_tag,
    output logic                 ingest_ctrl_take,
    output logic                 ingest_ctrl_err_misorder,
    // QR
    output logic                 ingest_qr_valid,
    input  logic                 qr_ingest_ready,
    output qr_in_t               ingest_qr_group,
    // Rotation
    output logic                 ingest_rotate_valid,
    input  logic                 rotate_ingest_ready,
    output rx_re_t               ingest_rotate_re,
    // Flow control
    input  logic                 dispatch_ingest_taken,
    input  logic [          4:0] egress_ingest_bytes,
    input  logic                 egress_ingest_stall,
    // Time base and cap broadcast
    output time_t                ingest_now,
    output logic                 ingest_cap_valid,
    output budget_t              ingest_cap
);
endmodule
