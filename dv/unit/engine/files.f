rtl/hsd_pkg.sv
rtl/hsd_engine_dim.sv
rtl/hsd_engine_square.sv
rtl/hsd_engine_enum.sv
rtl/hsd_leaf.sv
rtl/hsd_engine.sv
dv/chk/hsd_engine_chk.sv
