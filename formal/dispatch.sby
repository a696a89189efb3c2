[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
prove: depth 10
cover: depth 30

[engines]
smtbmc yices

[script]
read_slang hsd_pkg.sv hsd_dispatch.sv hsd_dispatch_formal.sv --top hsd_dispatch_formal
prep -top hsd_dispatch_formal

[files]
rtl/hsd_pkg.sv
rtl/hsd_dispatch.sv
formal/hsd_dispatch_formal.sv
