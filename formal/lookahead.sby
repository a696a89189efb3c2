[tasks]
prove main
cover main
catch main
catch_fifo

[options]
prove: mode prove
cover: mode cover
catch: mode bmc
catch_fifo: mode bmc
prove: depth 2
cover: depth 56
catch: depth 24
catch_fifo: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
catch: abc bmc3
catch_fifo: abc bmc3

[script]
main: read_slang hsd_pkg.sv hsd_lookahead_pkg.sv hsd_ram_1r1w.sv hsd_lookahead_pre_standin.sv hsd_lookahead_chain_standin.sv hsd_lookahead.sv hsd_lookahead_formal.sv --top hsd_lookahead_formal
catch_fifo: read_slang -D HSD_FORMAL_SHORT_CHAIN hsd_pkg.sv hsd_lookahead_pkg.sv hsd_ram_1r1w.sv hsd_lookahead_pre_standin.sv hsd_lookahead_chain_standin.sv hsd_lookahead.sv hsd_lookahead_formal.sv --top hsd_lookahead_formal
prep -top hsd_lookahead_formal
opt -full
opt_mem
opt_clean
memory_map
opt -full

[files]
rtl/hsd_pkg.sv
rtl/hsd_lookahead_pkg.sv
rtl/hsd_ram_1r1w.sv
rtl/hsd_lookahead.sv
formal/hsd_lookahead_pre_standin.sv
formal/hsd_lookahead_chain_standin.sv
formal/hsd_lookahead_formal.sv
