[tasks]
prove
cover
catch

[options]
prove: mode prove
cover: mode cover
catch: mode bmc
prove: depth 4
cover: depth 10
catch: depth 6

[engines]
smtbmc yices

[script]
read_slang hsd_pkg.sv hsd_ram_sp.sv hsd_rob_apr.sv hsd_rob_apr_formal.sv --top hsd_rob_apr_formal
prep -top hsd_rob_apr_formal

[files]
rtl/hsd_pkg.sv
rtl/hsd_ram_sp.sv
rtl/hsd_rob_apr.sv
formal/hsd_rob_apr_formal.sv
