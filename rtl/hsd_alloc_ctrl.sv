// APB registers, descriptor queue, counters and the error interrupt.
module hsd_alloc_ctrl
  import hsd_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // APB
    input  logic [            11:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [            31:0] pwdata,
    input  logic [             3:0] pstrb,
    input  logic [             2:0] pprot,
    output logic                    pready,
    output logic [            31:0] prdata,
    output logic                    pslverr,
    output logic                    irq,
    // Ingest
    output logic                    ctrl_ingest_enable,
    output logic                    ctrl_ingest_pend_valid,
    output desc_t                   ctrl_ingest_pend_desc,
    output logic [       TAG_W-1:0] ctrl_ingest_pend_tag,
    input  logic                    ingest_ctrl_take,
    input  logic                    ingest_ctrl_err_misorder,
    // Egress
    input  logic                    egress_ctrl_re_valid,
    input  stat_beat_t              egress_ctrl_re_stat,
    input  logic                    egress_ctrl_alloc_done,
    input  logic [       TAG_W-1:0] egress_ctrl_alloc_tag,
    // Pool
    output logic [      POOL_W-1:0] ctrl_dispatch_pool_max,
    output logic                    ctrl_dispatch_pool_load,
    input  logic [      POOL_W-1:0] dispatch_ctrl_pool_free,
    input  logic [      POOL_W-1:0] dispatch_ctrl_pool_lent
);
endmodule
