rtl/hsd_pkg.sv
rtl/hsd_engine_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_engine_min.sv
rtl/hsd_engine_dim.sv
rtl/hsd_engine_square.sv
rtl/hsd_engine_level.sv
rtl/hsd_engine_bound.sv
rtl/hsd_engine_enum.sv
rtl/hsd_engine_turn.sv
rtl/hsd_engine_operand.sv
rtl/hsd_engine_topup.sv
rtl/hsd_engine_done.sv
rtl/hsd_engine_cost.sv
rtl/hsd_leaf.sv
rtl/hsd_engine.sv
dv/chk/hsd_engine_chk.sv
dv/chk/hsd_engine_tail_chk.sv
dv/chk/hsd_engine_bound_chk.sv
