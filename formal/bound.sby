[tasks]
prove
cover
catch

[options]
prove: mode prove
cover: mode cover
catch: mode bmc
prove: depth 4
cover: depth 6
catch: depth 4

[engines]
smtbmc yices

[script]
read_slang hsd_pkg.sv hsd_engine_pkg.sv hsd_engine_bound.sv hsd_engine_bound_formal.sv --top hsd_engine_bound_formal
prep -top hsd_engine_bound_formal

[files]
rtl/hsd_pkg.sv
rtl/hsd_engine_pkg.sv
rtl/hsd_engine_bound.sv
formal/hsd_engine_bound_formal.sv
