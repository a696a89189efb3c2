// Depth-first search engine, four contexts on a four-stage node pipeline.
module hsd_engine
  import hsd_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  logic      dispatch_engine_load_valid,
    input  eng_load_t dispatch_engine_load,
    output logic      engine_dispatch_ready,
    input  logic      ingest_cap_valid,
    input  budget_t   ingest_cap,
    input  time_t     ingest_now,
    output logic      engine_llr_valid,
    input  logic      llr_engine_ready,
    output eng_done_t engine_llr_done
);
endmodule
