// Rotation of each RE, first descent and LLR scale.
module hsd_rotate
  import hsd_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     ingest_rotate_valid,
    output logic     rotate_ingest_ready,
    input  rx_re_t   ingest_rotate_re,
    input  logic     qr_rotate_valid,
    output logic     rotate_qr_ready,
    input  qr_out_t  qr_rotate_group,
    output logic     rotate_dispatch_valid,
    input  logic     dispatch_rotate_ready,
    output rot_out_t rotate_dispatch_re
);
endmodule
