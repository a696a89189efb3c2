rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_lookahead_pkg.sv
rtl/hsd_lookahead_pre.sv
rtl/hsd_lookahead_chain.sv
rtl/hsd_lookahead.sv
