rtl/hsd_pkg.sv
rtl/hsd_llr_arb.sv
rtl/hsd_llr.sv
dv/chk/hsd_llr_chk.sv
dv/chk/hsd_llr_arb_chk.sv
