rtl/hsd_pkg.sv
rtl/hsd_egress.sv
dv/chk/hsd_egress_chk.sv
