rtl/hsd_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_rotate_pkg.sv
rtl/hsd_rotate_cost.sv
rtl/hsd_lookahead_pkg.sv
rtl/hsd_lookahead_moment_rom.sv
rtl/hsd_lookahead_recip_rom.sv
rtl/hsd_lookahead_recip.sv
rtl/hsd_lookahead_delay.sv
rtl/hsd_lookahead_dim.sv
rtl/hsd_lookahead_weight.sv
rtl/hsd_lookahead_match.sv
rtl/hsd_lookahead_pre.sv
rtl/hsd_lookahead_conj.sv
rtl/hsd_lookahead_row.sv
rtl/hsd_lookahead_choose.sv
rtl/hsd_lookahead_chain.sv
dv/unit/lookahead_core/hsd_lookahead_core.sv
dv/chk/hsd_lookahead_pipe_chk.sv
