[tasks]
bmc
cover
catch

[options]
bmc: mode bmc
cover: mode cover
catch: mode bmc
bmc: depth 36
cover: depth 36
catch: depth 32

[engines]
bmc: abc bmc3
cover: smtbmc yices
catch: abc bmc3

[script]
read_slang hsd_pkg.sv hsd_lookahead_pkg.sv hsd_ram_1r1w.sv hsd_lookahead_pre_standin.sv hsd_lookahead_chain_standin.sv hsd_lookahead.sv hsd_lookahead_formal.sv --top hsd_lookahead_formal
prep -top hsd_lookahead_formal
opt -full
opt_mem
opt_clean
cover: memory_map
cover: opt -full

[files]
rtl/hsd_pkg.sv
rtl/hsd_lookahead_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_lookahead.sv
formal/hsd_lookahead_pre_standin.sv
formal/hsd_lookahead_chain_standin.sv
formal/hsd_lookahead_formal.sv
