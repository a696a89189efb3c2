rtl/hsd_pkg.sv
rtl/hsd_dispatch.sv
dv/chk/hsd_dispatch_chk.sv
