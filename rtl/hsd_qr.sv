// Fixed-point QR of one channel group with layer ordering.
module hsd_qr
  import hsd_pkg::*;
(
    input  logic    clk,
    input  logic    rst_n,
    input  logic    ingest_qr_valid,
    output logic    qr_ingest_ready,
    input  qr_in_t  ingest_qr_group,
    output logic    qr_rstore_valid,
    input  logic    rstore_qr_ready,
    output rentry_t qr_rstore_entry,
    output logic    qr_rotate_valid,
    input  logic    rotate_qr_ready,
    output qr_out_t qr_rotate_group
);
endmodule
