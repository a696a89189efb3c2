-F rtl/hsd.f
dv/chk/hsd_alloc_ctrl_chk.sv
dv/chk/hsd_ingest_chk.sv
dv/chk/hsd_qr_chk.sv
dv/chk/hsd_rotate_chk.sv
dv/chk/hsd_lookahead_pipe_chk.sv
dv/chk/hsd_lookahead_chk.sv
dv/chk/hsd_rstore_chk.sv
dv/chk/hsd_dispatch_chk.sv
dv/chk/hsd_engine_chk.sv
dv/chk/hsd_engine_tail_chk.sv
dv/chk/hsd_engine_bound_chk.sv
dv/chk/hsd_llr_chk.sv
dv/chk/hsd_llr_arb_chk.sv
dv/chk/hsd_rob_chk.sv
dv/chk/hsd_rob_apr_chk.sv
dv/chk/hsd_egress_chk.sv
