[tasks]
prove
cover
catch

[options]
prove: mode prove
cover: mode cover
catch: mode bmc
prove: depth 4
cover: depth 12
catch: depth 4

[engines]
smtbmc yices

[script]
read_slang hsd_pkg.sv hsd_ram_sp.sv hsd_rob.sv hsd_rob_formal.sv --top hsd_rob_formal
prep -top hsd_rob_formal

[files]
rtl/hsd_pkg.sv
rtl/hsd_ram_sp.sv
rtl/hsd_rob.sv
formal/hsd_rob_formal.sv
