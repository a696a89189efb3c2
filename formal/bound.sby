[tasks]
prove hard
cover hard
catch hard
soft soft_input
soft_catch soft_input

[options]
prove: mode prove
cover: mode cover
catch: mode bmc
soft: mode prove
soft_catch: mode bmc
prove: depth 4
cover: depth 6
catch: depth 4
soft: depth 4
soft_catch: depth 4

[engines]
hard: smtbmc yices
soft_input: smtbmc bitwuzla

[script]
hard: read_slang hsd_pkg.sv hsd_engine_pkg.sv hsd_engine_bound.sv hsd_engine_bound_formal.sv --top hsd_engine_bound_formal
soft_input: read_slang -D BOUND_SOFT hsd_pkg.sv hsd_engine_pkg.sv hsd_engine_bound.sv hsd_engine_bound_formal.sv --top hsd_engine_bound_formal
prep -top hsd_engine_bound_formal

[files]
rtl/hsd_pkg.sv
rtl/hsd_engine_pkg.sv
rtl/hsd_engine_bound.sv
formal/hsd_engine_bound_formal.sv
