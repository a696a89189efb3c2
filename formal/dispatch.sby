[tasks]
prove main
total
cover main
catch main
catch_empty main

[options]
prove: mode prove
total: mode prove
cover: mode cover
catch: mode bmc
catch_empty: mode bmc
prove: depth 10
cover: depth 30
catch: depth 10
catch_empty: depth 24
catch_empty: skip 23
total: depth 1

[engines]
smtbmc yices

[script]
main: read_slang hsd_pkg.sv hsd_dispatch.sv hsd_dispatch_formal.sv --top hsd_dispatch_formal
total: read_slang -D POOL_TOTAL hsd_pkg.sv hsd_dispatch.sv hsd_dispatch_formal.sv --top hsd_dispatch_formal
prep -top hsd_dispatch_formal

[files]
rtl/hsd_pkg.sv
rtl/hsd_dispatch.sv
formal/hsd_dispatch_formal.sv
