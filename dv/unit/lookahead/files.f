-F rtl/hsd.f
dv/chk/hsd_lookahead_pipe_chk.sv
dv/chk/hsd_lookahead_delay_chk.sv
dv/chk/hsd_lookahead_chk.sv
