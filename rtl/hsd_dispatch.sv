// In-order dispatch of REs to engine contexts with the budget pool.
module hsd_dispatch
  import hsd_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    // Rotation
    input  logic                   rotate_dispatch_valid,
    output logic                   dispatch_rotate_ready,
    input  rot_out_t               rotate_dispatch_re,
    // R store
    output logic                   dispatch_rstore_rd_en,
    output logic [      GRP_W-1:0] dispatch_rstore_rd_grp,
    input  rentry_t                rstore_dispatch_rd_data,
    output logic                   dispatch_rstore_release,
    output logic [      GRP_W-1:0] dispatch_rstore_release_grp,
    // Engines
    input  logic [NUM_ENGINES-1:0] engine_dispatch_ready,
    output logic [NUM_ENGINES-1:0] dispatch_engine_load_valid,
    output eng_load_t              dispatch_engine_load,
    // Erasures to the LLR unit
    output logic                   dispatch_llr_erase_valid,
    input  logic                   llr_dispatch_erase_ready,
    output re_tag_t                dispatch_llr_erase_tag,
    // Pool credit from the LLR unit
    input  logic                   llr_dispatch_credit_valid,
    input  pool_credit_t           llr_dispatch_credit,
    // Reorder slots freed by egress
    input  logic                   egress_dispatch_free,
    // Ingest
    output logic                   dispatch_ingest_taken,
    input  time_t                  ingest_now,
    input  logic                   ingest_cap_valid,
    input  budget_t                ingest_cap,
    // Allocation control
    input  logic [       POOL_W-1:0] ctrl_dispatch_pool_max,
    input  logic                   ctrl_dispatch_pool_load,
    output logic [       POOL_W-1:0] dispatch_ctrl_pool_free,
    output logic [       POOL_W-1:0] dispatch_ctrl_pool_lent
);
endmodule
