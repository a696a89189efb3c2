// Completion arbiter and LLR formation.
module hsd_llr
  import hsd_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic      [NUM_ENGINES-1:0]         engine_llr_valid,
    output logic      [NUM_ENGINES-1:0]         llr_engine_ready,
    input  eng_done_t [NUM_ENGINES-1:0]         engine_llr_done,
    input  logic                                dispatch_llr_erase_valid,
    output logic                                llr_dispatch_erase_ready,
    input  re_tag_t                             dispatch_llr_erase_tag,
    output logic                                llr_rob_valid,
    output rob_rec_t                            llr_rob_rec,
    output logic                                llr_dispatch_credit_valid,
    output pool_credit_t                        llr_dispatch_credit
);
endmodule
