[tasks]
prove
cover
catch

[options]
prove: mode prove
cover: mode cover
catch: mode bmc
prove: depth 4
cover: depth 8
catch: depth 6

[engines]
smtbmc yices

[script]
read_slang hsd_llr_arb.sv hsd_llr_arb_formal.sv --top hsd_llr_arb_formal
prep -top hsd_llr_arb_formal

[files]
rtl/hsd_llr_arb.sv
formal/hsd_llr_arb_formal.sv
