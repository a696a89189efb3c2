// R of each channel group, held until the group's last RE is dispatched.
module hsd_rstore
  import hsd_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             qr_rstore_valid,
    output logic             rstore_qr_ready,
    input  rentry_t          qr_rstore_entry,
    input  logic             dispatch_rstore_rd_en,
    input  logic [GRP_W-1:0] dispatch_rstore_rd_grp,
    output rentry_t          rstore_dispatch_rd_data,
    input  logic             dispatch_rstore_release,
    input  logic [GRP_W-1:0] dispatch_rstore_release_grp
);
endmodule
