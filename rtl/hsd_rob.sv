// Reorder buffer of 512 slots in two single-port banks.
module hsd_rob
  import hsd_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              llr_rob_valid,
    input  rob_rec_t          llr_rob_rec,
    input  logic              egress_rob_rd_en,
    input  logic [SLOT_W-1:0] egress_rob_rd_slot,
    output logic              rob_egress_rd_valid,
    output logic              rob_egress_rd_retry,
    output rob_rec_t          rob_egress_rd_data,
    input  logic              egress_rob_free,
    input  logic [SLOT_W-1:0] egress_rob_free_slot
);
endmodule
